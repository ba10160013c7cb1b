# Command line of the stimulus case generators

import argparse
import os

from gr_model import run_model, write_outputs
from gr_stim import Scenario


def parse_case_args(description, model_out="build/model", argv=None):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", default="dv/tests/cases", help="folder of the stimulus files")
    parser.add_argument("--model-out", default=model_out, help="folder of the model outputs")
    parser.add_argument("--case", action="append", help="case name (default: every case)")
    return parser.parse_args(argv)


def run_cases(program, cases, names, generate):
    """Generate each named case; generate(name, function, seed) prints its line and returns its errors."""
    failures = 0
    for name in names:
        if name not in cases:
            print(f"{program}: unknown case {name}")
            failures += 1
            continue
        function, seed = cases[name]
        errors = generate(name, function, seed)
        for error in errors:
            print(f"        {error}")
        failures += bool(errors)
    print(f"{'PASS' if not failures else 'FAIL'}: {program} ({len(names) - failures}/{len(names)} cases)")
    return 1 if failures else 0


def model_case(script, name, function, seed, args, lossy=False):
    """Write a top-level case and its model outputs.

    Returns the case's intent, the model results, the stimulus size and the
    error of a stimulus file at or over its size limit.
    """
    scenario = Scenario(name, f"dv/model/{script} --case {name} (seed {seed})", seed)
    expect = function(scenario)
    path = os.path.join(args.out, f"{name}.stim")
    size = scenario.writer.save(path)
    ideal, estimate, comparison = run_model(path)
    write_outputs(os.path.join(args.model_out, name), path, ideal, estimate, comparison,
                  lossy and ideal.stim.mode == "lossy")
    limit = expect.get("max_bytes", 1 << 20)
    size_errors = [f"{path} is {size} bytes, over {limit >> 20} MB"] if size >= limit else []
    return expect, (ideal, estimate, comparison), size, size_errors
