#!/usr/bin/env python3
"""Run one SymbiYosys task of the scheduler against copies of its sources with lines changed.

The copy is written below the build folder and named in place of the source in a
copy of the .sby file, so the product is never changed. With --bmc the task runs
as a bounded check of that depth. The script exits with 0 only when the run fails,
and with 1 when it passes or cannot run.
"""
import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))


def sections(text):
    name, found = None, {}
    for line in text.splitlines():
        match = re.fullmatch(r"\[(\w+)\]", line.strip())
        if match:
            name = match.group(1)
            found.setdefault(name, [])
        elif name:
            found[name].append(line)
    return found


def applies(line, task):
    match = re.match(r"(\w+):\s*(.*)", line)
    if match and match.group(1) not in ("mode", "depth"):
        return match.group(1) == task, match.group(2)
    return True, line


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("sby")
    parser.add_argument("task")
    parser.add_argument("source", help="file read by the task, relative to the repository")
    parser.add_argument("old", help="text of exactly one line of the source")
    parser.add_argument("new")
    parser.add_argument("--also", nargs=3, action="append", default=[],
                        metavar=("SOURCE", "OLD", "NEW"), help="one more line changed")
    parser.add_argument("--bmc", type=int, help="run as a bounded check of this depth")
    parser.add_argument("--build", default="build/formal/faults")
    parser.add_argument("--timeout", type=int, default=480)
    args = parser.parse_args()

    sby_path = os.path.abspath(args.sby)
    sby_dir = os.path.dirname(sby_path)
    work = os.path.abspath(os.path.join(args.build, f"{os.path.basename(args.sby)}_{args.task}"))
    os.makedirs(work, exist_ok=True)
    copies = {}
    for name, old, new in [(args.source, args.old, args.new)] + args.also:
        source = os.path.join(ROOT, name)
        if source not in copies:
            with open(source) as handle:
                copies[source] = handle.read()
        text = copies[source]
        if text.count(old) != 1 or "\n" in old:
            sys.exit(f"fault: the text must be found on exactly one line of {name}")
        copies[source] = text.replace(old, new)
    for source, text in copies.items():
        with open(os.path.join(work, os.path.basename(source)), "w") as handle:
            handle.write(text)

    with open(sby_path) as handle:
        parts = sections(handle.read())
    if args.task not in [line.strip() for line in parts.get("tasks", [])]:
        sys.exit(f"fault: no task {args.task} in {args.sby}")

    # Only the lines of this task are kept, so the copy runs it alone.
    out = ["[options]"]
    for line in parts["options"]:
        keep, body = applies(line, args.task)
        if keep and body.strip() and not (args.bmc and re.match(r"(mode|depth)\s", body)):
            out.append(body)
    if args.bmc:
        out += ["mode bmc", f"depth {args.bmc}"]
    for name in ("engines", "script"):
        out.append(f"[{name}]")
        for line in parts[name]:
            keep, body = applies(line, args.task)
            if keep and body.strip():
                out.append(body)
    out.append("[files]")
    replaced = set()
    for line in parts["files"]:
        if not line.strip():
            continue
        fields = line.split()
        target, origin = (fields[0], fields[1]) if len(fields) == 2 else (fields[0], fields[0])
        origin = os.path.normpath(os.path.join(sby_dir, origin))
        if origin in copies:
            replaced.add(origin)
            origin = os.path.join(work, os.path.basename(origin))
        out.append(f"{target} {origin}")
    if replaced != set(copies):
        sys.exit(f"fault: {args.sby} does not read every changed source")
    faulty = os.path.join(work, "fault.sby")
    with open(faulty, "w") as handle:
        handle.write("\n".join(out) + "\n")

    log = os.path.join(work, "fault.log")
    with open(log, "w") as handle:
        try:
            subprocess.run(["sby", "-f", "-d", os.path.join(work, "proof"), faulty],
                           stdout=handle, stderr=subprocess.STDOUT, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            print(f"TIMEOUT with the fault in {args.source}: {args.task}")
            sys.exit(1)
    with open(log) as handle:
        text = handle.read()
    result = ("FAIL" if re.search(r"DONE \(FAIL", text) else
              "PASS" if re.search(r"DONE \(PASS", text) else "ERROR")
    print(f"{result} with the fault in {args.source}: {args.task}")
    for line in re.findall(r".*(?:failed|Assert failed).*", text)[:4]:
        print("  " + line.strip())
    sys.exit(0 if result == "FAIL" else 1)


if __name__ == "__main__":
    main()
