#!/usr/bin/env python3
"""Run one step proof against a copy of a source file with one line changed.

The copy is written below the build folder and read in place of the source, so
the product is never changed. The run is expected to fail: the script exits
with 0 only when the proof fails, and with 1 when it passes or cannot run.
"""
import argparse
import os
import sys

import step_induct


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step")
    parser.add_argument("task")
    parser.add_argument("source", help="file of the .step sources, relative to the repository")
    parser.add_argument("old", help="text of exactly one line of the source")
    parser.add_argument("new")
    parser.add_argument("--build", default="build/formal/faults")
    parser.add_argument("--timeout", type=int, default=480)
    args = parser.parse_args()
    with open(os.path.join(step_induct.ROOT, args.source)) as handle:
        text = handle.read()
    if text.count(args.old) != 1 or "\n" in args.old:
        sys.exit(f"fault: the text must be found on exactly one line of {args.source}")
    work = os.path.abspath(os.path.join(args.build, f"{os.path.basename(args.step)}_{args.task}"))
    os.makedirs(work, exist_ok=True)
    copy = os.path.join(work, os.path.basename(args.source))
    with open(copy, "w") as handle:
        handle.write(text.replace(args.old, args.new))
    result = step_induct.prove(os.path.abspath(args.step), args.task, os.path.join(work, "proof"),
                               args.timeout, {args.source: copy})
    print(f"{result} with the fault in {args.source}: {args.task}")
    sys.exit(0 if result == "FAIL" else 1)


if __name__ == "__main__":
    main()
