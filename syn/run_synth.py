#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import make_top  # noqa: E402


def read_units(path):
    units = []
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 6:
            sys.exit(f"{path}:{number}: expected 6 fields, got {len(fields)}")
        name, module, source, copies, boxes, keeps = fields
        units.append(dict(name=name, module=module, source=source, copies=int(copies),
                          boxes=boxes.split(), keeps=keeps.split()))
    return units


def read_libraries(path):
    libraries = []
    for line in open(path, encoding="utf-8"):
        line = line.split("#", 1)[0].strip()
        if line:
            library = os.path.expandvars(line)
            if not os.path.isfile(library):
                sys.exit(f"{path}: library not found: {library}")
            libraries.append(library)
    return libraries


def read_design(path):
    includes, sources = [], []
    for word in shlex.split(open(path, encoding="utf-8").read(), comments=True):
        if word.startswith("+incdir+"):
            includes.append(word[len("+incdir+"):])
        else:
            sources.append(word)
    return includes, sources


def run_unit(unit, args, libraries, includes, sources):
    out = os.path.join(args.build, unit["name"])
    os.makedirs(out, exist_ok=True)
    for stale in ("summary.txt", "run.txt"):
        if os.path.exists(os.path.join(out, stale)):
            os.remove(os.path.join(out, stale))
    top = f"gr_syn_{unit['name']}"
    top_file = os.path.join(out, f"{top}.sv")
    make_top.write_top(unit["module"], unit["source"], top, top_file, args.cfg, args.package)

    command = [word.replace("{out}", out) for word in shlex.split(os.environ["SYNTH_RUN"])]
    command += ["-top", top, "-out", out, "-sdc", args.sdc, "-threads", str(args.threads)]
    for library in libraries:
        command += ["-lib", library]
    for directory in includes:
        command += ["-include", directory]
    for define in args.define:
        command += ["-define", define]
    for box in unit["boxes"]:
        command += ["-blackbox", box]
    for module in unit["keeps"]:
        command += ["-keep", module]
    command += ["--"] + sources + [args.types, top_file]

    start = time.monotonic()
    with open(os.path.join(out, "log.txt"), "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
        try:
            _, status, usage = os.wait4(process.pid, 0)
            code = os.waitstatus_to_exitcode(status)
        except KeyboardInterrupt:
            process.kill()
            raise
    seconds = time.monotonic() - start
    peak_mb = usage.ru_maxrss / 1024
    with open(os.path.join(out, "run.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"exit {code}\nseconds {seconds:.0f}\npeak_mb {peak_mb:.0f}\n")
    print(f"{unit['name']:12s} exit {code}  {seconds:6.0f} s  {peak_mb:6.0f} MB", flush=True)
    return code == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="syn/units.list")
    parser.add_argument("--libraries", default="syn/libraries.f")
    parser.add_argument("--design", default="rtl/gr_core.f")
    parser.add_argument("--types", default="syn/tops/gr_syn_pkg.sv")
    parser.add_argument("--sdc", default="syn/gr_unit.sdc")
    parser.add_argument("--cfg", default="GR_CFG_FULL")
    parser.add_argument("--package", default="gr_syn_pkg")
    parser.add_argument("--build", required=True)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--define", action="append", default=["GR_ASAP7_MACROS"])
    parser.add_argument("--only", default=".")
    args = parser.parse_args()

    units = [unit for unit in read_units(args.units) if re.search(args.only, unit["name"])]
    if not units:
        sys.exit(f"no unit matches {args.only}")
    libraries = read_libraries(args.libraries)
    includes, sources = read_design(args.design)
    failed = [unit["name"] for unit in units
              if not run_unit(unit, args, libraries, includes, sources)]
    if failed:
        sys.exit(f"synthesis failed: {' '.join(failed)}")


if __name__ == "__main__":
    main()
