#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SUITE_FIELDS = ["name", "toplevel", "python_module", "filelist", "parameters", "seed"]
REQUIRED_ENV = [
    "SIM_COCOTB_CMD",
    "SIM_PARAMETER",
    "SIM_ERROR_REGEX",
    "SIM_ERROR_TIME_REGEX",
    "SIM_TIME_UNITS_PER_NS",
]
# A log without this line never loaded cocotb, so the simulator stopped while
# building the design.
COCOTB_STARTED = re.compile(r"Initialized cocotb")

# VERILATOR FLOW
# Line coverage also counts each if and else arm and each case item, which
# verilator_coverage reports as branches. The cover points and the assertion
# start after the first reset are bound in from COVERAGE_BIND.
COVERAGE_BIND = ROOT / "dv" / "coverage_bind.sv"
VERILATOR_OPTIONS = [
    "--cc",
    "--exe",
    "--vpi",
    "--public-flat-rw",
    "--prefix",
    "Vtop",
    "-o",
    "Vtop",
    "--timescale",
    "1ns/1ps",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--output-split",
    "5000",
    "--output-split-cfuncs",
    "5000",
]
# Small files and functions keep the C++ compile of the top in minutes.
VERILATOR_MAKE_OPTIONS = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]
VERILATOR_ERROR_REGEX = r"%(Error|Fatal)"
VERILATOR_ERROR_TIME_REGEX = r"^\[([0-9]+)\]"
VERILATOR_TIME_UNITS_PER_NS = 1000
# Assertion messages are counted by the runner, so the model must not stop at
# the first one.
VERILATOR_ERROR_LIMIT = 100000

print_lock = threading.Lock()


class Suite:
    def __init__(self, fields, origin):
        self.name, self.toplevel, self.module, self.filelist, parameters, seed = fields
        self.origin = origin
        self.parameters = []
        if parameters != "-":
            for assignment in parameters.split(","):
                if "=" not in assignment:
                    raise ValueError(f"{origin}: bad parameter '{assignment}'")
                name, value = assignment.split("=", 1)
                self.parameters.append((name.strip(), value.strip()))
        if not seed.isdigit():
            raise ValueError(f"{origin}: seed must be a non-negative integer")
        self.seed = int(seed)
        self.test_filter = None


class Result:
    def __init__(self, name):
        self.name = name
        self.tests = 0
        self.failures = 0
        self.known = 0
        self.seconds = 0.0
        self.status = "not run"
        self.failed_tests = []
        self.notes = []


# TABLES
def read_table(path, columns, what):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t")]
        if len(fields) != columns:
            raise ValueError(
                f"{path.name}:{number}: {what} line has {len(fields)} "
                f"tab-separated fields, {columns} expected"
            )
        rows.append((fields, f"{path.name}:{number}"))
    return rows


def read_suites(path):
    suites = []
    for fields, origin in read_table(path, len(SUITE_FIELDS), "suite"):
        suites.append(Suite(fields, origin))
    names = [suite.name for suite in suites]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise ValueError(f"{path.name}: suite names repeated: {', '.join(duplicates)}")
    return suites


def read_known_failing(path):
    known = {}
    if path is None:
        return known
    for fields, origin in read_table(path, 2, "known-failing"):
        if not fields[1]:
            raise ValueError(f"{origin}: a known-failing entry needs a reason")
        known[fields[0]] = fields[1]
    return known


# FILE LISTS
def expand_file_list(list_path, rtl_dir, seen=None):
    """Return the list's words with every path made absolute.

    Paths count from the repository root. With rtl_dir, files under rtl/
    are taken from that folder instead (mutant copies).
    """
    seen = seen or set()
    if list_path in seen:
        raise ValueError(f"file list {list_path} includes itself")
    seen.add(list_path)
    if not list_path.is_file():
        raise FileNotFoundError(f"file list {list_path.relative_to(ROOT)} is missing")

    def place(word):
        path = Path(word)
        if path.is_absolute():
            return str(path)
        if rtl_dir is not None and path.parts and path.parts[0] == "rtl":
            return str(rtl_dir.joinpath(*path.parts[1:]))
        return str(ROOT / path)

    words = []
    text = re.sub(r"//.*", "", list_path.read_text())
    tokens = []
    for line in text.splitlines():
        if line.lstrip().startswith("#"):
            continue
        tokens.extend(shlex.split(line))
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F"):
            nested = Path(place(tokens[index + 1]))
            words.extend(expand_file_list(nested, rtl_dir, seen))
            index += 2
            continue
        if token in ("-v", "-y", "-I"):
            words.extend([token, place(tokens[index + 1])])
            index += 2
            continue
        if token.startswith("+incdir+"):
            folders = [place(folder) for folder in token[8:].split("+") if folder]
            words.append("+incdir+" + "+".join(folders))
        elif token.startswith(("-", "+")):
            words.append(token)
        else:
            resolved = place(token)
            if not Path(resolved).is_file():
                raise FileNotFoundError(f"{list_path.name}: source {token} is missing")
            words.append(resolved)
        index += 1
    return words


# ONE SUITE
def cocotb_environment(python):
    def ask(option):
        return subprocess.run(
            [python, "-m", "cocotb_tools.config", option],
            check=True,
            capture_output=True,
            text=True,
        ).stdout.strip()

    return {
        "PYGPI_PYTHON_BIN": python,
        "GPI_USERS": f"{ask('--libpython')};{ask('--pygpi-entry-point')}",
    }


def parse_results(path, result, error_times, units_per_ns):
    tree = ElementTree.parse(path)
    cases = []
    for case in tree.iter("testcase"):
        name = case.get("name", "?")
        properties = {
            item.get("name"): item.get("value") for item in case.iter("property")
        }
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        start = float(properties.get("sim_time_start", "nan"))
        stop = float(properties.get("sim_time_stop", "nan"))
        cases.append([name, failed, skipped, start, stop])

    # Simulator errors fail the test that was running at the time.
    unplaced = 0
    for when in error_times:
        when_ns = when / units_per_ns if when is not None else None
        for case in cases:
            if when_ns is not None and case[3] <= when_ns <= case[4]:
                case[1] = True
                break
        else:
            unplaced += 1

    result.tests = sum(1 for case in cases if not case[2])
    result.failed_tests = [case[0] for case in cases if case[1]]
    return unplaced


def simulator_command(suite, options, base_env, work):
    words = expand_file_list(ROOT / suite.filelist, options.rtl_dir)
    file_list = work / "files.f"
    file_list.write_text("\n".join(words) + "\n")

    parameter_words = []
    for name, value in suite.parameters:
        parameter_words.append(
            base_env["SIM_PARAMETER"].replace("{name}", name).replace("{value}", value)
        )
    return (
        base_env["SIM_COCOTB_CMD"]
        .replace("{file_list}", shlex.quote(str(file_list)))
        .replace("{toplevel}", suite.toplevel)
        .replace("{seed}", str(suite.seed))
        .replace("{parameters}", " ".join(shlex.quote(word) for word in parameter_words))
    )


def verilator_command(suite, build, work):
    if build.status != "built":
        raise RuntimeError(f"model {build.name} was not built: {build.status}")
    words = [
        str(build.directory / "Vtop"),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{suite.seed}",
        f"+verilator+error+limit+{VERILATOR_ERROR_LIMIT}",
        "+verilator+coverage+file+" + str(work / "coverage.dat"),
    ]
    return " ".join(shlex.quote(word) for word in words)


def run_suite(suite, options, base_env, models=None):
    result = Result(suite.name)
    work = options.build / suite.name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    log_path = work / "sim.log"
    results_path = work / "results.xml"

    try:
        if options.coverage:
            command_text = verilator_command(suite, models[build_key(suite)].result(), work)
        else:
            command_text = simulator_command(suite, options, base_env, work)
    except (OSError, ValueError) as error:
        result.status = "missing input"
        result.notes.append(str(error))
        return result
    except RuntimeError as error:
        result.status = "build error"
        result.notes.append(str(error))
        return result
    command = shlex.split(command_text)
    (work / "command.txt").write_text(command_text + "\n")

    env = dict(base_env)
    python_path = [str(ROOT / "dv"), str(ROOT / "dv" / "tests")]
    if env.get("PYTHONPATH"):
        python_path.append(env["PYTHONPATH"])
    env.update(
        {
            "PYTHONPATH": os.pathsep.join(python_path),
            "COCOTB_TEST_MODULES": suite.module,
            "COCOTB_TOPLEVEL": suite.toplevel,
            "COCOTB_RESULTS_FILE": str(results_path),
            "COCOTB_RANDOM_SEED": str(suite.seed),
            "BQK_SEED": str(suite.seed),
        }
    )
    env.pop("COCOTB_TEST_FILTER", None)
    if suite.test_filter:
        env["COCOTB_TEST_FILTER"] = rf"(^|\.){re.escape(suite.test_filter)}$"
    for name, value in suite.parameters:
        env[f"BQK_{name.upper()}"] = value
    if options.coverage:
        env.setdefault("COCOTB_TRUST_INERTIAL_WRITES", "1")
        env["TOPLEVEL_LANG"] = "verilog"

    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command,
            cwd=work,
            env=env,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            exit_code = process.wait(timeout=options.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            exit_code = None
    result.seconds = time.monotonic() - start

    log_text = log_path.read_text(errors="replace")
    if options.coverage:
        error_regex = re.compile(VERILATOR_ERROR_REGEX)
        time_regex = re.compile(VERILATOR_ERROR_TIME_REGEX)
        units_per_ns = VERILATOR_TIME_UNITS_PER_NS
    else:
        error_regex = re.compile(base_env["SIM_ERROR_REGEX"], re.MULTILINE)
        time_regex = re.compile(base_env["SIM_ERROR_TIME_REGEX"])
        units_per_ns = float(base_env["SIM_TIME_UNITS_PER_NS"])
    lines = log_text.splitlines()
    error_times = []
    for number, line in enumerate(lines):
        if error_regex.search(line):
            when = None
            for follow in lines[number : number + 3]:
                found = time_regex.search(follow)
                if found:
                    when = float(found.group(1))
                    break
            error_times.append(when)
            result.notes.append(line.strip())

    if exit_code is None:
        result.status = "timeout"
        result.notes.append(f"stopped after {options.timeout} s")
        return result
    if not results_path.is_file():
        started = COCOTB_STARTED.search(log_text) is not None
        result.status = "no results" if started else "build error"
        result.notes.append(f"no results file, simulator exit {exit_code}")
        return result
    try:
        unplaced = parse_results(results_path, result, error_times, units_per_ns)
    except ElementTree.ParseError as error:
        result.status = "bad results"
        result.notes.append(str(error))
        return result

    result.failures = len(result.failed_tests)
    if unplaced:
        result.failures += 1
        result.failed_tests.append(f"({unplaced} simulator errors outside any test)")
    if exit_code != 0 and not error_times and not result.failed_tests:
        result.failures += 1
        result.failed_tests.append(f"(simulator exit {exit_code})")
    if options.coverage and not (work / "coverage.dat").is_file():
        result.failures += 1
        result.failed_tests.append("(no coverage data written)")
    if result.tests == 0:
        result.status = "no tests"
    elif result.failures:
        result.status = "fail"
    else:
        result.status = "pass"
    return result


# VERILATOR MODELS
# Suites that share a top, a file list and parameters share one model, and
# each run takes its own seed for the random initial state.
class Build:
    def __init__(self, name, directory):
        self.name = name
        self.directory = directory
        self.status = "not built"
        self.seconds = 0.0
        self.notes = []


def build_key(suite):
    return (suite.toplevel, suite.filelist, tuple(suite.parameters))


def build_name(suite):
    parts = [suite.toplevel, Path(suite.filelist).stem]
    parts += [f"{name}-{value}" for name, value in suite.parameters]
    return "_".join(parts)


def run_logged(command, cwd, env, log, timeout):
    log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
    log.flush()
    process = subprocess.Popen(
        command,
        cwd=cwd,
        env=env,
        stdout=log,
        stderr=subprocess.STDOUT,
        start_new_session=True,
    )
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def build_model(build, suite, options, env, make_jobs):
    shutil.rmtree(build.directory, ignore_errors=True)
    build.directory.mkdir(parents=True)
    log_path = build.directory / "build.log"
    try:
        words = expand_file_list(ROOT / suite.filelist, options.rtl_dir)
        cocotb_lib = subprocess.run(
            [sys.executable, "-m", "cocotb_tools.config", "--lib-dir"],
            check=True,
            capture_output=True,
            text=True,
        ).stdout.strip()
        cocotb_share = subprocess.run(
            [sys.executable, "-m", "cocotb_tools.config", "--share"],
            check=True,
            capture_output=True,
            text=True,
        ).stdout.strip()
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        build.status = "missing input"
        build.notes.append(str(error))
        return build
    file_list = build.directory / "files.f"
    file_list.write_text("\n".join(words) + "\n")
    main_file = Path(cocotb_share) / "lib" / "verilator" / "verilator.cpp"

    command = (
        [options.verilator, "--Mdir", str(build.directory), "--top-module", suite.toplevel]
        + VERILATOR_OPTIONS
        + [f"-G{name}={value}" for name, value in suite.parameters]
        + ["-LDFLAGS", f"-Wl,-rpath,{cocotb_lib} -L{cocotb_lib} -lcocotbvpi_verilator"]
        + [str(ROOT / "dv" / "coverage.vlt"), str(main_file), "-f", str(file_list)]
        + [str(COVERAGE_BIND)]
    )
    start = time.monotonic()
    with open(log_path, "w") as log:
        status = run_logged(command, build.directory, env, log, options.build_timeout)
        if status == 0:
            status = run_logged(
                ["make", "-j", str(make_jobs), "-f", "Vtop.mk"] + VERILATOR_MAKE_OPTIONS,
                build.directory,
                env,
                log,
                options.build_timeout - (time.monotonic() - start),
            )
    build.seconds = time.monotonic() - start
    if status is None:
        build.status = "build timeout"
        build.notes.append(f"stopped after {options.build_timeout} s")
    elif status != 0 or not (build.directory / "Vtop").is_file():
        build.status = "build error"
        lines = log_path.read_text(errors="replace").splitlines()
        errors = [line for line in lines if re.search(VERILATOR_ERROR_REGEX, line)]
        build.notes.extend((errors or lines[-5:])[:10])
    else:
        build.status = "built"
    return build


def start_models(suites, options, env, pool):
    """Start each model build once and return its future by build key.

    Every build may use all jobs, because the small models finish long
    before the top.
    """
    futures = {}
    for suite in suites:
        key = build_key(suite)
        if key in futures:
            continue
        build = Build(build_name(suite), options.build / "models" / build_name(suite))

        def job(build=build, suite=suite):
            build_model(build, suite, options, env, options.jobs)
            with print_lock:
                if not options.quiet:
                    print(f"model {build.name}: {build.status} ({build.seconds:.1f} s)", flush=True)
                for note in build.notes:
                    print(f"model {build.name}: {note}", flush=True)
            return build

        futures[key] = pool.submit(job)
    return futures


# KNOWN FAILURES
def apply_known(result, known):
    """Return True if the suite's result is acceptable."""
    suite_reason = known.get(result.name)
    if result.status == "pass":
        listed = [key for key in known if key == result.name or key.startswith(result.name + "::")]
        if listed:
            result.notes.append("listed as known failing but passed: " + ", ".join(listed))
        return True
    if suite_reason is not None:
        result.known = result.failures
        result.status = "known: " + result.status
        return True
    if result.status != "fail":
        return False
    open_failures = [
        test for test in result.failed_tests if f"{result.name}::{test}" not in known
    ]
    result.known = result.failures - len(open_failures)
    if open_failures:
        return False
    result.status = "known: fail"
    return True


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Run the cocotb suites on the simulator.")
    parser.add_argument(
        "--coverage",
        action="store_true",
        help="run on Verilator with line coverage instead of the simulator",
    )
    parser.add_argument("--verilator", default="verilator", help="Verilator command")
    parser.add_argument(
        "--build-timeout", type=float, default=1800.0, help="seconds a Verilator model"
    )
    parser.add_argument("--suites-file", type=Path, default=ROOT / "dv/tests/suites.tsv")
    parser.add_argument(
        "--known-failing", type=Path, default=ROOT / "dv/tests/known_failing.tsv"
    )
    parser.add_argument("--no-known-failing", action="store_true")
    parser.add_argument("--build", type=Path, default=ROOT / "build/test")
    parser.add_argument("--summary", type=Path)
    parser.add_argument(
        "--only",
        default=os.environ.get("SUITES", ""),
        help="comma-separated suite names, or suite::test",
    )
    parser.add_argument("--rtl-dir", type=Path, help="take rtl/ files from this copy")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=900.0, help="seconds a suite")
    parser.add_argument("--quiet", action="store_true")
    options = parser.parse_args()
    options.build = options.build.resolve()
    if options.rtl_dir is not None:
        options.rtl_dir = options.rtl_dir.resolve()
    summary_path = options.summary or options.build / "summary.tsv"

    missing = [name for name in REQUIRED_ENV if not os.environ.get(name)]
    if options.coverage:
        missing = []
        if shutil.which(options.verilator) is None:
            print(f"error: {options.verilator} is not installed")
            return 2
    if missing:
        print("error: the simulator is not configured: " + ", ".join(missing) + " unset")
        return 2

    try:
        suites = read_suites(options.suites_file)
        known = (
            {} if options.no_known_failing else read_known_failing(options.known_failing)
        )
    except (OSError, ValueError) as error:
        print(f"error: {error}")
        return 2
    if not suites:
        print(f"error: no suites in {options.suites_file.name}")
        return 1

    if options.only.strip():
        by_name = {suite.name: suite for suite in suites}
        chosen = []
        for item in options.only.split(","):
            item = item.strip()
            name, _, test = item.partition("::")
            if name not in by_name:
                print(f"error: no suite named '{name}'")
                return 2
            by_name[name].test_filter = test or None
            chosen.append(by_name[name])
        suites = chosen

    base_env = dict(os.environ)
    try:
        base_env.update(cocotb_environment(sys.executable))
    except (OSError, subprocess.CalledProcessError) as error:
        print(f"error: cocotb is not usable from {sys.executable}: {error}")
        return 2

    options.build.mkdir(parents=True, exist_ok=True)
    results = []
    build_pool = ThreadPoolExecutor(max_workers=max(1, options.jobs))
    models = start_models(suites, options, base_env, build_pool) if options.coverage else None

    def job(suite):
        result = run_suite(suite, options, base_env, models)
        if not options.quiet:
            with print_lock:
                print(f"{suite.name}: {result.status} ({result.seconds:.1f} s)", flush=True)
        return result

    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        results = list(pool.map(job, suites))
    build_pool.shutdown()

    accepted = [apply_known(result, known) for result in results]

    # SUMMARY
    header = ["suite", "tests", "failures", "known", "seconds", "status"]
    rows = [
        [r.name, str(r.tests), str(r.failures), str(r.known), f"{r.seconds:.1f}", r.status]
        for r in results
    ]
    summary_path.parent.mkdir(parents=True, exist_ok=True)
    summary_path.write_text(
        "\n".join("\t".join(row) for row in [header] + rows) + "\n"
    )
    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    print()
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for result in results:
        for test in result.failed_tests:
            print(f"{result.name}: failed {test}")
        for note in result.notes[:10]:
            print(f"{result.name}: {note}")
        if len(result.notes) > 10:
            print(f"{result.name}: {len(result.notes) - 10} more lines in its log")
    total = sum(r.seconds for r in results)
    print(f"{len(results)} suites, {sum(r.tests for r in results)} tests, {total:.1f} s in all")
    if all(accepted):
        return 0
    print("FAILED: " + ", ".join(r.name for r, ok in zip(results, accepted) if not ok))
    return 1


if __name__ == "__main__":
    sys.exit(main())
