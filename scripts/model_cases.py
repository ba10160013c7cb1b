"""Model outputs of the cases that a unit's runs name."""

import os
import subprocess
import sys
import threading
from functools import partial
from pathlib import Path

from slots import Schedule, Slots

ROOT = Path(__file__).resolve().parents[1]
CASES = ROOT / "dv/tests/cases"
MODEL = ROOT / "dv/model"


def cases(unit):
    names = set()
    for line in (unit / "tests.txt").read_text().splitlines():
        for word in line.split("#", 1)[0].split()[3:]:
            if word.startswith("+case="):
                names.add(word.split("=", 1)[1])
    return sorted(names)


def stale(stimulus, out, hook):
    check = out / "check.txt"
    if not check.exists():
        return True
    inputs = [stimulus, hook, Path(__file__), *MODEL.glob("*.py")]
    return check.stat().st_mtime < max(path.stat().st_mtime for path in inputs)


def write_models(hook, model, work):
    """Run the model on every stale case of the unit that holds hook.

    The caller holds one job slot for this call. Every further model run
    takes a slot of the make jobserver that MAKEFLAGS names, or of a pool of
    one slot per core when there is none.
    """
    hook = Path(hook).resolve()
    todo = []
    for name in cases(hook.parent):
        stimulus = CASES / f"{name}.stim"
        out = work / "model" / name
        if not stimulus.exists():
            print(f"FAIL: models: {stimulus} not found")
            return 1
        if stale(stimulus, out, hook):
            todo.append((name, out))
        else:
            print(f"  model {name}: up to date")

    failed = []
    lock = threading.Lock()

    def run(name, out):
        command = [sys.executable, str(MODEL / model), "--stim", str(CASES / f"{name}.stim"), "--out", str(out)]
        result = subprocess.run(command, capture_output=True, text=True)
        with lock:
            print(f"  model {name}: {'done' if result.returncode == 0 else 'failed'}", flush=True)
            if result.returncode != 0:
                print(result.stdout + result.stderr, flush=True)
                failed.append(name)

    # Model each stale case in a job slot of its own
    jobs = os.cpu_count() or 1
    schedule = Schedule(Slots(jobs), min(jobs, max(1, len(todo))))
    for name, out in todo:
        schedule.add(partial(run, name, out))
    schedule.run()

    print(f"{'PASS' if not failed else 'FAIL'}: models ({len(todo)} cases modelled in {work / 'model'})")
    return 1 if failed else 0
