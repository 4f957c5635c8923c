#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KINDS = ("file", "functions", "cover")
# lcov reads the source for its filters only in files it takes for C, so the
# function pass names .sv a C extension.
LCOV_FUNCTIONS = [
    "--filter", "region",
    "--rc", "c_file_extensions=sv",
    "--rc", r"lcov_excl_start=^\s*function\b",
    "--rc", r"lcov_excl_stop=^\s*endfunction\b",
]
USER_POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>[0-9]+)$")


class CoverageError(Exception):
    pass


def run(command, check=True):
    done = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if check and done.returncode != 0:
        raise CoverageError(f"{command[0]} {command[1]} failed:\n{done.stdout}".rstrip())
    return done


def read_suites(path):
    lines = path.read_text().splitlines() if path.is_file() else []
    if not lines or lines[0].split("\t")[:2] != ["suite", "tests"]:
        raise CoverageError(f"suite summary {path} is missing or has no header")
    suites = [line.split("\t") for line in lines[1:]]
    if not suites or any(len(fields) != 6 or not fields[1].isdigit() for fields in suites):
        raise CoverageError(f"{path.name}: no suites, or a line that does not parse")
    if sum(int(fields[1]) for fields in suites) == 0:
        raise CoverageError("no tests were run")
    return suites


def read_waivers(path):
    waivers = {kind: [] for kind in KINDS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t")]
        if len(fields) != 3 or fields[1] not in KINDS or not fields[2]:
            raise CoverageError(f"{path.name}:{number}: needs a name, one of {', '.join(KINDS)}, and a reason")
        waivers[fields[1]].append((fields[0], fields[2]))
    return waivers


def hit_lines(info):
    return {line for line in info.read_text().splitlines() if line.startswith("DA:") and not line.endswith(",0")}


def line_and_branch(build, merged, waivers, minimum):
    info = build / "merged.info"
    run(["verilator_coverage", "--write-info", str(info), str(merged)])
    present = {line[3:] for line in info.read_text().splitlines() if line.startswith("SF:")}
    for name, _ in waivers["file"] + waivers["functions"]:
        if str(ROOT / name) not in present:
            print(f"note: {name} is not in this run, so its exclusion is not used")
    excluded = [(name, reason) for name, reason in waivers["file"] if str(ROOT / name) in present]
    functions = [(name, reason) for name, reason in waivers["functions"] if str(ROOT / name) in present]

    lcov = ["lcov", "--quiet", "--rc", "branch_coverage=1"]
    parts = [build / "rtl.info"]
    command = lcov + ["-a", str(info), "--include", f"{ROOT}/rtl/*", "-o", str(parts[0])]
    for name, _ in excluded + functions:
        command += ["--exclude", f"{ROOT}/{name}"]
    run(command)
    for index, (name, _) in enumerate(functions):
        whole = build / f"whole{index}.info"
        parts.append(build / f"functions{index}.info")
        run(lcov + ["-a", str(info), "--include", f"{ROOT}/{name}", "-o", str(whole)])
        run(lcov + LCOV_FUNCTIONS + ["-a", str(whole), "-o", str(parts[-1])])
        if hit_lines(whole) != hit_lines(parts[-1]):
            raise CoverageError(f"{name}: a function excluded as constant has lines that ran")
    total = build / "total.info"
    run(lcov + [item for part in parts for item in ("-a", str(part))] + ["-o", str(total)])
    print(run(lcov + ["--list", str(total)]).stdout, end="")
    limits = ["--fail-under-lines", str(minimum), "--fail-under-branches", str(minimum)]
    summary = run(["lcov", "--rc", "branch_coverage=1", "--summary", str(total)] + limits, check=False)
    print(summary.stdout, end="")
    if summary.returncode != 0:
        print(f"FAILED: line or branch coverage below {minimum:g} %, or lcov failed")
    return summary.returncode == 0


def cover_points(build, merged, waivers):
    user = build / "user.dat"
    run(["verilator_coverage", "--filter-type", "user", "--write", str(user), str(merged)])
    counts = {}
    for line in user.read_text().splitlines()[1:]:
        found = USER_POINT.match(line)
        keys = dict(item.split("\x02", 1) for item in found.group("keys").split("\x01") if item) if found else {}
        if "o" not in keys:
            raise CoverageError(f"{user.name}: cannot parse '{line}'")
        counts[keys["o"]] = counts.get(keys["o"], 0) + int(found.group("count"))
    if not counts:
        raise CoverageError("the merged data holds no cover points")
    reasons = dict(waivers["cover"])
    unknown = sorted(set(reasons) - set(counts))
    if unknown:
        raise CoverageError("waived cover points that do not exist: " + ", ".join(unknown))

    missed = []
    print(f"\n{'cover point':44} {'hits':>9}  status")
    for name, count in sorted(counts.items()):
        status = "hit" if count else "NOT HIT"
        if name in reasons:
            status = "hit, but listed as not hit" if count else f"not hit, listed: {reasons[name]}"
        elif not count:
            missed.append(name)
        print(f"{name:44} {count:9d}  {status}")
    print(f"{sum(1 for count in counts.values() if count)} of {len(counts)} cover points hit")
    if missed:
        print("FAILED: cover points not hit: " + ", ".join(missed))
    return not missed


def main():
    parser = argparse.ArgumentParser(description="Merge the Verilator coverage of the suites and check it.")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--waivers", type=Path, required=True)
    parser.add_argument("--min", type=float, required=True, help="percent for lines and for branches")
    options = parser.parse_args()
    build = options.build.resolve()

    try:
        suites = read_suites(build / "suites.tsv")
        data = [build / fields[0] / "coverage.dat" for fields in suites]
        missing = [path.parent.name for path in data if not path.is_file()]
        if missing:
            raise CoverageError("no coverage data from " + ", ".join(missing))
        waivers = read_waivers(options.waivers)
        for name, reason in waivers["file"] + waivers["functions"]:
            print(f"excluded {name}: {reason}")
        merged = build / "merged.dat"
        merged.unlink(missing_ok=True)
        run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data])
        run(["verilator_coverage", "--annotate", str(build / "annotated"), str(merged)])
        lines_ok = line_and_branch(build, merged, waivers, options.min)
        points_ok = cover_points(build, merged, waivers)
    except (OSError, CoverageError) as error:
        print(f"error: {error}")
        return 1
    print(f"{len(data)} suites merged, {sum(int(fields[1]) for fields in suites)} tests")
    return 0 if lines_ok and points_ok else 1


if __name__ == "__main__":
    sys.exit(main())
