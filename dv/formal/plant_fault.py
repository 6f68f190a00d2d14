#!/usr/bin/env python3
"""Run step proofs against copies of a source file with one line changed.

The copy is written below the build folder and read in place of the source, so
the product is never changed. Every run is expected to fail: the script exits
with 0 only when every proof fails, and with 1 when one passes or cannot run.
One fault is given on the command line, or --list names a file of faults, one
a line: step file, task, source, the text of one line and its faulty form,
separated by tabs. The miter of the task is decided by SAT sweeping.
"""
import argparse
import os
import sys
import time

import step_induct


def plant(step, task, source, old, new, build, timeout):
    with open(os.path.join(step_induct.ROOT, source)) as handle:
        text = handle.read()
    if text.count(old) != 1 or "\n" in old:
        sys.exit(f"fault: the text must be found on exactly one line of {source}")
    work = os.path.abspath(os.path.join(build, f"{os.path.basename(step)}_{task}"))
    os.makedirs(work, exist_ok=True)
    copy = os.path.join(work, os.path.basename(source))
    with open(copy, "w") as handle:
        handle.write(text.replace(old, new))
    begin = time.time()
    # A failing step makes the BDD large, while SAT sweeping finds it at once on the same miter.
    result = step_induct.prove(os.path.join(step_induct.ROOT, step), task,
                               os.path.join(work, "proof"), timeout, {source: copy}, ["sat"])
    print(f"{result:8} {time.time() - begin:5.0f} s  {step} {task}, fault in {source}", flush=True)
    return result == "FAIL"


def faults(path):
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 5:
                sys.exit(f"{path}:{number}: expected five fields separated by tabs")
            yield fields


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("fault", nargs="*", metavar="STEP TASK SOURCE OLD NEW",
                        help="step file, task, source relative to the repository, the text "
                        "of exactly one line of it and its faulty form")
    parser.add_argument("--list", help="file of faults, one a line")
    parser.add_argument("--only", default="", help="run only the faults of this task")
    parser.add_argument("--build", default="build/formal/faults")
    parser.add_argument("--timeout", type=int, default=480)
    args = parser.parse_args()
    if args.list:
        work = [fields for fields in faults(args.list) if not args.only or fields[1] == args.only]
    elif len(args.fault) == 5:
        work = [args.fault]
    else:
        parser.error("give one fault or --list")
    if not work:
        sys.exit("fault: nothing selected")
    failed = [fields for fields in work if plant(*fields, args.build, args.timeout)]
    print(f"fault: {len(failed)} of {len(work)} proofs fail with their fault")
    sys.exit(0 if len(failed) == len(work) else 1)


if __name__ == "__main__":
    main()
