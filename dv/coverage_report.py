#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_suites import file_list_words, read_table  # noqa: E402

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
SUMMARY_RATE = re.compile(r"^\s*(?P<kind>lines|branches)\.*:\s*(?P<rate>[0-9.]+)%", re.MULTILINE)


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


def read_builds(suites, suites_file):
    """Group the suites by file list, one group for each build of a top or unit."""
    lists = {fields[0]: fields[3] for fields, _ in read_table(suites_file, 6)}
    unknown = [fields[0] for fields in suites if fields[0] not in lists]
    if unknown:
        raise CoverageError(f"{suites_file.name} has no suite " + ", ".join(unknown))
    builds = {}
    for fields in suites:
        builds.setdefault(lists[fields[0]], []).append(fields[0])
    return builds


def write_info(merged):
    info = merged.with_suffix(".info")
    run(["verilator_coverage", "--write-info", str(info), str(merged)])
    return info


def line_and_branch(build, info, waivers, minimum, sources=None, listing=True):
    """Apply the exclusions to the RTL files of the data, or to sources alone, and
    return whether lines and branches reach minimum, with both rates."""
    build.mkdir(parents=True, exist_ok=True)
    present = {line[3:] for line in info.read_text().splitlines() if line.startswith("SF:")}
    if sources is not None:
        present &= sources
        if not present:
            raise CoverageError(f"{info} holds none of the build's RTL files")
    for name, _ in waivers["file"] + waivers["functions"]:
        if listing and str(ROOT / name) not in present:
            print(f"note: {name} is not in this run, so its exclusion is not used")
    excluded = [(name, reason) for name, reason in waivers["file"] if str(ROOT / name) in present]
    functions = [(name, reason) for name, reason in waivers["functions"] if str(ROOT / name) in present]

    lcov = ["lcov", "--quiet", "--rc", "branch_coverage=1"]
    parts = [build / "rtl.info"]
    command = lcov + ["-a", str(info), "-o", str(parts[0])]
    left_out = {str(ROOT / name) for name, _ in excluded + functions}
    chosen = [f"{ROOT}/rtl/*"] if sources is None else sorted(present - left_out)
    for name in chosen:
        command += ["--include", name]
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
    if listing:
        print(run(lcov + ["--list", str(total)]).stdout, end="")
    limits = ["--fail-under-lines", str(minimum), "--fail-under-branches", str(minimum)]
    summary = run(["lcov", "--rc", "branch_coverage=1", "--summary", str(total)] + limits, check=False)
    if listing:
        print(summary.stdout, end="")
    rates = {found.group("kind"): float(found.group("rate")) for found in SUMMARY_RATE.finditer(summary.stdout)}
    if set(rates) != {"lines", "branches"}:
        raise CoverageError(f"lcov --summary of {total} gives no line or no branch rate:\n{summary.stdout}".rstrip())
    passed = summary.returncode == 0 and min(rates.values()) >= minimum
    if listing and not passed:
        print(f"FAILED: line or branch coverage below {minimum:g} %, or lcov failed")
    return passed, rates["lines"], rates["branches"]


# BUILDS
# Each build, the suites of one file list, is held against the limit on the
# RTL files of its own list with the data of the whole run, so that a file
# that one build alone holds cannot hide behind the others. The figure of
# its own suites alone is printed beside it. The packages that the runner
# adds for the cover modules are not counted.
def build_totals(build, info, builds, waivers, minimum):
    rows = []
    for file_list, names in builds.items():
        folder = build / "builds" / str(Path(file_list).with_suffix("")).replace("/", "_")
        own = folder / "own.dat"
        own.parent.mkdir(parents=True, exist_ok=True)
        own.unlink(missing_ok=True)
        run(["verilator_coverage", "--write", str(own)] + [str(build / name / "coverage.dat") for name in names])
        sources = {word for word in file_list_words(ROOT / file_list, None) if word.startswith(f"{ROOT}/rtl/")}
        passed, lines, branches = line_and_branch(folder / "run", info, waivers, minimum, sources, listing=False)
        _, own_lines, own_branches = line_and_branch(folder / "own", write_info(own), waivers, minimum, sources,
                                                     listing=False)
        rows.append((file_list, len(names), lines, branches, own_lines, own_branches, passed))
    print(f"\n{'':31} {'whole run':>18}  {'own suites':>18}")
    print(f"{'build':24} {'suites':>6} {'lines':>8} {'branches':>9}  {'lines':>8} {'branches':>9}  status")
    for file_list, count, lines, branches, own_lines, own_branches, passed in rows:
        print(f"{file_list:24} {count:6d} {lines:7.1f}% {branches:8.1f}%  {own_lines:7.1f}% {own_branches:8.1f}%  "
              + ("pass" if passed else "BELOW LIMIT"))
    failed = [row[0] for row in rows if not row[-1]]
    if failed:
        print(f"FAILED: line or branch coverage of the whole run below {minimum:g} % in " + ", ".join(failed))
    return not failed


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
    parser.add_argument("--suites-file", type=Path, default=ROOT / "dv/tests/suites.tsv")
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
        info = write_info(merged)
        lines_ok = line_and_branch(build, info, waivers, options.min)[0]
        builds_ok = build_totals(build, info, read_builds(suites, options.suites_file), waivers, options.min)
        points_ok = cover_points(build, merged, waivers)
    except (OSError, ValueError, CoverageError) as error:
        print(f"error: {error}")
        return 1
    print(f"{len(data)} suites merged, {sum(int(fields[1]) for fields in suites)} tests")
    return 0 if lines_ok and builds_ok and points_ok else 1


if __name__ == "__main__":
    sys.exit(main())
