#!/usr/bin/env python3
"""Run one scheduler unit test against a copy of a source with one line changed.

The file list of the scheduler bench is copied below the build folder with the
changed copy in place of the source, so the product is never changed. The
simulator command comes from SIM_RUN and SIM_TOP as in make test. The script
exits with 0 only when the test fails, and with 1 when it passes or cannot run.
"""
import argparse
import os
import shlex
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))


def flattened(path, base):
    lines = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line.startswith("+incdir+"):
                lines.append("+incdir+" + os.path.join(base, line[len("+incdir+"):]))
            else:
                lines.append(os.path.join(base, line))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source", help="file of the bench's list, relative to the repository")
    parser.add_argument("old", help="text of exactly one line of the source")
    parser.add_argument("new")
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="build/formal/sim_faults")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    source = os.path.join(ROOT, args.source)
    with open(source) as handle:
        text = handle.read()
    if text.count(args.old) != 1 or "\n" in args.old:
        sys.exit(f"fault: the text must be found on exactly one line of {args.source}")
    work = os.path.abspath(args.build)
    os.makedirs(work, exist_ok=True)
    copy = os.path.join(work, os.path.basename(source))
    with open(copy, "w") as handle:
        handle.write(text.replace(args.old, args.new))

    lines = flattened(os.path.join(ROOT, "dv", "unit", "sched", "files.f"), ROOT)
    if source not in lines:
        sys.exit(f"fault: the scheduler bench does not read {args.source}")
    filelist = os.path.join(work, "files.f")
    with open(filelist, "w") as handle:
        handle.write("\n".join(copy if line == source else line for line in lines) + "\n")

    command = shlex.split(os.environ.get("SIM_RUN", "")) + ["-f", filelist]
    command += shlex.split(os.environ.get("SIM_TOP", "")) + ["tb"]
    command += [f"+define+{define}" for define in args.define] + [f"+seed={args.seed}"]
    if len(command) < 5:
        sys.exit("fault: SIM_RUN and SIM_TOP must name the simulator")
    log = os.path.join(work, "run.log")
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
        except subprocess.TimeoutExpired:
            print(f"TIMEOUT with the fault in {args.source}")
            sys.exit(1)
    with open(log) as handle:
        errors = [line.strip() for line in handle if "error" in line.lower()]
    verdict = "FAIL" if result.returncode != 0 else "PASS"
    print(f"{verdict} with the fault in {args.source}")
    for line in errors[:4]:
        print("  " + line)
    sys.exit(0 if verdict == "FAIL" else 1)


if __name__ == "__main__":
    main()
