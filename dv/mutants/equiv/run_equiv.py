#!/usr/bin/env python3
"""Prove a mutant equivalent to the original RTL with eqy or SymbiYosys.

Usage:
    python3 dv/mutants/equiv/run_equiv.py --id M019 --build build/equiv [--set LEAVES=8]

The run folder BUILD/<id>[-NAME-VALUE...] gets gold/rtl (the RTL as it is),
gate/rtl (the same with the mutant's line replaced, as the mutant runner
does), the files of this folder, and the mutant's configuration with each
@NAME@ replaced by its --set value. <id>.eqy runs in eqy. <id>.sby runs in
SymbiYosys on a miter that instantiates both sides, so the mutated module is
renamed to NAME_mutant in gate/rtl. The tool's exit code is returned.
"""
import argparse
import csv
import importlib.util
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))


def load_mutant_runner():
    spec = importlib.util.spec_from_file_location("run_mutants",
                                                  os.path.join(ROOT, "dv", "mutants",
                                                               "run_mutants.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--id", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE")
    args = parser.parse_args()

    runner = load_mutant_runner()
    rows = {row["id"]: row for row in runner.read_table(args.table)}
    if args.id not in rows:
        sys.exit(f"{args.id} is not in {args.table}")
    row = rows[args.id]
    values = dict(item.split("=", 1) for item in args.set)

    name = "-".join([args.id] + [f"{key}-{value}" for key, value in sorted(values.items())])
    run = os.path.abspath(os.path.join(args.build, name))
    if os.path.exists(run):
        shutil.rmtree(run)
    os.makedirs(run)

    # Gold and gate sources
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(run, side, "rtl"))
    line = runner.apply_mutation(os.path.join(run, "gate"), row)
    if line is None:
        sys.exit(f"{args.id}: line gone from {row['file']}")
    print(f"{args.id}: {row['file']}:{line}: {row['new'].strip()}")
    config = f"{args.id}.eqy"
    command = ["eqy", "-f", config]
    if os.path.exists(os.path.join(HERE, f"{args.id}.sby")):
        config = f"{args.id}.sby"
        command = ["sby", "-f", config]
        mutated = os.path.join(run, "gate", row["file"])
        with open(mutated) as handle:
            text = re.sub(r"^module (\w+)", r"module \1_mutant", handle.read(), count=1,
                          flags=re.MULTILINE)
        with open(mutated, "w") as handle:
            handle.write(text)

    # Configuration
    for entry in os.listdir(HERE):
        if entry.endswith((".sv", ".v")):
            shutil.copy2(os.path.join(HERE, entry), run)
    with open(os.path.join(HERE, config)) as handle:
        text = handle.read()
    for key, value in values.items():
        text = text.replace(f"@{key}@", value)
    if re.search(r"@\w+@", text):
        sys.exit(f"{args.id}.eqy still has a placeholder; pass it with --set")
    with open(os.path.join(run, config), "w") as handle:
        handle.write(text)

    done = subprocess.run(command, cwd=run, capture_output=True, text=True)
    with open(os.path.join(run, "run.log"), "w") as handle:
        handle.write(done.stdout + done.stderr)
    for text_line in done.stdout.splitlines()[-4:]:
        print(text_line)
    print(f"{name}: {'equivalent' if done.returncode == 0 else 'NOT PROVED'} "
          f"({command[0]} exit {done.returncode}, log {os.path.join(run, 'run.log')})")
    return done.returncode


if __name__ == "__main__":
    sys.exit(main())
