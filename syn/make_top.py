#!/usr/bin/env python3
import argparse
import re
import sys

HEADER = re.compile(r"^module\s+(\w+)\s*#\(\s*$")
PARAM = re.compile(r"^\s*(parameter|localparam)\s+(.*?)\s*,?\s*(//.*)?$")
PORT = re.compile(r"^\s*(input|output|inout)\s+(.*?)\s*,?\s*(//.*)?$")


def read_header(path, module):
    lines = open(path, encoding="utf-8").read().splitlines()
    start = next((i for i, line in enumerate(lines)
                  if (m := HEADER.match(line)) and m.group(1) == module), None)
    if start is None:
        sys.exit(f"{path}: no parameterized module {module}")
    params, ports, in_ports = [], [], False
    for line in lines[start + 1:]:
        text = line.strip()
        if text.startswith(") ("):
            in_ports = True
            continue
        if text == ");":
            return params, ports
        if not text or text.startswith("//") or text.startswith("/*"):
            continue
        pattern = PORT if in_ports else PARAM
        match = pattern.match(line)
        if not match:
            sys.exit(f"{path}: cannot read header line: {text}")
        (ports if in_ports else params).append((match.group(1), match.group(2)))
    sys.exit(f"{path}: header of {module} does not end")


def write_top(unit, source, top, path, cfg="GR_CFG_FULL", package="gr_syn_pkg"):
    params, ports = read_header(source, unit)
    header, overrides = [], []
    for kind, text in params:
        if text.startswith("type "):
            name = text.split()[1]
            overrides.append(f".{name}({name})")
        elif kind == "parameter" and text.startswith("gr_pkg::gr_cfg_t "):
            header.append(f"localparam gr_pkg::gr_cfg_t CFG = gr_pkg::{cfg}")
            overrides.append(".CFG(CFG)")
        else:
            header.append(f"localparam {text.split(' ', 1)[1] if kind == 'parameter' else text}")
    names = [text.split()[-1] for _, text in ports]

    size = "full parameters" if cfg == "GR_CFG_FULL" else cfg
    out = [f"// Synthesis top of {unit} at {size}.",
           f"module {top}",
           f"  import {package}::*;"]
    if header:
        out.append("#(")
        out += [f"    {line}{',' if i < len(header) - 1 else ''}" for i, line in enumerate(header)]
        out.append(") (")
    else:
        out.append("(")
    out += [f"    {kind} {text}{',' if i < len(ports) - 1 else ''}"
            for i, (kind, text) in enumerate(ports)]
    out.append(");")
    out.append("")
    out.append(f"  {unit} #(")
    out += [f"      {item}{',' if i < len(overrides) - 1 else ''}" for i, item in enumerate(overrides)]
    out.append("  ) u_unit (")
    out += [f"      .{name}({name}){',' if i < len(names) - 1 else ''}" for i, name in enumerate(names)]
    out.append("  );")
    out.append("")
    out.append("endmodule")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--source", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    write_top(args.unit, args.source, args.top, args.out)


if __name__ == "__main__":
    main()
