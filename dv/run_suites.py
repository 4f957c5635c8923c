#!/usr/bin/env python3
import argparse
import os
import re
import select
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
SIMULATOR_SETTINGS = "SIM_COCOTB_CMD SIM_PARAMETER SIM_ERROR_REGEX SIM_ERROR_TIME_REGEX SIM_TIME_UNITS_PER_NS".split()
SUMMARY_HEADER = ["suite", "tests", "failures", "known", "seconds", "status"]
# A log without this line never loaded cocotb, so the simulator stopped while
# building the design.
COCOTB_STARTED = "Initialized cocotb"

# VERILATOR
# Line coverage also counts each if and else arm and each case item, which
# verilator_coverage reports as branches. The cover points and the assertion
# start after the first reset are bound in from coverage_bind.sv. Small files
# and functions keep the C++ compile of the top in minutes. The signals that
# the testbench reads are made public in coverage.vlt.
VERILATOR_OPTIONS = (
    "--cc --exe --vpi --prefix Vtop -o Vtop --timescale 1ns/1ps"
    " --assert --coverage-line --coverage-user --x-assign unique --x-initial unique"
    " -Wno-fatal -Wno-lint -Wno-style --output-split 5000 --output-split-cfuncs 5000"
).split()
VERILATOR_MAKE_OPTIONS = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]
VERILATOR_SETTINGS = {"SIM_ERROR_REGEX": r"%(Error|Fatal)", "SIM_ERROR_TIME_REGEX": r"^\[([0-9]+)\]",
                      "SIM_TIME_UNITS_PER_NS": "1000"}
# Assertion messages are counted here, so the model must not stop at the first.
VERILATOR_RUN_OPTIONS = ["+verilator+rand+reset+2", "+verilator+error+limit+100000"]
MODEL_TIMEOUT = 1800
# The cover modules import these packages of rtl/, which the file list of a
# unit such as the FFT does not hold.
COVERAGE_PACKAGES = ["bqk_pkg.sv", "bqk_lms_pkg.sv"]

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class Suite:
    def __init__(self, fields, origin):
        self.name, self.toplevel, self.module, self.filelist, parameters, self.seed = fields
        pairs = [item.split("=", 1) for item in parameters.split(",")] if parameters != "-" else []
        if any(len(pair) != 2 for pair in pairs) or not self.seed.isdigit():
            raise ValueError(f"{origin}: parameters must be NAME=VALUE,... or -, and the seed a number")
        self.parameters = [(name.strip(), value.strip()) for name, value in pairs]
        self.test = None
        self.tests = self.failures = self.known = 0
        self.seconds = 0.0
        self.status = "not run"
        self.failed = []
        self.passed = []
        self.notes = []


# TABLES
def read_table(path, columns):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t")]
        if len(fields) != columns or not all(fields):
            raise ValueError(f"{path.name}:{number}: {columns} tab-separated fields expected")
        rows.append((fields, f"{path.name}:{number}"))
    return rows


def file_list_words(list_path, rtl_dir):
    """Return the list's words with paths made absolute, rtl/ taken from rtl_dir."""
    def place(word):
        path = Path(word)
        if rtl_dir is not None and not path.is_absolute() and path.parts[0] == "rtl":
            return rtl_dir.joinpath(*path.parts[1:])
        return ROOT / path

    words = []
    tokens = shlex.split(re.sub(r"//.*", "", list_path.read_text()))
    while tokens:
        token = tokens.pop(0)
        if token in ("-f", "-F"):
            words += file_list_words(place(tokens.pop(0)), rtl_dir)
        elif token.startswith(("-", "+")):
            words.append(token)
        elif place(token).is_file():
            words.append(str(place(token)))
        else:
            raise FileNotFoundError(f"{list_path.name}: source {token} is missing")
    return words


def write_file_list(suite, options, folder):
    path = folder / "files.f"
    path.write_text("\n".join(file_list_words(ROOT / suite.filelist, options.rtl_dir)) + "\n")
    return path


def cocotb_config(option):
    return subprocess.run([sys.executable, "-m", "cocotb_tools.config", option],
                          check=True, capture_output=True, text=True).stdout.strip()


# JOB SLOTS
# Under make -j the runner has the one slot that make gave it and takes a
# token from make's jobserver for each further process, so that the targets
# of make ci share the cores. Without a jobserver only --jobs limits it. The
# runner's own slots are bytes in a pipe of its own, so that a waiting job
# takes whichever kind is free first.
class Slots:
    def __init__(self, jobs):
        self.limit = threading.Semaphore(jobs)
        self.own = os.pipe()
        os.set_blocking(self.own[0], False)
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.server = os.open(fifo.group(1), os.O_RDWR | os.O_NONBLOCK) if fifo else None
        os.write(self.own[1], b"+" * (1 if fifo else jobs))

    def take(self):
        self.limit.acquire()
        sources = [self.own[0]] + ([self.server] if self.server is not None else [])
        while True:
            for source in select.select(sources, [], [])[0]:
                try:
                    return source, os.read(source, 1)
                except BlockingIOError:
                    continue

    def give(self, slot):
        source, token = slot
        os.write(self.own[1] if source == self.own[0] else self.server, token)
        self.limit.release()

    def run(self, commands, work, env, log_path, timeout):
        """Run the commands in one slot while each exits 0; return the last exit code, None after a time-out."""
        (Path(work) / "command.txt").write_text("".join(shlex.join(command) + "\n" for command in commands))
        token = self.take()
        start = time.monotonic()
        status = 0
        try:
            with open(log_path, "w") as log:
                for command in commands:
                    if status != 0:
                        break
                    process = subprocess.Popen(command, cwd=work, env=env, stdout=log, stderr=subprocess.STDOUT,
                                               start_new_session=True)
                    try:
                        status = process.wait(timeout=max(1.0, timeout - (time.monotonic() - start)))
                    except subprocess.TimeoutExpired:
                        os.killpg(process.pid, signal.SIGKILL)
                        process.wait()
                        status = None
        finally:
            self.give(token)
        return status, time.monotonic() - start


# VERILATOR MODELS
# Suites with the same top, file list and parameters share one model, and
# each run starts from its own seed.
def model_key(suite):
    return "_".join([suite.toplevel, Path(suite.filelist).stem] + [f"{n}-{v}" for n, v in suite.parameters])


def build_model(suite, options, env, slots):
    """Return the model's folder, or raise RuntimeError with the reason."""
    folder = options.build / "models" / model_key(suite)
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    library = cocotb_config("--lib-dir")
    main_file = Path(cocotb_config("--share")) / "lib/verilator/verilator.cpp"
    file_list = write_file_list(suite, options, folder)
    listed = {Path(word).name for word in file_list.read_text().split()}
    packages = [str((options.rtl_dir or ROOT / "rtl") / package) for package in COVERAGE_PACKAGES
                if package not in listed]
    verilate = (["verilator", "--Mdir", str(folder), "--top-module", suite.toplevel] + VERILATOR_OPTIONS
                + [f"-G{name}={value}" for name, value in suite.parameters]
                + ["-LDFLAGS", f"-Wl,-rpath,{library} -L{library} -lcocotbvpi_verilator"]
                + [str(ROOT / "dv/coverage.vlt"), str(main_file), "-f", str(file_list)]
                + packages + [str(ROOT / "dv/coverage_bind.sv")])
    # The C++ compile joins make's jobserver where there is one.
    compile_model = ["make", "-f", "Vtop.mk"] + VERILATOR_MAKE_OPTIONS
    if slots.server is None:
        compile_model.append(f"-j{options.jobs}")
    status, seconds = slots.run([verilate, compile_model], folder, env, folder / "build.log", MODEL_TIMEOUT)
    if status != 0 or not (folder / "Vtop").is_file():
        lines = (folder / "build.log").read_text(errors="replace").splitlines()
        errors = [line for line in lines if re.search(VERILATOR_SETTINGS["SIM_ERROR_REGEX"], line)]
        raise RuntimeError(f"model {folder.name} not built: " + ("timed out" if status is None else
                                                                 "; ".join((errors or lines[-3:])[:5])))
    if not options.quiet:
        say(f"model {folder.name}: built ({seconds:.1f} s)")
    return folder


# ONE SUITE
def suite_command(suite, options, settings, work, model):
    if model is not None:
        return [str(model.result() / "Vtop"), f"+verilator+seed+{suite.seed}",
                f"+verilator+coverage+file+{work / 'coverage.dat'}"] + VERILATOR_RUN_OPTIONS
    parameters = [settings["SIM_PARAMETER"].replace("{name}", name).replace("{value}", value)
                  for name, value in suite.parameters]
    return shlex.split(settings["SIM_COCOTB_CMD"]
                       .replace("{file_list}", shlex.quote(str(write_file_list(suite, options, work))))
                       .replace("{toplevel}", suite.toplevel).replace("{seed}", suite.seed)
                       .replace("{parameters}", shlex.join(parameters)))


def run_suite(suite, options, settings, slots, model):
    work = options.build / suite.name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    try:
        command = suite_command(suite, options, settings, work, model)
    except (OSError, RuntimeError, subprocess.CalledProcessError) as error:
        suite.status = "missing input" if isinstance(error, OSError) else "build error"
        suite.notes.append(str(error))
        return

    env = dict(settings)
    env.pop("COCOTB_TEST_FILTER", None)
    env.update({"PYTHONPATH": os.pathsep.join(filter(None, [str(ROOT / "dv"), str(ROOT / "dv/tests"),
                                                             env.get("PYTHONPATH")])),
                "COCOTB_TEST_MODULES": suite.module, "COCOTB_TOPLEVEL": suite.toplevel,
                "COCOTB_RESULTS_FILE": str(work / "results.xml"),
                "COCOTB_RANDOM_SEED": suite.seed, "BQK_SEED": suite.seed})
    env.update({f"BQK_{name.upper()}": value for name, value in suite.parameters})
    if suite.test:
        env["COCOTB_TEST_FILTER"] = rf"(^|\.){re.escape(suite.test)}$"
    if model is not None:
        env.setdefault("COCOTB_TRUST_INERTIAL_WRITES", "1")
        env["TOPLEVEL_LANG"] = "verilog"

    exit_code, suite.seconds = slots.run([command], work, env, work / "sim.log", options.timeout)
    check_results(suite, settings, exit_code, work, model is not None)
    if not options.quiet:
        say(f"{suite.name}: {suite.status} ({suite.seconds:.1f} s)")


def check_results(suite, settings, exit_code, work, coverage):
    # An error line fails the test that ran at the time printed within the
    # next three lines.
    log_text = (work / "sim.log").read_text(errors="replace")
    lines = log_text.splitlines()
    error_regex = re.compile(settings["SIM_ERROR_REGEX"])
    time_regex = re.compile(settings["SIM_ERROR_TIME_REGEX"])
    error_times = []
    for number, line in enumerate(lines):
        if error_regex.search(line):
            found = [match for match in map(time_regex.search, lines[number : number + 3]) if match]
            error_times.append(float(found[0].group(1)) / float(settings["SIM_TIME_UNITS_PER_NS"]) if found else None)
            suite.notes.append(line.strip())

    if exit_code is None:
        suite.status = "timeout"
        suite.notes.append(f"stopped after {suite.seconds:.0f} s")
        return
    if not (work / "results.xml").is_file():
        suite.status = "no results" if COCOTB_STARTED in log_text else "build error"
        suite.notes.append(f"no results file, simulator exit {exit_code}")
        return
    try:
        cases = []
        for case in ElementTree.parse(work / "results.xml").iter("testcase"):
            times = {item.get("name"): item.get("value") for item in case.iter("property")}
            failed = case.find("failure") is not None or case.find("error") is not None
            cases.append([case.get("name", "?"), failed, case.find("skipped") is not None,
                          float(times.get("sim_time_start", "nan")), float(times.get("sim_time_stop", "nan"))])
    except (ElementTree.ParseError, ValueError) as error:
        suite.status = "bad results"
        suite.notes.append(str(error))
        return

    unplaced = 0
    for when in error_times:
        running = [case for case in cases if when is not None and case[3] <= when <= case[4]]
        if running:
            running[0][1] = True
        else:
            unplaced += 1
    suite.tests = sum(1 for case in cases if not case[2])
    suite.failed = [case[0] for case in cases if case[1]]
    suite.passed = [case[0] for case in cases if not case[1] and not case[2]]
    if unplaced:
        suite.failed.append(f"({unplaced} simulator errors outside any test)")
    if exit_code != 0 and not error_times and not suite.failed:
        suite.failed.append(f"(simulator exit {exit_code})")
    if coverage and not (work / "coverage.dat").is_file():
        suite.failed.append("(no coverage data written)")
    suite.failures = len(suite.failed)
    suite.status = "no tests" if suite.tests == 0 else "fail" if suite.failures else "pass"


def accept(suite, known):
    """Mark known failures, and return True where the suite's result is acceptable."""
    listed = [key for key in [f"{suite.name}::{test}" for test in suite.passed] if key in known]
    if suite.status == "pass" and suite.name in known:
        listed.append(suite.name)
    if listed:
        suite.notes.append("listed as known failing but passed: " + ", ".join(listed))
    if suite.status == "pass":
        return True
    if suite.name in known:
        suite.known = suite.failures
        suite.status = "known: " + suite.status
        return True
    suite.known = sum(1 for test in suite.failed if f"{suite.name}::{test}" in known)
    if suite.status != "fail" or suite.known < suite.failures:
        return False
    suite.status = "known: fail"
    return True


# ORDER
# The longest suites start first, by the wall times of the last summary in
# the build folder where it holds every suite, or else by lanes times source
# files.
def expected_seconds(suites, summary_path):
    recorded = {}
    if summary_path.is_file():
        for fields in (line.split("\t") for line in summary_path.read_text().splitlines()[1:]):
            if len(fields) == len(SUMMARY_HEADER) and re.fullmatch(r"[0-9]+\.[0-9]", fields[4]):
                recorded[fields[0]] = float(fields[4])
    if all(suite.name in recorded for suite in suites):
        return recorded
    expected = {}
    for suite in suites:
        lanes = dict(suite.parameters).get("LANES", "1")
        try:
            sources = len(file_list_words(ROOT / suite.filelist, None))
        except OSError:
            sources = 0
        expected[suite.name] = (int(lanes) if lanes.isdigit() else 1) * sources
    return expected


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Run the cocotb suites on the simulator, or on Verilator with coverage.")
    parser.add_argument("--coverage", action="store_true", help="run on Verilator with line coverage")
    parser.add_argument("--suites-file", type=Path, default=ROOT / "dv/tests/suites.tsv")
    parser.add_argument("--known-failing", type=Path, default=ROOT / "dv/tests/known_failing.tsv")
    parser.add_argument("--no-known-failing", action="store_true")
    parser.add_argument("--build", type=Path, default=ROOT / "build/test")
    parser.add_argument("--summary", type=Path)
    parser.add_argument("--only", default=os.environ.get("SUITES", ""), help="comma-separated suite or suite::test")
    parser.add_argument("--rtl-dir", type=Path, help="take rtl/ files from this copy")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=900.0, help="seconds a suite")
    parser.add_argument("--quiet", action="store_true")
    options = parser.parse_args()
    options.build = options.build.resolve()
    options.rtl_dir = options.rtl_dir.resolve() if options.rtl_dir else None
    summary_path = options.summary or options.build / "summary.tsv"

    # SETTINGS
    settings = dict(os.environ)
    if options.coverage:
        settings.update(VERILATOR_SETTINGS)
        missing = [tool for tool in ("verilator", "make") if shutil.which(tool) is None]
    else:
        missing = [name for name in SIMULATOR_SETTINGS if not settings.get(name)]
    if missing:
        print("error: the simulator is not configured: " + ", ".join(missing) + " missing")
        return 2
    try:
        suites = [Suite(fields, origin) for fields, origin in read_table(options.suites_file, 6)]
        known = {} if options.no_known_failing else dict(fields for fields, _ in read_table(options.known_failing, 2))
        settings.update({"PYGPI_PYTHON_BIN": sys.executable,
                         "GPI_USERS": f"{cocotb_config('--libpython')};{cocotb_config('--pygpi-entry-point')}"})
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"error: {error}")
        return 2
    by_name = {suite.name: suite for suite in suites}
    if len(by_name) != len(suites) or not suites:
        print(f"error: {options.suites_file.name} has no suites, or repeats a name")
        return 2
    if options.only.strip():
        chosen = [item.strip().partition("::") for item in options.only.split(",")]
        unknown = [name for name, _, _ in chosen if name not in by_name]
        if unknown:
            print("error: no suite named " + ", ".join(unknown))
            return 2
        for name, _, test in chosen:
            by_name[name].test = test or None
        suites = [by_name[name] for name in dict.fromkeys(name for name, _, _ in chosen)]

    # RUN
    options.build.mkdir(parents=True, exist_ok=True)
    expected = expected_seconds(suites, summary_path)
    slots = Slots(max(1, options.jobs))
    models = {}
    with ThreadPoolExecutor(max_workers=2 * len(suites)) as pool:
        for suite in sorted(suites, key=lambda suite: -expected[suite.name]):
            if options.coverage and model_key(suite) not in models:
                models[model_key(suite)] = pool.submit(build_model, suite, options, settings, slots)
        runs = [pool.submit(run_suite, suite, options, settings, slots, models.get(model_key(suite)))
                for suite in sorted(suites, key=lambda suite: -expected[suite.name])]
        for run in runs:
            run.result()
    accepted = {suite.name: accept(suite, known) for suite in suites}

    # SUMMARY
    rows = [SUMMARY_HEADER] + [[suite.name, str(suite.tests), str(suite.failures), str(suite.known),
                                f"{suite.seconds:.1f}", suite.status] for suite in suites]
    summary_path.parent.mkdir(parents=True, exist_ok=True)
    summary_path.write_text("".join("\t".join(row) + "\n" for row in rows))
    widths = [max(len(row[column]) for row in rows) for column in range(len(SUMMARY_HEADER))]
    print()
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for suite in suites:
        for line in [f"failed {test}" for test in suite.failed] + suite.notes[:10]:
            print(f"{suite.name}: {line}")
        if len(suite.notes) > 10:
            print(f"{suite.name}: {len(suite.notes) - 10} more lines in its log")
    print(f"{len(suites)} suites, {sum(suite.tests for suite in suites)} tests, "
          f"{sum(suite.seconds for suite in suites):.1f} s of simulation")
    failed = [name for name, ok in accepted.items() if not ok]
    if failed:
        print("FAILED: " + ", ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
