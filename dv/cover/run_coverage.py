#!/usr/bin/env python3
"""Build the coverage runs with Verilator, run them, merge the data and check the limits."""
import argparse
import collections
import concurrent.futures
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import RESULT, flatten_list, parse_list  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
LIMIT = 90.0
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property", re.M)
BIND = re.compile(r"^\s*bind\s+(\w+)\s+(\w+)", re.M)
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
# Verilator's runtime objects of the first build done at each optimization level
RUNTIME = {}


def parse_runs(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 7:
                sys.exit(f"{path}:{number}: expected 7 fields, got {len(fields)}")
            name, filelist, top, defines, plusargs, optimize, timeout = fields
            if not re.fullmatch(r"-O[0-3sg]", optimize):
                sys.exit(f"{path}:{number}: C++ optimization must be -O0 to -O3, -Os or -Og")
            runs.append(dict(name=name, filelist=filelist, top=top, defines=defines.split(),
                             plusargs=plusargs.split(), optimize=optimize, timeout=int(timeout)))
    return runs


def parse_exclusions(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not fields[0] or not fields[2]:
                sys.exit(f"{path}:{number}: expected file | source line | reason")
            rows.append(dict(file=fields[0], text=fields[1], reason=fields[2], where=number))
    return rows


def run_logged(command, log_path, timeout, cwd):
    with open(log_path, "a") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        # The command runs in its own process group, so a time-out also stops
        # the Verilator and compiler processes below the wrapper.
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   env=dict(os.environ, HOME=cwd), start_new_session=True)
        # wait4 gives the CPU time of the command and of every process below it that was waited for.
        deadline = time.time() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, usage.ru_utime + usage.ru_stime
            if time.time() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, _, usage = os.wait4(process.pid, 0)
                process.returncode = -signal.SIGKILL
                log.write(f"time-out after {timeout} s\n")
                return "time-out", usage.ru_utime + usage.ru_stime
            time.sleep(0.2)


def build(key, runs, build_root, jobs):
    filelist, top, defines, optimize = key
    name = runs[0]["name"]
    workdir = os.path.join(build_root, "build_" + name)
    os.makedirs(workdir, exist_ok=True)
    files = os.path.join(workdir, "files.f")
    words = []
    for path in filelist.split():
        flatten_list(path, ROOT, words)
    with open(files, "w") as handle:
        handle.write("\n".join(words) + "\n")
    # Procedural loops stay loops in the C++ (--unroll-count 1). Unrolled, every copy of a
    # per-VC loop body carried its own coverage counters, and the top-level model was four
    # times the size. Only the code that runs every cycle is optimized, at the row's level.
    command = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
               "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", "--unroll-count", "1",
               "-MAKEFLAGS", f"OPT_FAST={optimize} OPT_SLOW=-O0 OPT_GLOBAL={optimize}",
               "-j", str(jobs), "--output-groups", "0", "--Mdir", os.path.join(workdir, "obj"),
               "--top-module", top, "-f", files, os.path.join(HERE, "coverage.vlt"), "-o", "sim"]
    command += [f"-D{define}" for define in defines]
    if optimize != "-O0":
        command[command.index("-MAKEFLAGS") + 1] += f" -f {os.path.join(HERE, 'testbench.mk')}"
    # The runtime is compiled with the same flags in every build of one optimization level, so
    # a build copies the objects of one done before it. Make's -o keeps them, because they
    # depend on the makefile that each verilation writes anew.
    obj = os.path.join(workdir, "obj")
    donor = RUNTIME.get(optimize)
    if donor:
        os.makedirs(obj, exist_ok=True)
        runtime = [name for name in os.listdir(donor)
                   if name.startswith("verilated") and name.endswith((".o", ".d"))]
        for name in runtime:
            shutil.copy(os.path.join(donor, name), obj)
        keep = " ".join(f"-o {name}" for name in runtime if name.endswith(".o"))
        command[command.index("-MAKEFLAGS") + 1] += " " + keep
    log_path = os.path.join(workdir, "build.log")
    open(log_path, "w").close()
    start = time.time()
    status, cpu = run_logged(command, log_path, max(run["timeout"] for run in runs), ROOT)
    if status == 0:
        RUNTIME.setdefault(optimize, obj)
    return key, status, time.time() - start, cpu, os.path.join(obj, "sim"), log_path


def simulate(run, binary, build_root, seed):
    workdir = os.path.join(build_root, run["name"])
    os.makedirs(workdir, exist_ok=True)
    data = os.path.join(workdir, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    log_path = os.path.join(workdir, "run.log")
    open(log_path, "w").close()
    command = [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}"] + run["plusargs"] + [f"+seed={seed}"]
    start = time.time()
    status, cpu = run_logged(command, log_path, run["timeout"], workdir)
    passed = failed = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = RESULT.match(line.strip())
            if match:
                passed, failed = int(match.group(1)), int(match.group(2))
    ok = status == 0 and passed and failed == 0 and os.path.exists(data)
    reason = f"{passed} checks" if ok else f"exit {status}, result {passed} passed, {failed} failed"
    return run, ok, reason, time.time() - start, cpu, data, log_path


def read_info(path):
    """Line and branch counts per source file of an lcov file."""
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = files.setdefault(os.path.relpath(line[3:], ROOT),
                                           dict(lines={}, branches={}))
            elif line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                current["lines"][int(number)] = current["lines"].get(int(number), 0) + int(count)
            elif line.startswith("BRDA:"):
                number, block, branch, count = line[5:].split(",")
                key = (int(number), block, branch, len(current["branches"]))
                current["branches"][key] = 0 if count == "-" else int(count)
            elif line in ("end_of_record", "") or line.startswith(("TN:", "LF:", "LH:", "BRF:",
                                                                     "BRH:", "FN", "FNF:", "FNH:")):
                continue
            else:
                sys.exit(f"coverage: unparsed line in {path}: {line}")
    return files


def apply_exclusions(files, exclusions):
    excluded = []
    for row in exclusions:
        record = files.get(row["file"])
        if not row["text"]:
            # A row without a source line names a file that holds no statement at all.
            if record is not None:
                sys.exit(f"coverage: exclusion on line {row['where']} says {row['file']} has no "
                         "points, but it has")
            excluded.append((row["file"], 0, row["reason"]))
            continue
        if record is None:
            # The file itself is then reported without data, which fails the run.
            continue
        with open(os.path.join(ROOT, row["file"])) as handle:
            source = [text.strip() for text in handle]
        numbers = [number for number, text in enumerate(source, 1) if text == row["text"]]
        if row["text"].startswith("function "):
            # A function row covers the whole body, down to its endfunction.
            body = []
            for first in numbers:
                last = first
                while last < len(source) and not source[last - 1].startswith("endfunction"):
                    last += 1
                body += range(first, last + 1)
            numbers = body
        hit = [number for number in numbers
               if number in record["lines"] or any(key[0] == number for key in record["branches"])]
        if not hit:
            sys.exit(f"coverage: exclusion on line {row['where']} matches no measured line "
                     f"of {row['file']}: {row['text']}")
        for number in hit:
            record["lines"].pop(number, None)
            for key in [key for key in record["branches"] if key[0] == number]:
                del record["branches"][key]
            excluded.append((row["file"], number, row["reason"]))
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and judge the data of the last run without building")
    args = parser.parse_args()

    start = time.time()
    build_root = os.path.abspath(args.build)
    os.makedirs(build_root, exist_ok=True)
    runs = parse_runs(args.runs)
    exclusions = parse_exclusions(args.exclusions)

    # TESTS THAT CI RUNS HERE ONLY
    failures = []
    for test in parse_list(os.path.join(ROOT, "dv", "tests.list")):
        if test["status"] != "coverage":
            continue
        if not any(test["filelist"] in run["filelist"].split() and test["top"] == run["top"]
                   and set(test["defines"]) <= set(run["defines"])
                   and test["plusargs"] == run["plusargs"] for run in runs):
            failures.append(f"test {test['name']} runs in CI only here, and no run matches it")
    groups = collections.OrderedDict()
    for run in runs:
        groups.setdefault((run["filelist"], run["top"], tuple(run["defines"]), run["optimize"]),
                          []).append(run)

    # BUILDS AND RUNS
    # The largest build goes first, and each run starts as soon as its build is done.
    failed_runs = []
    datas = []
    order = sorted(groups, key=lambda key: -max(run["timeout"] for run in groups[key]))
    if args.report_only:
        order = []
        for run in runs:
            workdir = os.path.join(build_root, run["name"])
            data = os.path.join(workdir, "coverage.dat")
            result = None
            if os.path.exists(os.path.join(workdir, "run.log")):
                with open(os.path.join(workdir, "run.log"), errors="replace") as log:
                    for line in log:
                        match = RESULT.match(line.strip())
                        if match:
                            result = (int(match.group(1)), int(match.group(2)))
            if result and result[0] > 0 and result[1] == 0 and os.path.exists(data):
                datas.append(data)
            else:
                failures.append(f"run {run['name']}: no passing run with coverage data")
                failed_runs.append(run["name"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = [pool.submit(build, key, groups[key], build_root, args.jobs) for key in order]
        sims = []
        for future in concurrent.futures.as_completed(builds):
            key, status, seconds, cpu, binary, log_path = future.result()
            print(f"build {'PASS' if status == 0 else 'FAIL'} {groups[key][0]['name']:28} "
                  f"{seconds:7.1f} s {cpu:7.1f} s CPU  [{log_path}]", flush=True)
            if status != 0:
                failures.append(f"build of {groups[key][0]['name']}: exit {status}")
                failed_runs += [run["name"] for run in groups[key]]
                continue
            sims += [pool.submit(simulate, run, binary, build_root, args.seed) for run in groups[key]]
        for future in concurrent.futures.as_completed(sims):
            run, ok, reason, seconds, cpu, data, log_path = future.result()
            print(f"run   {'PASS' if ok else 'FAIL'} {run['name']:28} {seconds:7.1f} s {cpu:7.1f} s CPU  "
                  f"{reason}  [{log_path}]", flush=True)
            if ok:
                datas.append(data)
            else:
                failures.append(f"run {run['name']}: {reason}")
                failed_runs.append(run["name"])

    # MERGE
    merged = os.path.join(build_root, "merged.dat")
    info = os.path.join(build_root, "merged.info")
    for path in (merged, info):
        if os.path.exists(path):
            os.remove(path)
    if datas:
        subprocess.run(["verilator_coverage", "--write", merged] + sorted(datas), check=False)
        subprocess.run(["verilator_coverage", "--write-info", info, merged], check=False)
    if not os.path.exists(merged) or not os.path.exists(info):
        failures.append("no merged coverage data")
        print("\n".join(f"FAIL {failure}" for failure in failures))
        return 1

    # LINES AND BRANCHES OVER RTL
    files = {name: record for name, record in read_info(info).items() if name.startswith("rtl/")}
    excluded = apply_exclusions(files, exclusions)
    # A package holds types, constants and functions that Verilator inlines, so it carries
    # no points. Every other source file without data was never built and fails the run.
    unmeasured = []
    for base, _, names in os.walk(os.path.join(ROOT, "rtl")):
        for name in names:
            path = os.path.relpath(os.path.join(base, name), ROOT)
            if (name.endswith(".sv") and not name.endswith("_pkg.sv") and path not in files
                    and not any(row["file"] == path and not row["text"] for row in exclusions)):
                unmeasured.append(path)
    units = collections.OrderedDict()
    for name in sorted(files):
        unit = name.split("/")[1]
        record = files[name]
        counts = units.setdefault(unit, [0, 0, 0, 0])
        counts[0] += sum(1 for count in record["lines"].values() if count > 0)
        counts[1] += len(record["lines"])
        counts[2] += sum(1 for count in record["branches"].values() if count > 0)
        counts[3] += len(record["branches"])
    total = [sum(counts[index] for counts in units.values()) for index in range(4)]
    report = [f"{'unit':10} {'lines':>16} {'branches':>16}"]
    for unit, counts in list(units.items()) + [("rtl", total)]:
        report.append(f"{unit:10} {counts[0]:6}/{counts[1]:<6} {percent(counts[0], counts[1]):5.1f} % "
                      f"{counts[2]:6}/{counts[3]:<6} {percent(counts[2], counts[3]):5.1f} %")
    report.append(f"excluded: {len(excluded)} source lines from {len(exclusions)} rows")
    for path in sorted(unmeasured):
        report.append(f"no data: {path}")
        failures.append(f"{path} has no coverage data")
    if not total[1] or not total[3]:
        failures.append("no line or branch points of rtl/ in the report")
    line_rate, branch_rate = percent(total[0], total[1]), percent(total[2], total[3])
    if line_rate < LIMIT:
        failures.append(f"line coverage {line_rate:.1f} % below {LIMIT:.0f} %")
    if branch_rate < LIMIT:
        failures.append(f"branch coverage {branch_rate:.1f} % below {LIMIT:.0f} %")

    # COVER POINTS
    # Points of one label are summed over every instance of their module.
    expected = {}
    bound_into = {}
    for folder in ("dv/cover", "rtl"):
        for base, _, names in os.walk(os.path.join(ROOT, folder)):
            for name in sorted(names):
                if not name.endswith(".sv"):
                    continue
                path = os.path.join(base, name)
                with open(path) as handle:
                    text = handle.read()
                for target, module in BIND.findall(text):
                    bound_into[module] = target
                for match in COVER_LABEL.finditer(text):
                    line = text.count("\n", 0, match.start(1)) + 1
                    expected[(os.path.relpath(path, ROOT), match.group(1))] = line
    counts = collections.Counter()
    with open(merged, errors="replace") as handle:
        for line in handle:
            match = POINT.match(line.strip())
            if not match:
                if line.startswith("C "):
                    sys.exit(f"coverage: unparsed line in {merged}: {line.strip()[:120]}")
                continue
            fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", match.group(1)))
            if fields.get("t") != "user":
                continue
            source = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
            counts[(source, fields.get("o", ""))] += int(match.group(2))
    if not expected:
        failures.append("no cover property found in dv/cover or rtl")
    report.append("")
    report.append(f"{'cover point':44} {'bound into':22} {'count':>10}")
    unhit = []
    for key in sorted(set(expected) | set(counts)):
        if not key[0].startswith(("rtl/", "dv/cover/")):
            continue
        module = os.path.splitext(os.path.basename(key[0]))[0]
        where = bound_into.get(module, module)
        state = "" if key in counts else "  (not in the data)"
        report.append(f"{key[1]:44} {where:22} {counts.get(key, 0):10}{state}")
        if counts.get(key, 0) == 0:
            failures.append(f"cover point {key[1]} of {key[0]} not hit")
            unhit.append(f"{key[0]}:{expected.get(key, 0)} {module} (bound into {where}) {key[1]}")

    # GAPS
    # Unhit points, then every rtl/ file below the limit with its unreached lines and branches
    gaps = [f"# runs without data: {' '.join(failed_runs) if failed_runs else 'none'}",
            "# cover points not hit: file:line, module, bound into, label"] + unhit
    gaps.append("# rtl/ files below 90 % of lines or branches, with unreached lines and branches")
    for name in sorted(files):
        record = files[name]
        lines_hit = sum(1 for count in record["lines"].values() if count > 0)
        branches_hit = sum(1 for count in record["branches"].values() if count > 0)
        line_rate = percent(lines_hit, len(record["lines"]))
        branch_rate = percent(branches_hit, len(record["branches"]))
        if line_rate >= LIMIT and branch_rate >= LIMIT:
            continue
        with open(os.path.join(ROOT, name)) as handle:
            source = handle.read().split("\n")
        gaps.append(f"{name} lines {lines_hit}/{len(record['lines'])} ({line_rate:.1f} %) "
                    f"branches {branches_hit}/{len(record['branches'])} ({branch_rate:.1f} %)")
        for number in sorted(number for number, count in record["lines"].items() if count == 0):
            gaps.append(f"  line {number}: {source[number - 1].strip()[:90]}")
        for key in sorted(key for key, count in record["branches"].items() if count == 0):
            gaps.append(f"  branch {key[0]} block {key[1]} branch {key[2]}: "
                        f"{source[key[0] - 1].strip()[:90]}")
    with open(os.path.join(build_root, "gaps.txt"), "w") as handle:
        handle.write("\n".join(gaps) + "\n")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    report.append("")
    report.append(f"coverage run took {time.time() - start:.0f} s of wall time, "
                  f"{usage.ru_utime:.0f} s user and {usage.ru_stime:.0f} s system CPU")
    with open(os.path.join(build_root, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
        handle.write("\n".join(f"excluded {name}:{number}  {reason}" for name, number, reason in excluded)
                     + "\n")
    print("\n".join(report))
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"coverage: {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
