#!/usr/bin/env python3
"""Induction by a BDD or SAT check of one step of a proof harness.

A proof harness has the ports clk, free (the free inputs of a cycle), started,
rules_met and holds (one bit per property). Yosys turns every flop of the
flattened harness into an input (its present value) and an output (its next
value), and a miter joins two copies: the first takes a free state and free
inputs, the second takes the first one's next state and its own free inputs.
The miter fails when the second copy meets the rules and a target bit is low,
while the first copy is either in reset (the base case) or started, meets the
rules and holds every hypothesis bit (the step). ABC collapses the miter to a
BDD, or proves it with its SAT sweeping (iprove), and the proof passes only if
its one output is constant false.

The BDD takes the miter inputs in a fixed order: first the fields that are
only compared with constants or reduced (VC numbers, valid bits), then every
other bit by its weight within its field, least significant first. With that
order the BDD of a sum of counts stays linear in their width.

A .step file holds lines of the form "key: value". The keys are sources (the
files read by read_slang, relative to the repository), top, cut (nets made free
in every cycle), define and, once per task,
"task NAME: TARGETS | HYPOTHESES | RULES | OPTIONS", lists of holds bits and
rules bits (all rules when the field is left out). The options are sat (ABC's
iprove instead of the BDD), state (the targets read only state, so the rules
are not assumed in the later cycle) and now (the targets follow from the
hypotheses in the same cycle, checked on a free state).
"""
import argparse
import argparse
import os
import re
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def parse(path):
    config = {"cut": [], "tasks": {}}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            key, _, value = line.partition(":")
            key = key.strip()
            if key.startswith("task "):
                fields = value.split("|")
                if len(fields) not in (2, 3, 4):
                    sys.exit(f"{path}:{number}: expected TARGETS | HYPOTHESES [| RULES [| OPTIONS]]")
                options = fields[3].split() if len(fields) == 4 else []
                if set(options) - {"sat", "state", "now"}:
                    sys.exit(f"{path}:{number}: unknown option in {fields[3].strip()}")
                config["tasks"][key[5:].strip()] = tuple(
                    [int(bit) for bit in field.split()] if field.strip() != "all" else None
                    for field in (fields[:3] + ["all"] * (3 - len(fields[:3])))) + (options,)
            elif key in ("sources", "top", "cut", "define"):
                config[key] = value.split() if key != "top" else value.strip()
            else:
                sys.exit(f"{path}:{number}: unknown key {key}")
    return config


def ports(verilog, module):
    found = re.search(r"module\s+" + re.escape(module) + r"\s*\(.*?\);(.*?)endmodule", verilog, re.S)
    if not found:
        sys.exit(f"step: no module {module} in the everted design")
    return re.findall(r"^\s*(input|output)\s*(\[[^\]]*\])?\s*(\\\S+|\w+)\s*;", found.group(1), re.M)


def evert(verilog, module):
    """Every flop of the flat module becomes an input (its value) and an output (its next value)."""
    flops = re.findall(r"^  always @\(posedge clk\)\n    (\\\S+ |\w+) <= ([^;]*);\n", verilog, re.M)
    body = re.sub(r"^  always @\(posedge clk\)\n    (\\\S+ |\w+) <= ([^;]*);\n", "", verilog,
                  flags=re.M)
    if "always" in body or not flops:
        return None
    header = re.search(r"module\s+" + re.escape(module) + r"\s*\(", body)
    names = []
    extra = []
    for index, (name, value) in enumerate(flops):
        declared = re.search(r"^  reg (\[[^\]]*\] )?" + re.escape(name.strip()) + r"( |;| =)", body,
                             re.M)
        if not declared:
            return None
        width = declared.group(1) or ""
        body = re.sub(r"^  reg (\[[^\]]*\] )?" + re.escape(name.strip()) + r"( ?= [^;]*)?;",
                      f"  wire {width}{name.strip()} ;", body, count=1, flags=re.M)
        names += [f"state_{index}.q", f"state_{index}.d"]
        extra.append(f"  input {width}\\state_{index}.q ;\n  output {width}\\state_{index}.d ;\n"
                     f"  assign {name.strip()} = \\state_{index}.q ;\n"
                     f"  assign \\state_{index}.d = {value};\n")
    ports = ", ".join(f"\\{name} " for name in names)
    body = body[:header.end()] + ports + ", " + body[header.end():]
    return body.replace("endmodule", "".join(extra) + "endmodule", 1)


def plain(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name.lstrip("\\"))


def width_of(width):
    found = re.match(r"\[(\d+):(\d+)\]", width.strip())
    return int(found.group(1)) - int(found.group(2)) + 1 if found else 1


def weights(verilog, port, width):
    """Weight of every bit of an input: -1 for a control bit, else its place in its field."""
    if port is None:
        return list(range(width))
    name = r"(?<![\w.\\])" + re.escape(port) + r"\s*\[(\d+):(\d+)\]"
    starts = {}
    for high, low in re.findall(name, verilog):
        for bit in range(int(low), int(high) + 1):
            starts[bit] = max(starts.get(bit, 0), int(low))
    control = set()
    for high, low in (re.findall(name + r"\s*(?:==|!=|<|<=|>|>=)\s*\d+'", verilog) +
                      re.findall(r"(?:[!|&]|~\|)\s*" + name, verilog)):
        control.update(range(int(low), int(high) + 1))
    if not starts:
        starts = {bit: 0 for bit in range(width)}
    return [-1 if bit in control or bit not in starts else bit - starts[bit]
            for bit in range(width)]


def order(verilog, words):
    """Drive every free bit of the miter from one input, in the order of the BDD."""
    keyed = []
    for rank, (wire, width, port) in enumerate(words):
        size = width_of(width)
        for bit, weight in enumerate(weights(verilog, port, size)):
            keyed.append((weight, rank, bit, f"{wire}[{bit}]" if width.strip() else wire))
    keyed.sort()
    lines = [f"  assign {wire} = order_in[{index}];"
             for index, (_, _, _, wire) in enumerate(keyed)]
    return len(keyed), lines


def miter(verilog, module, targets, hypotheses, rules, options):
    """Two copies of the everted harness and the one output that must stay low."""
    lines = []
    connections = {"a": [], "b": []}
    words = []
    for direction, width, name in ports(verilog, module):
        if direction == "input" and name.endswith(".q"):
            state = plain(name[:-2])
            lines.append(f"  wire {width} state_{state};")
            words.append((f"state_{state}", width, None))
            connections["a"].append(f"      .{name} (state_{state})")
            connections["b"].append(f"      .{name} (a_{state}_d)")
        elif direction == "input":
            for copy in "ab":
                lines.append(f"  wire {width} {copy}_in_{plain(name)};")
                words.append((f"{copy}_in_{plain(name)}", width, name.strip()))
                connections[copy].append(f"      .{name} ({copy}_in_{plain(name)})")
        else:
            for copy in "ab":
                lines.append(f"  wire {width} {copy}_{plain(name)};")
                connections[copy].append(f"      .{name} ({copy}_{plain(name)})")
    for copy in "ab":
        lines.append(f"  {module} u_{copy} (\n" + ",\n".join(connections[copy]) + "\n  );")
    count, driven = order(verilog, words)
    lines += driven
    hypothesis = " && ".join(f"a_holds[{bit}]" for bit in hypotheses) or "1'b1"
    target = " && ".join(f"b_holds[{bit}]" for bit in targets)
    for copy in "ab":
        met = (f"{copy}_rules_met" if rules is None else
               " && ".join([f"{copy}_rules[{bit}]" for bit in rules]) or "1'b1")
        if copy == "b" and "state" in options:
            met = "1'b1"
        lines.append(f"  wire {copy}_assumed = {met};")
    if "now" in options:
        # Every state is free in the first copy, so it covers every cycle after reset.
        target = target.replace("b_holds", "a_holds")
        lines.append(f"  assign bad = a_started && a_assumed && !({target}) && {hypothesis};")
    else:
        lines.append(f"  assign bad = b_started && b_assumed && !({target}) &&")
        lines.append(f"      (!a_started || (a_assumed && {hypothesis}));")
    lines.append("endmodule")
    header = ["module step_miter (", f"    input [{count - 1}:0] order_in,", "    output bad", ");"]
    return "\n".join(header + lines) + "\n"


def run(command, log, timeout, cwd=ROOT):
    with open(log, "w") as handle:
        try:
            return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def prove(path, task, work, timeout, override=None, extra=()):
    config = parse(path)
    if task not in config["tasks"]:
        sys.exit(f"step: no task {task} in {path}")
    targets, hypotheses, rules, options = config["tasks"][task]
    options = list(options) + list(extra)
    os.makedirs(work, exist_ok=True)
    top = config["top"]
    sources = [override.get(source, source) if override else source
               for source in config["sources"]]
    everted = os.path.join(work, "everted.v")
    cuts = " ".join(f"w:{net}" for net in config["cut"])
    defines = " ".join(f"-D{define}" for define in config.get("define", []))
    script = (f"read_slang --ignore-assertions {defines} -I rtl/pkg {' '.join(sources)} --top {top}; "
              f"prep -top {top}; flatten; "
              + (f"expose -input {cuts}; " if cuts else "")
              + f"async2sync; dffunmap; opt_clean; write_verilog -noattr {everted}")
    status = run(["yosys", "-q", "-p", script], os.path.join(work, "evert.log"), timeout)
    if status != 0:
        return "ERROR" if status is not None else "TIMEOUT"
    with open(everted) as handle:
        text = evert(handle.read(), top)
    if text is None:
        return "ERROR"
    with open(everted, "w") as handle:
        handle.write(text)
    step = os.path.join(work, "miter.v")
    with open(step, "w") as handle:
        handle.write(miter(text, top, targets, hypotheses, rules, options))
    aig = os.path.join(work, "miter.aig")
    status = run(["yosys", "-q", "-p", f"read_verilog {everted} {step}; hierarchy -top step_miter; "
                  "proc; flatten; opt; techmap; opt; aigmap; "
                  f"write_aiger -zinit {aig}"], os.path.join(work, "miter.log"), timeout)
    if status != 0:
        return "ERROR" if status is not None else "TIMEOUT"
    log = os.path.join(work, "abc.log")
    # collapse -r keeps the order above, because dynamic reordering is on by default
    engine = "iprove" if "sat" in options else "collapse -r; strash; print_stats; sat"
    begin = time.time()
    # iprove writes its miter to the current folder, so ABC runs in the work folder
    status = run(["yosys-abc", "-c", f"read_aiger {aig}; print_stats; strash; {engine}"], log,
                 timeout, work)
    if status is None:
        return "TIMEOUT"
    with open(log) as handle:
        text = handle.read()
    # A BDD that is not constant may be too large to turn back into an AIG. SAT sweeping
    # then looks for the failing step on the miter itself.
    if "Strashing has failed" in text:
        left = max(1, int(timeout - (time.time() - begin)))
        status = run(["yosys-abc", "-c", f"read_aiger {aig}; print_stats; strash; iprove"], log,
                     left, work)
        if status is None:
            return "TIMEOUT"
        with open(log) as handle:
            text = handle.read()
    outputs = re.search(r"i/o\s*=\s*\d+/\s*(\d+)\s+lat\s*=\s*(\d+)", text)
    if not outputs or outputs.group(1) != "1" or outputs.group(2) != "0":
        return "ERROR"
    if re.search(r"^UNSATISFIABLE", text, re.M):
        return "PASS"
    return "FAIL" if re.search(r"^SATISFIABLE", text, re.M) else "ERROR"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step")
    parser.add_argument("task")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=480)
    parser.add_argument("--replace", nargs=2, action="append", default=[],
                        metavar=("SOURCE", "COPY"), help="read COPY in place of SOURCE")
    args = parser.parse_args()
    stem = os.path.splitext(os.path.basename(args.step))[0]
    work = os.path.abspath(os.path.join(args.build, f"{stem}_{args.task}"))
    result = prove(os.path.abspath(args.step), args.task, work, args.timeout,
                   {source: os.path.abspath(copy) for source, copy in args.replace})
    print(f"{result} {args.step} {args.task}")
    sys.exit(0 if result == "PASS" else 1)


if __name__ == "__main__":
    main()
