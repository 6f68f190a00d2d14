#!/usr/bin/env python3
"""Run the formal proofs and print one line per proof and a summary.

The SECDED codec is proved at every data width that an ECC RAM wrapper has in
any build of gr_pkg, and the widths are read from the elaborated design each
run. The SymbiYosys proofs and the step proofs (.step files, run by step_induct.py) are
listed in dv/formal/proofs.list. A proof
passes only on an explicit pass from its prover, and a time-out, an error or
an undecided result fails the run.
"""
import argparse
import concurrent.futures
import json
import os
import re
import subprocess
import sys
import time

import step_induct

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILDS = ["FULL", "LAYOUT", "R8", "R16", "FORMAL"]
RAMS = ("gr_ram_sp", "gr_ram_1r1w")
CODEC_FILES = ["rtl/ecc/gr_secded_pkg.sv", "rtl/ecc/gr_secded_enc.sv", "rtl/ecc/gr_secded_dec.sv",
               "dv/formal/secded/gr_secded_codec_check.sv"]


def run(command, log, timeout, cwd=ROOT):
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def ram_params(node, found):
    if isinstance(node, dict):
        if node.get("kind") == "InstanceBody" and node.get("name") in RAMS:
            params = {member["name"]: member.get("value") for member in node.get("members", [])
                      if member.get("kind") == "Parameter"}
            found.add((node.get("name"), params.get("WIDTH"), params.get("ECC")))
        for value in node.values():
            ram_params(value, found)
    elif isinstance(node, list):
        for value in node:
            ram_params(value, found)


def literal(text):
    match = re.fullmatch(r"\d+'[sS]?[dDbB](\d+)", text or "")
    if not match:
        sys.exit(f"formal: unparsed parameter value {text!r}")
    return int(match.group(1), 2 if "b" in text.lower().split("'")[1] else 10)


def ecc_widths(build_dir):
    """Widths of the ECC RAM wrappers in every build.

    The full build is dumped only below one input slice, one output slice, the
    statistics and the ECC counters, because the whole radix-64 tree is too
    large. The R8 build is dumped whole, and every wrapper it has must also
    appear in the scoped dumps, so a RAM moved elsewhere fails the run."""
    widths = set()
    scopes = ["u_core.g_in[0]", "u_core.g_out[0]", "u_core.u_stats", "u_core.u_ecc"]
    for index, build in enumerate(BUILDS):
        for scoped in (True, False) if build == "R8" else (True,):
            out = os.path.join(build_dir, f"ast_{build}_{'scoped' if scoped else 'whole'}.json")
            command = ["slang", "--quiet", "-f", "rtl/gr_core.f",
                       "dv/formal/secded/gr_ram_widths.sv", "--top", "gr_ram_widths",
                       "-G", f"BUILD={index}", "--ast-json", out]
            if scoped:
                for scope in scopes:
                    command += ["--ast-json-scope", f"gr_ram_widths.{scope}"]
            if run(command, out + ".log", 600) != 0:
                sys.exit(f"formal: elaboration of {build} failed, see {out}.log")
            with open(out) as handle:
                tree = json.loads("[" + handle.read() + "]")
            found = set()
            ram_params(tree, found)
            if not found:
                sys.exit(f"formal: no RAM wrapper found in {build}")
            if build == "R8" and not scoped and found != scoped_found:
                sys.exit(f"formal: RAM wrappers outside the scoped dump: {found - scoped_found}")
            scoped_found = found
            widths |= {literal(width) for _, width, ecc in found if literal(ecc) == 1}
    return sorted(widths)


def secded(width, build_dir, timeout):
    """Combinational miter, collapsed to a BDD by ABC; a constant-false output is the proof."""
    base = os.path.join(build_dir, f"secded_{width}")
    aig = base + ".aig"
    script = (f"read_slang {' '.join(CODEC_FILES)} --top gr_secded_codec_check -G WIDTH={width}; "
              "prep -top gr_secded_codec_check; flatten; chformal -remove; techmap; aigmap; "
              f"write_aiger -zinit {aig}")
    status = run(["yosys", "-q", "-p", script], base + ".yosys.log", timeout)
    if status != 0:
        return "ERROR" if status is not None else "TIMEOUT"
    status = run(["yosys-abc", "-c", f"read_aiger {aig}; print_stats; strash; collapse -r -o; "
                  "strash; sat"], base + ".abc.log", timeout)
    if status is None:
        return "TIMEOUT"
    with open(base + ".abc.log") as handle:
        text = handle.read()
    hamming = next(bits for bits in range(1, 16) if (1 << bits) >= width + bits + 1)
    position_w = (width + hamming).bit_length()
    inputs = re.search(r"i/o\s*=\s*(\d+)/\s*(\d+)", text)
    if not inputs or (int(inputs.group(1)), int(inputs.group(2))) != (width + 2 + 2 * position_w,
                                                                     1):
        return "ERROR"
    if re.search(r"^UNSATISFIABLE", text, re.M):
        return "PASS"
    return "FAIL" if re.search(r"^SATISFIABLE", text, re.M) else "ERROR"


def sby_jobs(long_runs):
    """Proofs named in dv/formal/proofs.list: file, task and status (required or long)."""
    jobs = []
    with open(os.path.join(ROOT, "dv", "formal", "proofs.list")) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or fields[2] not in ("required", "long"):
                sys.exit(f"proofs.list:{number}: expected file | task | required or long")
            path = os.path.join(ROOT, fields[0])
            if not os.path.isfile(path):
                sys.exit(f"proofs.list:{number}: no file {fields[0]}")
            if fields[2] == "required" or long_runs:
                jobs.append((path, fields[1] or None))
    return jobs


def sby(path, task, build_dir, timeout):
    if path.endswith(".step"):
        stem = os.path.splitext(os.path.basename(path))[0] + f"_{task}"
        return step_induct.prove(path, task, os.path.join(build_dir, stem), timeout)
    stem = os.path.splitext(os.path.basename(path))[0] + (f"_{task}" if task else "")
    work = os.path.join(build_dir, stem)
    command = ["sby", "-f", "-d", work, path] + ([task] if task else [])
    status = run(command, work + ".log", timeout, cwd=os.path.dirname(path))
    if status is None:
        return "TIMEOUT"
    with open(work + ".log") as handle:
        text = handle.read()
    if status == 0 and re.search(r"DONE \(PASS, rc=0\)", text):
        return "PASS"
    return "FAIL" if re.search(r"DONE \(FAIL", text) else "ERROR"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default=".")
    parser.add_argument("--timeout", type=int, default=480)
    parser.add_argument("--long", action="store_true", help="also the proofs outside CI")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    only = re.compile(args.only)

    # The SymbiYosys proofs go first and the widest codecs next, so the longest runs
    # overlap.
    work = []
    for path, task in sby_jobs(args.long):
        name = os.path.relpath(path, ROOT) + (f" {task}" if task else "")
        if only.search(name):
            work.append((name, sby, (path, task, build_dir, args.timeout)))
    if only.search("secded"):
        for width in sorted(ecc_widths(build_dir), reverse=True):
            work.append((f"secded_{width}", secded, (width, build_dir, args.timeout)))
    if not work:
        sys.exit("formal: nothing selected")

    def timed(function, params):
        begin = time.time()
        return function(*params), time.time() - begin

    start = time.time()
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(timed, function, params): name for name, function, params in work}
        for future in concurrent.futures.as_completed(futures):
            result, seconds = future.result()
            failed += result != "PASS"
            print(f"{result:8} {seconds:5.0f} s  {futures[future]}", flush=True)
    print(f"formal: {len(work) - failed} passed, {failed} failed "
          f"in {time.time() - start:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
