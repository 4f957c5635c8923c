#!/usr/bin/env python3
import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>[0-9]+)$")
# Comments that Verilator gives to the arms of a decision
BRANCH_COMMENTS = re.compile(r"^(if|elsif|else|case|case_item|casez|casex|default|cond_then|cond_else)")
DIRECTIVE = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")


class CoverageError(Exception):
    pass


# SUITES
def read_suites(path):
    if not path.is_file():
        raise CoverageError(f"suite summary {path} is missing")
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t")[:2] != ["suite", "tests"]:
        raise CoverageError(f"{path.name}: unexpected header")
    suites = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != 6 or not fields[1].isdigit():
            raise CoverageError(f"{path.name}:{number}: cannot parse '{line}'")
        suites.append((fields[0], int(fields[1]), fields[5]))
    return suites


# COVERAGE DATA
def parse_points(path):
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        found = POINT.match(line)
        if not found:
            raise CoverageError(f"{path}:{number}: cannot parse the line")
        keys = {}
        for item in found.group("keys").split("\x01"):
            if item:
                name, _, value = item.partition("\x02")
                keys[name] = value
        for needed in ("f", "l", "t"):
            if needed not in keys:
                raise CoverageError(f"{path}:{number}: point without '{needed}'")
        points.append(
            {
                "file": keys["f"],
                "line": int(keys["l"]),
                "column": keys.get("n", ""),
                "type": keys["t"],
                "comment": keys.get("o", ""),
                "span": span_lines(keys.get("S", keys["l"]), path, number),
                "count": int(found.group("count")),
            }
        )
    return points


def span_lines(text, path, number):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise CoverageError(f"{path}:{number}: bad line span '{text}'")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(name):
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return path.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


# WAIVERS
def read_waivers(path):
    waivers = []
    if path is None:
        return waivers
    if not path.is_file():
        raise CoverageError(f"waiver file {path} is missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t")]
        if len(fields) != 3 or not all(fields):
            raise CoverageError(
                f"{path.name}:{number}: a waiver needs a file, lines and a reason, tab separated"
            )
        waivers.append({"file": fields[0], "lines": fields[1], "reason": fields[2],
                        "origin": f"{path.name}:{number}", "used": 0})
    return waivers


def conditional_region(source, name):
    """Lines that only exist when NAME is undefined (`ifndef NAME up to its
    `else or `endif)."""
    lines = set()
    depth = 0
    inside = False
    for number, text in enumerate(source, 1):
        found = DIRECTIVE.match(text)
        directive = found.group(1) if found else None
        if depth:
            if directive in ("ifdef", "ifndef"):
                depth += 1
            elif directive == "endif":
                depth -= 1
            elif directive in ("else", "elsif") and depth == 1:
                inside = False
            if inside:
                lines.add(number)
        elif directive == "ifndef" and found.group(2) == name:
            lines.add(number)
            depth = 1
            inside = True
    return lines


def function_lines(source, names):
    """Lines of the functions whose names match the pattern NAMES."""
    pattern = re.compile(rf"^\s*function\b.*\b({names})\s*\(")
    lines = set()
    inside = False
    for number, text in enumerate(source, 1):
        if not inside and pattern.search(text):
            inside = True
        if inside:
            lines.add(number)
            if re.match(r"^\s*endfunction\b", text):
                inside = False
    return lines


def waived_lines(waiver, source):
    selector = waiver["lines"]
    if selector == "*":
        return set(range(1, len(source) + 1))
    found = re.fullmatch(r"([0-9]+)(?:-([0-9]+))?", selector)
    if found:
        first = int(found.group(1))
        return set(range(first, int(found.group(2) or first) + 1))
    found = re.fullmatch(r"ifndef (\w+)", selector)
    if found:
        return conditional_region(source, found.group(1))
    found = re.fullmatch(r"function (.+)", selector)
    if found:
        return function_lines(source, found.group(1))
    found = re.fullmatch(r"/(.+)/", selector)
    if found:
        pattern = re.compile(found.group(1))
        return {number for number, text in enumerate(source, 1) if pattern.search(text)}
    raise CoverageError(f"{waiver['origin']}: unknown line selector '{selector}'")


# REPORT
def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


def summarize(points, waivers):
    files = {}
    for point in points:
        name = relative(point["file"])
        if name is None or name.startswith("dv/"):
            continue
        entry = files.setdefault(name, {"lines": {}, "branches": {}})
        for line in point["span"]:
            entry["lines"][line] = max(entry["lines"].get(line, 0), point["count"])
        if point["type"] == "branch" or BRANCH_COMMENTS.match(point["comment"]):
            key = (point["line"], point["column"], point["comment"])
            entry["branches"][key] = entry["branches"].get(key, 0) + point["count"]

    rows = []
    uncovered = []
    waived = {"lines": 0, "branches": 0}
    for name in sorted(files):
        entry = files[name]
        source = (ROOT / name).read_text(errors="replace").splitlines()
        skip = set()
        for waiver in waivers:
            if fnmatch.fnmatch(name, waiver["file"]):
                lines = waived_lines(waiver, source)
                waiver["used"] += len(lines & set(entry["lines"]))
                skip |= lines
        lines = {line: count for line, count in entry["lines"].items() if line not in skip}
        branches = {key: count for key, count in entry["branches"].items() if key[0] not in skip}
        waived["lines"] += len(entry["lines"]) - len(lines)
        waived["branches"] += len(entry["branches"]) - len(branches)
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        if lines or branches:
            rows.append([name, len(lines), line_hit, len(branches), branch_hit])
        uncovered += [(name, line, "line", "") for line, count in lines.items() if not count]
        uncovered += [(name, key[0], "branch", key[2]) for key, count in branches.items() if not count]
    return rows, sorted(uncovered), waived


def main():
    parser = argparse.ArgumentParser(
        description="Merge the Verilator coverage of the suites and report line and branch coverage."
    )
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--suites", type=Path, help="suite summary (default BUILD/suites.tsv)")
    parser.add_argument("--waivers", type=Path)
    parser.add_argument("--min", type=float, default=0.0, help="percent for lines and branches")
    parser.add_argument("--tool", default="verilator_coverage")
    options = parser.parse_args()
    build = options.build.resolve()

    try:
        if shutil.which(options.tool) is None:
            raise CoverageError(f"{options.tool} is not installed")
        suites = read_suites(options.suites or build / "suites.tsv")
        if not suites or sum(tests for _, tests, _ in suites) == 0:
            raise CoverageError("no tests were run")
        data_files = []
        for name, tests, status in suites:
            data = build / name / "coverage.dat"
            if not data.is_file():
                raise CoverageError(f"suite {name} ({status}) left no coverage data")
            data_files.append(data)

        merged = build / "merged.dat"
        merged.unlink(missing_ok=True)
        command = [options.tool, "--write", str(merged)] + [str(path) for path in data_files]
        run = subprocess.run(command, capture_output=True, text=True)
        if run.returncode != 0 or not merged.is_file():
            raise CoverageError(f"{options.tool} --write failed: {run.stdout}{run.stderr}".strip())
        annotated = build / "annotated"
        shutil.rmtree(annotated, ignore_errors=True)
        run = subprocess.run(
            [options.tool, "--annotate", str(annotated), "--annotate-all", str(merged)],
            capture_output=True,
            text=True,
        )
        if run.returncode != 0:
            raise CoverageError(f"{options.tool} --annotate failed: {run.stdout}{run.stderr}".strip())

        points = parse_points(merged)
        waivers = read_waivers(options.waivers)
        rows, uncovered, waived = summarize(points, waivers)
        if not rows:
            raise CoverageError("the merged data holds no RTL points")
    except (OSError, CoverageError) as error:
        print(f"error: {error}")
        return 1

    line_total = sum(row[1] for row in rows)
    line_hit = sum(row[2] for row in rows)
    branch_total = sum(row[3] for row in rows)
    branch_hit = sum(row[4] for row in rows)
    header = ["file", "lines", "hit", "line %", "branches", "hit", "branch %"]
    table = [
        [name, str(lines), str(lhit), percent(lhit, lines), str(branches), str(bhit), percent(bhit, branches)]
        for name, lines, lhit, branches, bhit in rows
    ]
    table.append(
        ["total", str(line_total), str(line_hit), percent(line_hit, line_total),
         str(branch_total), str(branch_hit), percent(branch_hit, branch_total)]
    )
    (build / "summary").write_text("\n".join("\t".join(row) for row in [header] + table) + "\n")
    (build / "uncovered.tsv").write_text(
        "".join(f"{name}\t{line}\t{kind}\t{comment}\n" for name, line, kind, comment in uncovered)
    )

    widths = [max(len(row[i]) for row in [header] + table) for i in range(len(header))]
    for row in [header] + table:
        print("  ".join(cell.rjust(width) if i else cell.ljust(width)
                        for i, (cell, width) in enumerate(zip(row, widths))).rstrip())
    print(f"{len(data_files)} suites merged, {sum(t for _, t, _ in suites)} tests; "
          f"waived {waived['lines']} lines and {waived['branches']} branches")
    for waiver in waivers:
        if not waiver["used"]:
            print(f"note: {waiver['origin']} waives no line with coverage points")

    line_percent = 100.0 * line_hit / line_total if line_total else 0.0
    branch_percent = 100.0 * branch_hit / branch_total if branch_total else 0.0
    if line_percent < options.min or branch_percent < options.min:
        print(f"FAILED: line {line_percent:.1f} % and branch {branch_percent:.1f} %, "
              f"{options.min:g} % required")
        return 1
    print(f"coverage: line {line_percent:.1f} %, branch {branch_percent:.1f} % "
          f"(minimum {options.min:g} %)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
