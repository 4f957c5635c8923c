#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "suite", "kind", "status"]

# Declarations, structure and simulation-only text are never drawn.
SKIPPED_START = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|input|output|inout|parameter|localparam|"
    r"typedef|import|export|module|endmodule|package|endpackage|function|endfunction|"
    r"for|foreach|while|repeat|task|endtask|generate|endgenerate|begin|end|endcase|else|default|`|\)|\(|#\(|"
    r"always_ff|always_comb|always_latch|always|initial|final|assert|assume|cover|"
    r"property|endproperty|sequence|endsequence)\b"
)
CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority)\b|valid|apply|rst|state|count|enable|_en\b|sel|mode|"
    r"done|req|ack|ready|flag|swap|freeze|slip|drop|irq|wr|rd|bank|ptr|full|empty|hold|"
    r"guard|stall|tag|lost|snap"
)


# FAULT OPERATORS
def swap_add_sub(text):
    found = re.search(r"(?<=\s)([+-])(?=\s)", text)
    if not found:
        return None
    other = "-" if found.group(1) == "+" else "+"
    return text[: found.start()] + other + text[found.end() :]


def swap_less_equal(text):
    # A <= outside parentheses is a nonblocking assignment, not a comparison.
    depth = 0
    depths = []
    for character in text:
        depth += character == "("
        depth -= character == ")"
        depths.append(depth)
    for found in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", text):
        if found.group(1) == "<=" and depths[found.start()] == 0:
            continue
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[found.group(1)]
        return text[: found.start()] + swapped + text[found.end() :]
    return None


def swap_equal(text):
    found = re.search(r"(==|!=)", text)
    if not found:
        return None
    other = "!=" if found.group(1) == "==" else "=="
    return text[: found.start()] + other + text[found.end() :]


def and_to_or(text):
    found = re.search(r"&&|(?<![&~])&(?!&)", text)
    if not found:
        return None
    other = "||" if found.group(0) == "&&" else "|"
    return text[: found.start()] + other + text[found.end() :]


def drop_negation(text):
    found = re.search(r"[!~](?!=)", text)
    if not found:
        return None
    return text[: found.start()] + text[found.end() :]


def invert_condition(text):
    found = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*(?:begin)?\s*)$", text)
    if not found:
        return None
    return f"{found.group(1)}(!({found.group(2)})){found.group(3)}"


def change_constant(text):
    for found in re.finditer(r"\b(\d+)?'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'.])(\d+)(?![\w'.])", text):
        if found.group(4) is not None:
            value = int(found.group(4))
            return text[: found.start()] + str(value + 1) + text[found.end() :]
        base = {"b": 2, "d": 10, "h": 16}[found.group(2)]
        digits = found.group(3).replace("_", "")
        try:
            value = int(digits, base)
        except ValueError:
            continue
        width = int(found.group(1)) if found.group(1) else None
        changed = value - 1 if width is not None and value == (1 << width) - 1 else value + 1
        formatted = {2: format(changed, "b"), 10: str(changed), 16: format(changed, "x")}[base]
        size = found.group(1) or ""
        return text[: found.start()] + f"{size}'{found.group(2)}{formatted}" + text[found.end() :]
    return None


# A zero of any width or base is extended or cut to the target, so it is the
# same assignment as '0.
ZERO_LITERAL = re.compile(r"(\d+)?'[sS]?[bBoOdDhH]\s*[0_]+|'0|0[0_]*")


def stuck_at_zero(text):
    found = re.match(r"(\s*[\w.\[\]:+\- ]+?\s*)(<=|=)(\s*)(.+?);(.*)$", text)
    if not found or ZERO_LITERAL.fullmatch(found.group(4).strip()):
        return None
    return f"{found.group(1)}{found.group(2)}{found.group(3)}'0;{found.group(5)}"


OPERATORS = [
    ("swap + and -", swap_add_sub),
    ("swap < and <=", swap_less_equal),
    ("swap == and !=", swap_equal),
    ("replace & with |", and_to_or),
    ("drop a negation", drop_negation),
    ("invert a condition", invert_condition),
    ("change a constant by 1", change_constant),
    ("stuck at 0", stuck_at_zero),
]


def same_code(original, mutated):
    return original.split() == mutated.split()


def faults(code):
    """(label, mutated line) of every operator that changes the code."""
    found = []
    for label, operator in OPERATORS:
        mutated = operator(code)
        if mutated is not None and not same_code(code, mutated):
            found.append((label, mutated))
    return found


# ELIGIBLE LINES
def eligible_lines(path):
    lines = []
    in_block_comment = False
    skip_depth = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        if text.startswith("`ifndef SYNTHESIS"):
            skip_depth += 1
            continue
        if skip_depth:
            if text.startswith("`ifdef") or text.startswith("`ifndef"):
                skip_depth += 1
            elif text.startswith("`endif"):
                skip_depth -= 1
            continue
        code = re.sub(r"//.*", "", raw).rstrip()
        if not code.strip() or SKIPPED_START.match(code.strip()):
            continue
        if not faults(code):
            continue
        kind = "control" if CONTROL_WORDS.search(code) else "datapath"
        lines.append((number, code, kind))
    return lines


def random_source(seed_text, size=1 << 16):
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed_text}:{counter}".encode()).digest()
        counter += 1
    handle = tempfile.NamedTemporaryFile(prefix="mutant_seed_", delete=False)
    handle.write(bytes(stream))
    handle.close()
    return handle.name


def shuf(items, seed_text):
    """Order the items as shuf does with a fixed random source."""
    if not items:
        return []
    source = random_source(seed_text)
    try:
        output = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout
    finally:
        Path(source).unlink()
    return output.splitlines()


# TABLE
def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"error: {TABLE.name}: bad row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw mutants for one unit into the table.")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--suite", required=True, help="catching suite, or suite::test")
    parser.add_argument("--count", type=int, default=3)
    parser.add_argument("--seed", help="text that fixes the draw (default: unit name)")
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("files", nargs="+", help="the unit's RTL files, from the root")
    options = parser.parse_args()

    rows = read_rows()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = {"control": [], "datapath": []}
    for name in options.files:
        for number, code, kind in eligible_lines(ROOT / name):
            if (name, str(number)) not in taken:
                pool[kind].append(f"{name}:{number}")

    # About half of the whole table is control logic.
    control_rows = sum(1 for row in rows if row["kind"] == "control")
    control_wanted = max(0, min(options.count, (len(rows) + options.count + 1) // 2 - control_rows))
    seed = options.seed or options.unit
    picked = shuf(pool["control"], seed + ":control")[:control_wanted]
    picked += shuf(pool["datapath"], seed + ":datapath")[: options.count - len(picked)]
    if len(picked) < options.count:
        picked += shuf(pool["control"], seed + ":control")[control_wanted:][
            : options.count - len(picked)
        ]
    if len(picked) < options.count:
        sys.exit(f"error: only {len(picked)} eligible lines in the unit")

    chooser = random.Random(seed)
    next_number = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for place in picked:
        name, number = place.rsplit(":", 1)
        raw = (ROOT / name).read_text().splitlines()[int(number) - 1]
        code = re.sub(r"//.*", "", raw).rstrip()
        usable = faults(code)
        label, mutated = usable[chooser.randrange(len(usable))]
        kind = "control" if CONTROL_WORDS.search(code) else "datapath"
        new_rows.append(
            [
                f"M{next_number:03d}",
                options.unit,
                name,
                number,
                raw.strip(),
                mutated.strip(),
                options.suite,
                kind,
                "active",
            ]
        )
        next_number += 1
        print(f"{new_rows[-1][0]} {place} [{kind}, {label}]\n  - {raw.strip()}\n  + {mutated.strip()}")

    if not options.dry_run:
        with TABLE.open("a") as table:
            for row in new_rows:
                table.write("\t".join(row) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
