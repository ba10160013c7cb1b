#!/usr/bin/env python3
"""Unit test runner."""

import argparse
import fcntl
import math
import os
import re
import resource
import shlex
import signal
import subprocess
import sys
import threading
import time
from functools import partial
from pathlib import Path

from slots import Schedule, Slots

UNITS_DIR = Path("dv/units")
KNOWN_ISSUES = Path("dv/known_issues.txt")
BUILD_DIR = Path("build/test")
MODELS_DIR = None

PASS_LINE = re.compile(r"\bPASS(ED)?\b")
FAIL_LINE = re.compile(r"\bFAIL(ED|URE)?\b")


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(2)


def read_tests(unit):
    tests_file = UNITS_DIR / unit / "tests.txt"
    if not tests_file.is_file():
        fail(f"{tests_file} not found")
    tests = []
    names = set()
    for number, raw in enumerate(tests_file.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 3 or not words[2].isdigit():
            fail(f"{tests_file}:{number}: expected '<run-name> <tb-top> <seed> [+plusargs...]'")
        if words[0] in names:
            fail(f"{tests_file}:{number}: run name '{words[0]}' used twice")
        for word in words[3:]:
            if not word.startswith("+"):
                fail(f"{tests_file}:{number}: '{word}' is not a plusarg")
        names.add(words[0])
        tests.append({"name": words[0], "top": words[1], "seed": words[2], "plusargs": words[3:]})
    if not tests:
        fail(f"{tests_file} lists no run")
    return tests


def read_known_issues():
    known = {}
    if not KNOWN_ISSUES.is_file():
        return known
    for raw in KNOWN_ISSUES.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        key, _, reason = line.partition(" ")
        known[key] = reason.strip()
    return known


def read_simulator_only(path):
    """Runs that the coverage step leaves to the simulator, as unit/run."""
    left_out = set()
    if not path:
        return left_out
    listing = Path(path)
    if not listing.is_file():
        fail(f"{listing} not found")
    for number, raw in enumerate(listing.read_text().splitlines(), 1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        unit, _, name = words[0].partition("/")
        if len(words) > 1 or not name or not (UNITS_DIR / unit / "tests.txt").is_file():
            fail(f"{listing}:{number}: expected '<unit>/<run-name>' with a unit of {UNITS_DIR}")
        if name not in {test["name"] for test in read_tests(unit)}:
            fail(f"{listing}:{number}: {unit} has no run named {name}")
        left_out.add(words[0])
    return left_out


def check_files(unit):
    files = UNITS_DIR / unit / "files.f"
    if not files.is_file():
        fail(f"{files} not found")
    missing = []
    for raw in files.read_text().splitlines():
        word = raw.split("//", 1)[0].split("#", 1)[0].strip()
        if not word or word.startswith(("+", "-")):
            continue
        if not Path(word).exists():
            missing.append(word)
    if missing:
        fail(f"{files} names missing files: {' '.join(missing)}")
    return files


def model_work(unit):
    """Folder of the unit's model outputs, which the runs get as +unit_work."""
    return (MODELS_DIR or BUILD_DIR) / unit


def run_hook(unit, work, name):
    """Run one of the unit's own generators, if it has it.

    prepare writes files that the builds read, so it runs before them.
    models writes the reference outputs that the runs read, so it runs
    beside the builds and before the first run.
    """
    hook = UNITS_DIR / unit / name
    if not hook.exists():
        return True
    work.mkdir(parents=True, exist_ok=True)
    log = work / f"{name}.log"
    print(f"  {name:<8} {hook}", flush=True)

    # Hold the folder while the hook writes it, because the simulator runs and
    # the coverage step share the model outputs and may start the hook together.
    # The second caller then finds every case up to date.
    with open(work / f".{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        code, seconds, processor = run_command([str(hook), str(work)], log, None)
    if code != 0:
        print(f"  BUILD-ERROR  {hook} failed, see {log}", flush=True)
        return False
    print(f"  {name:<8} {hook} ended in {seconds:.1f} s ({processor:.1f} processor seconds)", flush=True)
    return True


def judge(returncode, log):
    """A run passes on exit 0 with a PASS line and no FAIL line in its log."""
    text = log.read_text(errors="replace")
    if returncode != 0:
        return "FAIL", f"exit {returncode}"
    if FAIL_LINE.search(text):
        return "FAIL", "FAIL line in log"
    if not PASS_LINE.search(text):
        return "FAIL", "no PASS line in log"
    return "PASS", ""


def run_command(command, log, timeout):
    """Exit code (None on timeout), wall seconds and processor seconds of a command.

    The limit counts the processor seconds of each process, so that a loaded
    machine does not stop a run that a free one would finish. Four times the
    limit in wall time stops a process that waits for ever.
    """
    start = time.monotonic()
    with open(log, "w") as out:
        out.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        out.flush()
        code, processor = run_limited(command, out, 4 * timeout if timeout else None, timeout)
    return code, time.monotonic() - start, processor


def run_group(command, out, timeout):
    """Run a command in its own process group; on timeout stop the group and return None."""
    return run_limited(command, out, timeout, None)[0]


def run_limited(command, out, wall, processor_limit):
    """Exit code, None past either limit, and the processor seconds of a command and its children."""
    process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
    if processor_limit:
        seconds = max(1, math.ceil(processor_limit))
        try:
            resource.prlimit(process.pid, resource.RLIMIT_CPU, (seconds, seconds + 10))
        except ProcessLookupError:
            pass
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    # Reap the child here, so that its processor time and that of its own children can be read
    timer = threading.Timer(wall, stop) if wall else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    processor = usage.ru_utime + usage.ru_stime
    over = process.returncode == -signal.SIGXCPU or (process.returncode == -signal.SIGKILL and processor_limit
                                                     and processor >= processor_limit)
    return (None if expired.is_set() or over else process.returncode), processor


def classify(unit, name, status, known):
    key = f"{unit}/{name}"
    if key not in known:
        return status, False
    if status == "PASS":
        return "PASS", True
    return "KNOWN-FAIL", True


def write_results(path, rows):
    with open(path, "w") as out:
        for row in rows:
            out.write("\t".join(row) + "\n")


def forget(path):
    """Drop an earlier result, so that a run that stops early leaves none."""
    if path.exists():
        path.unlink()


def list_files(path):
    """Source files of a file list, with the lists it includes."""
    found = set()
    if not path.is_file():
        return found
    words = " ".join(line.split("//", 1)[0].split("#", 1)[0] for line in path.read_text().splitlines()).split()
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            found |= list_files(Path(words[index + 1]))
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] != "-f"):
            found.add(word)
    return found


def source_bytes(files):
    """Size of a file list's sources, as a measure of its build time."""
    return sum(Path(name).stat().st_size for name in list_files(files) if Path(name).is_file())


def select_runs(unit, runs):
    tests = read_tests(unit)
    if runs:
        wanted = set(runs.split(","))
        unknown = wanted - {test["name"] for test in tests}
        if unknown:
            fail(f"no run named {' '.join(sorted(unknown))} in {unit}")
        tests = [test for test in tests if test["name"] in wanted]
    return tests


class Timing:
    """Seconds taken by the runs of each top so far, to start the longest first."""

    def __init__(self):
        self.seconds = {}

    def add(self, top, seconds):
        self.seconds.setdefault(top, []).append(seconds)

    def rank(self, stage, top, size):
        # A top with no run done yet goes first, the largest of them first
        done = self.seconds.get(top)
        return (stage, 0, -size) if not done else (stage, 1, -sum(done) / len(done))


def fixed(*rank):
    return lambda: rank


def command_run(args):
    if args.runs and len(args.units) > 1:
        fail("--runs needs a single unit")
    for unit in args.units:
        forget(BUILD_DIR / unit / "results.tsv")
        if not (UNITS_DIR / unit).is_dir():
            fail(f"{UNITS_DIR / unit} not found")
    plans = {unit: (select_runs(unit, args.runs), check_files(unit)) for unit in args.units}
    known = read_known_issues()
    compile_cmd = shlex.split(args.compile)
    run_cmd = shlex.split(args.run)
    schedule = Schedule(Slots(args.jobs), args.jobs)
    timing = Timing()
    results = {unit: {} for unit in args.units}
    broken = set()

    def show(unit, name, outcome, seconds, processor):
        status, detail = outcome
        shown, is_known = classify(unit, name, status, known)
        note = ""
        if is_known and shown == "PASS":
            note = "  (known issue passes now)"
        elif is_known:
            note = f"  ({known[f'{unit}/{name}']})"
        elif detail:
            note = f"  ({detail})"
        print(f"  {shown:<11} {unit + '/' + name:<32} {seconds:6.1f} s {processor:6.1f} cpu{note}", flush=True)

    def prepare_step(unit, work):
        if not run_hook(unit, work, "prepare"):
            broken.add(unit)

    def models_step(unit):
        if unit not in broken and not run_hook(unit, model_work(unit), "models"):
            broken.add((unit, "models"))

    def compile_step(unit, files, top, work):
        if unit in broken:
            return
        top_work = work / top
        top_work.mkdir(parents=True, exist_ok=True)
        log = work / f"compile-{top}.log"
        print(f"  compile  {top}", flush=True)
        code, seconds, processor = run_command(compile_cmd + [str(files), top, str(top_work)], log, args.timeout)
        print(f"  compiled {top} in {seconds:.1f} s ({processor:.1f} processor seconds)", flush=True)
        if code != 0:
            print(f"  BUILD-ERROR  {top}, see {log}", flush=True)
            broken.add((unit, top))

    def run_step(unit, files, test, work):
        processor = 0.0
        if unit in broken:
            outcome, seconds = ("BUILD-ERROR", "prepare failed"), 0.0
        elif (unit, "models") in broken:
            outcome, seconds = ("BUILD-ERROR", "models failed"), 0.0
        elif (unit, test["top"]) in broken:
            outcome, seconds = ("BUILD-ERROR", "compile failed"), 0.0
        else:
            log = work / f"{test['name']}.log"
            command = (run_cmd + [str(files), test["top"], str(work / test["top"]), test["seed"]]
                       + test["plusargs"] + [f"+unit_work={model_work(unit)}"])
            code, seconds, processor = run_command(command, log, args.timeout)
            if code is None:
                outcome = ("TIMEOUT", f"no end within {args.timeout:.0f} processor seconds")
            else:
                outcome = judge(code, log)
            timing.add(test["top"], seconds)
        results[unit][test["name"]] = outcome
        show(unit, test["name"], outcome, seconds, processor)

    # Compile each top once, run its first line alone to fill the shared
    # image, then the other lines, the tops with the longest runs first
    for unit, (tests, files) in plans.items():
        work = BUILD_DIR / unit
        work.mkdir(parents=True, exist_ok=True)
        print(f"unit {unit}: {len(tests)} runs", flush=True)
        size = source_bytes(files)
        ready = schedule.add(partial(prepare_step, unit, work), rank=fixed(0))
        modelled = schedule.add(partial(models_step, unit), after=[ready], rank=fixed(1, -size))
        firsts = {}
        for test in tests:
            top = test["top"]
            step = partial(run_step, unit, files, test, work)
            if top in firsts:
                schedule.add(step, after=[firsts[top]], rank=partial(timing.rank, 3, top, size))
            else:
                built = schedule.add(partial(compile_step, unit, files, top, work), after=[ready],
                                     rank=fixed(1, -size))
                firsts[top] = schedule.add(step, after=[built, modelled], rank=fixed(2, -size))
    schedule.run()

    failed = 0
    for unit, (tests, _) in plans.items():
        failed += report(unit, tests, results[unit], known, BUILD_DIR / unit / "results.tsv")
    return 1 if failed else 0


def report(unit, tests, results, known, results_file):
    rows = []
    failed = 0
    for test in tests:
        status, detail = results[test["name"]]
        shown, _ = classify(unit, test["name"], status, known)
        rows.append((test["name"], status, shown, detail))
        if shown not in ("PASS", "KNOWN-FAIL"):
            failed += 1
    write_results(results_file, rows)
    passed = sum(1 for row in rows if row[2] == "PASS")
    known_fail = sum(1 for row in rows if row[2] == "KNOWN-FAIL")
    print(f"unit {unit}: {passed} passed, {failed} failed, {known_fail} known-fail", flush=True)
    print(f"{'PASS' if failed == 0 else 'FAIL'}: {unit}", flush=True)
    return 1 if failed else 0


def command_verilate(args):
    for unit in args.units:
        forget(BUILD_DIR / unit / "verilator" / "results.tsv")
        if not (UNITS_DIR / unit).is_dir():
            fail(f"{UNITS_DIR / unit} not found")
    left_out = read_simulator_only(args.simulator_only) if args.all_runs else set()

    # Compile Verilator's runtime library once for every build of this call
    os.environ["VERILATOR_RUNTIME_CACHE"] = str((BUILD_DIR / "verilator-runtime").resolve())
    plans = {}
    for unit in args.units:
        tests = read_tests(unit)
        if args.all_runs:
            kept = [test for test in tests if f"{unit}/{test['name']}" not in left_out]
            if len(kept) < len(tests):
                print(f"unit {unit}: {len(tests) - len(kept)} of {len(tests)} runs left to the simulator alone "
                      f"({args.simulator_only})", flush=True)
            tests = kept
        plans[unit] = (tests if args.all_runs else tests[:1], check_files(unit))
    known = read_known_issues()

    # Few builds at once, so that the compiler runs of each take the free
    # slots and the long runs of the largest tops can start early
    schedule = Schedule(Slots(args.jobs), args.jobs, limits={"build": max(1, args.jobs // 4)})
    timing = Timing()
    results = {unit: {} for unit in args.units}
    broken = {}

    def show(unit, name, status, detail, seconds=0.0, processor=0.0):
        key = f"{unit}/verilator" if not args.all_runs else f"{unit}/verilator/{name}"
        shown = status
        note = f"  ({detail})" if detail else ""
        if key in known:
            shown = "PASS" if status == "PASS" else "KNOWN-FAIL"
            note = "  (known issue passes now)" if status == "PASS" else f"  ({known[key]})"
        shown_name = f"{unit}/verilator {name}"
        print(f"  {shown:<11} {shown_name:<42} {seconds:6.1f} s {processor:6.1f} cpu{note}", flush=True)
        results[unit][name] = (status, shown, detail)

    def obj_of(unit, top):
        work = BUILD_DIR / unit / "verilator"
        return work / "obj" if not args.all_runs else work / top

    def prepare_step(unit):
        if not run_hook(unit, BUILD_DIR / unit, "prepare"):
            broken[unit] = "prepare failed"

    def models_step(unit):
        if unit not in broken and not run_hook(unit, model_work(unit), "models"):
            broken[unit] = "models failed"

    # The build holds one slot, and the make that Verilator starts takes
    # further ones from the same jobserver for its compiler runs
    def build_step(unit, files, top):
        if unit in broken:
            return
        work = BUILD_DIR / unit / "verilator"
        build_log = work / "build.log" if not args.all_runs else work / f"build-{top}.log"
        print(f"unit {unit}: Verilator build of {top}", flush=True)
        command = shlex.split(args.verilator) + ["-f", str(files), "--top-module", top,
                                                 "-Mdir", str(obj_of(unit, top)), "-o", "sim"]
        code, seconds, processor = run_command(command, build_log, args.build_timeout)
        print(f"unit {unit}: Verilator build of {top} ended in {seconds:.1f} s ({processor:.1f} processor seconds)",
              flush=True)
        if code is None:
            broken[(unit, top)] = f"build took over {args.build_timeout:.0f} processor seconds"
        elif code != 0:
            broken[(unit, top)] = f"see {build_log}"

    def run_step(unit, test):
        problem = broken.get(unit) or broken.get((unit, test["top"]))
        if problem:
            show(unit, test["name"], "BUILD-ERROR", problem)
            return
        work = BUILD_DIR / unit / "verilator"
        log = work / f"{test['name']}.log"
        runner = ([str(obj_of(unit, test["top"]) / "sim"), f"+verilator+seed+{test['seed']}"] + test["plusargs"]
                  + [f"+unit_work={model_work(unit)}"])

        # Start every register and memory from values drawn from the seed,
        # as the simulator does for the module that +random_state names
        if any(word.startswith("+random_state=") for word in test["plusargs"]):
            runner.append("+verilator+rand+reset+2")
        if args.coverage:
            forget(work / f"{test['name']}.dat")
            runner.append(f"+verilator+coverage+file+{work / (test['name'] + '.dat')}")
        code, seconds, processor = run_command(runner, log, args.timeout)
        timing.add(test["top"], seconds)
        if code is None:
            show(unit, test["name"], "TIMEOUT", f"no end within {args.timeout:.0f} processor seconds", seconds,
                 processor)
        else:
            show(unit, test["name"], *judge(code, log), seconds, processor)

    # Build every top, the largest first, and run each line once its top is
    # built and its unit's models are written
    for unit, (tests, files) in plans.items():
        (BUILD_DIR / unit / "verilator").mkdir(parents=True, exist_ok=True)
        size = source_bytes(files)
        ready = schedule.add(partial(prepare_step, unit), rank=fixed(0))
        modelled = schedule.add(partial(models_step, unit), after=[ready], rank=fixed(1, -size))
        built = {}
        for test in tests:
            top = test["top"]
            if top not in built:
                built[top] = schedule.add(partial(build_step, unit, files, top), after=[ready], rank=fixed(1, -size),
                                          group="build")
            schedule.add(partial(run_step, unit, test), after=[built[top], modelled],
                         rank=partial(timing.rank, 2, top, size))
    schedule.run()

    failed = 0
    for unit, (tests, _) in plans.items():
        rows = [(test["name"], *results[unit][test["name"]]) for test in tests]
        write_results(BUILD_DIR / unit / "verilator" / "results.tsv", rows)
        ok = all(row[2] in ("PASS", "KNOWN-FAIL") for row in rows)
        print(f"{'PASS' if ok else 'FAIL'}: {unit} (Verilator)", flush=True)
        failed += not ok
    return 1 if failed else 0


def command_summary(args):
    print()
    print(f"{'unit':<14} {'runs':>5} {'pass':>5} {'fail':>5} {'known':>6}  {'Verilator':<12}")
    print("-" * 54)
    total_pass = total_fail = total_known = 0
    for unit in args.units:
        rows = []
        results_file = BUILD_DIR / unit / "results.tsv"
        if results_file.is_file():
            rows = [line.split("\t") for line in results_file.read_text().splitlines() if line]
        passed = sum(1 for row in rows if row[2] == "PASS")
        known_fail = sum(1 for row in rows if row[2] == "KNOWN-FAIL")
        failed = len(rows) - passed - known_fail
        if not rows:
            failed = 1
        verilator = "not run"
        verilator_file = BUILD_DIR / unit / "verilator" / "results.tsv"
        if args.no_verilator:
            verilator = "in coverage"
        elif verilator_file.is_file():
            row = verilator_file.read_text().split("\t")
            verilator = row[2]
            if row[2] == "PASS":
                total_pass += 1
            elif row[2] == "KNOWN-FAIL":
                total_known += 1
            else:
                total_fail += 1
        else:
            total_fail += 1
        total_pass += passed
        total_fail += failed
        total_known += known_fail
        runs = str(len(rows)) if rows else "-"
        print(f"{unit:<14} {runs:>5} {passed:>5} {failed:>5} {known_fail:>6}  {verilator:<12}")
    print("-" * 54)
    line = f"{total_pass} passed, {total_fail} failed"
    if total_known:
        line += f", {total_known} known-fail"
    print(line)
    return 1 if total_fail else 0


def main():
    global BUILD_DIR, MODELS_DIR
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(BUILD_DIR), help="output folder (default: build/test)")
    parser.add_argument("--models-dir", help="folder of the model outputs, shared by the calls that name it "
                                             "(default: the output folder)")
    sub = parser.add_subparsers(dest="command", required=True)

    run = sub.add_parser("run", help="run the tests of units in the simulator")
    run.add_argument("units", nargs="+")
    run.add_argument("--compile", required=True, help="compile command prefix (FILES TOP WORKDIR follow)")
    run.add_argument("--run", required=True, help="run command prefix (FILES TOP WORKDIR SEED PLUSARGS follow)")
    run.add_argument("--runs", default="", help="comma-separated run names (default: all)")
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run.add_argument("--timeout", type=float, default=600.0, help="processor-time limit of each step in seconds")
    run.set_defaults(handler=command_run)

    verilate = sub.add_parser("verilate", help="build the testbenches of units in Verilator and run their first lines")
    verilate.add_argument("units", nargs="+")
    verilate.add_argument("--verilator", required=True, help="Verilator build command prefix")
    verilate.add_argument("--timeout", type=float, default=600.0, help="processor-time limit of each run in seconds")
    verilate.add_argument("--build-timeout", type=float, default=1800.0,
                          help="processor-time limit of each process of a build in seconds")
    verilate.add_argument("--all-runs", action="store_true", help="build every top and run every line")
    verilate.add_argument("--coverage", action="store_true", help="write a coverage file per run")
    verilate.add_argument("--simulator-only", help="list of runs that --all-runs leaves out")
    verilate.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    verilate.set_defaults(handler=command_verilate)

    summary = sub.add_parser("summary", help="print the results of earlier runs")
    summary.add_argument("units", nargs="*")
    summary.add_argument("--no-verilator", action="store_true",
                         help="the Verilator runs are left to the coverage step")
    summary.set_defaults(handler=command_summary)

    args = parser.parse_args()
    BUILD_DIR = Path(args.build_dir)
    MODELS_DIR = Path(args.models_dir) if args.models_dir else None
    sys.exit(args.handler(args))


if __name__ == "__main__":
    main()
