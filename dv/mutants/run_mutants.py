#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
PROOFS = HERE
RUNNER = ROOT / "dv" / "run_suites.py"
sys.path.insert(0, str(RUNNER.parent))
from run_suites import Slots  # noqa: E402
COLUMNS = ["id", "unit", "file", "line", "old", "new", "suite", "kind", "status"]


def read_rows():
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{TABLE.name}:{number}: {len(fields)} fields, {len(COLUMNS)} expected")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def replacement(row):
    """Id of the row drawn in place of this one, or an empty string."""
    found = re.match(r"replaced by (M\d+):", row["status"])
    return found.group(1) if found else ""


# LOCATING THE OLD TEXT
# Lines move while the RTL is edited, so the old text is searched for when the
# recorded line no longer holds it, ignoring comments and spacing. Of several
# matches the nearest to the recorded line is taken, and a tie is an error.
def normalized(text):
    return " ".join(re.sub(r"//.*", "", text).split())


def locate(lines, row):
    """Return (index, note), with index None when the old text is gone."""
    recorded = int(row["line"]) - 1
    if recorded < len(lines) and lines[recorded].strip() == row["old"]:
        return recorded, ""
    wanted = normalized(row["old"])
    matches = [index for index, text in enumerate(lines) if normalized(text) == wanted]
    if not matches:
        return None, f"{row['file']} no longer holds the old text"
    distances = sorted(abs(index - recorded) for index in matches)
    if len(distances) > 1 and distances[0] == distances[1]:
        return None, f"{row['file']}: old text found at equal distance from line {row['line']}"
    index = min(matches, key=lambda index: abs(index - recorded))
    return index, f"line {row['line']} is now {index + 1}"


def run_one(row, options):
    """Return (outcome, detail) for one mutant."""
    work = options.build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_copy)

    # APPLY
    relative = Path(row["file"])
    if relative.parts[0] != "rtl":
        return "bad row", f"{row['file']} is not under rtl/"
    target = rtl_copy.joinpath(*relative.parts[1:])
    if not target.is_file():
        return "line gone", f"{row['file']} is missing"
    lines = target.read_text().split("\n")
    index, moved = locate(lines, row)
    if index is None:
        return "line gone", moved
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines))

    # RUN
    summary = work / "summary.tsv"
    command = [
        sys.executable,
        str(RUNNER),
        "--only",
        row["suite"],
        "--rtl-dir",
        str(rtl_copy),
        "--build",
        str(work / "test"),
        "--summary",
        str(summary),
        "--no-known-failing",
        "--timeout",
        str(options.timeout),
        "--quiet",
        "-j",
        "1",
    ]
    # The slot taken for this mutant covers its runner, which must therefore
    # take no token of make's jobserver.
    env = dict(os.environ, MAKEFLAGS=re.sub(r"--jobserver-auth=\S+", "", os.environ.get("MAKEFLAGS", "")))
    with open(work / "runner.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=env)
    if not summary.is_file():
        return "runner error", f"see {work / 'runner.log'}"
    with open(summary) as handle:
        result = next(csv.DictReader(handle, delimiter="\t"))
    status = result["status"]
    where = f", {moved}" if moved else ""
    if status == "fail":
        return "killed", f"{result['failures']} of {result['tests']} tests failed{where}"
    if status == "pass":
        return survived(row, rtl_copy, work), f"{result['tests']} tests passed{where}"
    return status, f"see {work / 'test'}{where}"


# EQUIVALENCE
# A survivor with its own equivalence check (ID.eqy) is proved equal to the
# RTL by eqy, with {gold} and {gate} standing for the two rtl folders.
def survived(row, rtl_copy, work):
    template = PROOFS / f"{row['id']}.eqy"
    if not template.is_file():
        return "survived"
    if shutil.which("eqy") is None:
        return "survived, equivalence not proved (eqy is not installed)"
    config = work / "equivalence.eqy"
    text = template.read_text().replace("{gold}", str(ROOT / "rtl")).replace("{gate}", str(rtl_copy))
    config.write_text(text)
    with open(work / "eqy.log", "w") as log:
        done = subprocess.run(["eqy", "-f", str(config)], cwd=work, stdout=log, stderr=subprocess.STDOUT)
    passed = done.returncode == 0 and "Successfully proved designs equivalent" in (work / "eqy.log").read_text()
    return "survived, proved equivalent" if passed else "survived, equivalence not proved"


def main():
    parser = argparse.ArgumentParser(description="Run every mutant of the table.")
    parser.add_argument("--build", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=900.0)
    parser.add_argument("--only", default=os.environ.get("MUTANTS", ""), help="comma-separated ids")
    parser.add_argument("--proofs", type=Path, default=HERE, help="folder of the ID.eqy proofs")
    options = parser.parse_args()
    global PROOFS
    PROOFS = options.proofs.resolve()
    options.build = options.build.resolve()

    try:
        rows = read_rows()
    except (OSError, ValueError) as error:
        print(f"error: {error}")
        return 2
    every_id = {row["id"] for row in rows}
    if options.only:
        wanted = {item.strip() for item in options.only.split(",")}
        unknown = wanted - every_id
        if unknown:
            print("error: no mutant " + ", ".join(sorted(unknown)))
            return 2
        rows = [row for row in rows if row["id"] in wanted]
    # A row whose fault turned out to be no fault stays in the table, names the
    # row drawn in its place, and is not run.
    bad_status = [
        row["id"]
        for row in rows
        if row["status"] != "active"
        and not (row["status"].startswith("waived:") and row["status"][7:].strip())
        and not (replacement(row) in every_id and row["status"].partition(":")[2].strip())
    ]
    if bad_status:
        print("error: status must be 'active', 'waived: REASON' or 'replaced by ID: REASON'"
              " with ID in the table: " + ", ".join(bad_status))
        return 2
    replaced_rows = [row for row in rows if replacement(row)]
    rows = [row for row in rows if not replacement(row)]
    waived_rows = [row["id"] for row in rows if row["status"].startswith("waived")]
    if len(waived_rows) > 2:
        print("error: more than two mutants are waived: " + ", ".join(waived_rows))
        return 1
    if not rows:
        for row in replaced_rows:
            print(f"{row['id']} {row['status']}")
        print(f"no mutants to run in {TABLE.name}, so none were run")
        return 0

    options.build.mkdir(parents=True, exist_ok=True)
    slots = Slots(max(1, options.jobs))

    def in_slot(row):
        token = slots.take()
        try:
            return run_one(row, options)
        finally:
            slots.give(token)

    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        outcomes = list(pool.map(in_slot, rows))

    # REPORT
    failed = []
    lines = ["id\tunit\tkind\tsuite\toutcome\tdetail"]
    for row, (outcome, detail) in zip(rows, outcomes):
        waived = row["status"].startswith("waived")
        if outcome == "survived" and waived:
            outcome = "survived, waived"
        elif outcome not in ("killed", "survived, proved equivalent"):
            failed.append(row["id"])
        lines.append("\t".join([row["id"], row["unit"], row["kind"], row["suite"], outcome, detail]))
    for row in replaced_rows:
        outcome, _, reason = row["status"].partition(":")
        lines.append("\t".join([row["id"], row["unit"], row["kind"], row["suite"], outcome,
                                "not run, " + reason.strip()]))
    (options.build / "summary.tsv").write_text("\n".join(lines) + "\n")
    for line in lines:
        print(line)
    killed = sum(1 for outcome, _ in outcomes if outcome == "killed")
    proved = sum(1 for outcome, _ in outcomes if outcome == "survived, proved equivalent")
    print(f"{killed} of {len(rows)} mutants killed, {proved} proved equivalent, "
          f"{len(replaced_rows)} replaced and not run")
    if failed:
        print("FAILED: " + ", ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
