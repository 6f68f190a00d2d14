#!/usr/bin/env python3
"""Run the test list in parallel and print one summary line.

Each test must exit 0 and print a line "N passed, M failed" with N > 0 and
M == 0. Tests marked known-issue run and are reported, but do not fail the
run. Tests marked long run only with --long (make test-long), outside CI.
Tests marked coverage run with --long too, and in CI only as the runs of the
same bench and plusargs in dv/cover/runs.list, which make coverage checks. The
simulator command comes from the environment (SIM_RUN, SIM_TOP, SIM_SEED),
which the Makefile sets from the tool include.

Each test's line gives its wall and processor time. The verdicts are also
written to BUILD/verdicts.txt when the run ends, where the mutant runs take
their baseline from.
"""
import argparse
import collections
import concurrent.futures
import os
import re
import resource
import shlex
import signal
import subprocess
import sys
import threading
import time

# The limit of the test list is on processor time, because a shared machine can
# stretch the wall time of a run several times over. The wall-clock limit is
# WALL_FACTOR times as long and only catches a run that has stopped working.
WALL_FACTOR = 4


class ProcessorTimeout(Exception):
    pass


RESULT = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed")
# The testbenches print a failed check on a line that starts with FAIL or ERROR.
FAILURE = re.compile(r"^(FAIL|ERROR)\b")


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 8:
                sys.exit(f"{path}:{number}: expected 8 fields, got {len(fields)}")
            name, simulator, filelist, top, defines, plusargs, timeout, status = fields
            if simulator not in ("sim", "verilator"):
                sys.exit(f"{path}:{number}: unknown simulator {simulator}")
            if status not in ("required", "long", "coverage", "known-issue"):
                sys.exit(f"{path}:{number}: unknown status {status}")
            tests.append(dict(name=name, simulator=simulator, filelist=filelist, top=top,
                              defines=defines.split(), plusargs=plusargs.split(),
                              timeout=int(timeout), status=status))
    return tests


def flatten_list(path, root, out):
    """Expand a file list whose paths are relative to the repository root."""
    with open(os.path.join(root, path)) as handle:
        words = shlex.split(handle.read(), comments=True)
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            flatten_list(words[index + 1], root, out)
            index += 2
            continue
        if word.startswith("+incdir+"):
            out.append("+incdir+" + os.path.join(root, word[len("+incdir+"):]))
        elif word.startswith("-I") and len(word) > 2:
            out.append("+incdir+" + os.path.join(root, word[2:]))
        elif word.startswith(("-", "+")):
            out.append(word)
        else:
            out.append(os.path.join(root, word))
        index += 1
    return out


def command_for(test, root, workdir, seed):
    # Tests of one file list name the same flattened list, because the simulator's
    # compile cache is keyed on the command line.
    folder = os.path.join(os.path.dirname(workdir), "lists")
    os.makedirs(folder, exist_ok=True)
    filelist = os.path.join(folder, test["filelist"].replace("/", "_"))
    with open(f"{filelist}.{test['name']}", "w") as handle:
        handle.write("\n".join(flatten_list(test["filelist"], root, [])) + "\n")
    os.replace(f"{filelist}.{test['name']}", filelist)
    if test["simulator"] == "sim":
        command = shlex.split(os.environ["SIM_RUN"])
        command += ["-f", filelist, os.environ["SIM_TOP"], test["top"],
                    os.environ["SIM_SEED"], str(seed)]
        command += [f"+define+{define}" for define in test["defines"]]
        plusargs = test["plusargs"]
        if "+random_start" in plusargs:
            command += shlex.split(os.environ["SIM_RANDOM_START"])
            plusargs = [word for word in plusargs if word != "+random_start"]
        command += plusargs + [f"+seed={seed}"]
        return [command]
    # The generated C++ is compiled without optimization: large testbenches
    # otherwise take longer to build than to run. It is compiled file by file,
    # because -j 2 alone concatenates it into two units per kind, which for the
    # top-level testbench are about 130 MB of C++ each.
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
             "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
             "-j", "2", "--output-groups", "0", "--Mdir", os.path.join(workdir, "obj"),
             "--top-module", test["top"], "-f", filelist, "-o", "sim"]
    build += [f"-D{define}" for define in test["defines"]]
    run = [os.path.join(workdir, "obj", "sim"), f"+verilator+seed+{seed}",
           "+verilator+rand+reset+2"] + test["plusargs"] + [f"+seed={seed}"]
    return [build, run]


LOG_CAP = 64 << 20
TAIL_LINES = 400


def run_capped(command, workdir, log, timeout, processor, first_failure=False):
    """Run a command, copying its output to the log up to LOG_CAP bytes.

    A run that prints past the cap is stopped: only a flood of error messages
    gets there. The last lines are kept so the result line is never lost.
    With first_failure the run is also stopped at its first failed check.
    """
    process = subprocess.Popen(command, cwd=workdir, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, env=dict(os.environ, HOME=workdir))
    # The limit is set from here rather than in the child, which a thread pool makes unsafe.
    limit = max(1, int(processor))
    try:
        resource.prlimit(process.pid, resource.RLIMIT_CPU, (limit, limit + 10))
    except ProcessLookupError:
        pass
    deadline = time.time() + timeout
    written = 0
    tail = collections.deque(maxlen=TAIL_LINES)
    flooded = stopped = False
    timer = threading.Timer(timeout, process.kill)
    timer.start()
    try:
        for raw in process.stdout:
            line = raw.decode(errors="replace")
            if written < LOG_CAP:
                log.write(line)
                written += len(raw)
            else:
                tail.append(line)
                if not flooded:
                    flooded = True
                    process.kill()
            if first_failure and not stopped and FAILURE.match(line):
                stopped = True
                process.kill()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    finally:
        timer.cancel()
    if tail:
        log.write("... log cut ...\n")
        log.writelines(tail)
    seconds = usage.ru_utime + usage.ru_stime
    if time.time() >= deadline and not (flooded or stopped):
        raise subprocess.TimeoutExpired(command, timeout)
    if (process.returncode == -signal.SIGXCPU or seconds >= processor) and not (flooded or stopped):
        raise ProcessorTimeout(seconds)
    return process.returncode, flooded, stopped, seconds


def run_one(test, root, build_root, seed, first_failure):
    workdir = os.path.join(build_root, test["name"])
    os.makedirs(workdir, exist_ok=True)
    log_path = os.path.join(workdir, "run.log")
    start = time.time()
    cpu = 0.0
    verdict = "FAIL"
    reason = ""
    with open(log_path, "w") as log:
        try:
            for command in command_for(test, root, workdir, seed):
                log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
                log.flush()
                remaining = WALL_FACTOR * test["timeout"] - (time.time() - start)
                if remaining <= 0:
                    raise subprocess.TimeoutExpired(command, test["timeout"])
                if cpu >= test["timeout"]:
                    raise ProcessorTimeout(0.0)
                returncode, flooded, stopped, seconds = run_capped(
                    command, workdir, log, remaining, test["timeout"] - cpu, first_failure)
                cpu += seconds
                if flooded:
                    reason = f"error flood, log cut at {LOG_CAP >> 20} MB"
                    break
                if stopped:
                    reason = "stopped at the first failed check"
                    break
                if returncode != 0:
                    reason = f"exit {returncode}"
                    break
            else:
                reason = "no result line"
        except subprocess.TimeoutExpired:
            reason = f"wall-clock time-out after {WALL_FACTOR * test['timeout']} s"
        except ProcessorTimeout as error:
            cpu += error.args[0]
            reason = f"processor time-out after {test['timeout']} s"
        except OSError as error:
            reason = f"cannot run: {error}"
    passed = failed = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = RESULT.match(line.strip())
            if match:
                passed, failed = int(match.group(1)), int(match.group(2))
    if reason in ("", "no result line") and passed is not None:
        if failed == 0 and passed > 0:
            verdict, reason = "PASS", f"{passed} checks"
        else:
            reason = f"{passed} passed, {failed} failed"
    return test, verdict, reason, time.time() - start, cpu, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--long", action="store_true", help="run the long tests only")
    parser.add_argument("--first-failure", action="store_true",
                        help="stop each test at its first failed check (mutant runs)")
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    matched = [test for test in parse_list(args.list) if re.search(args.only, test["name"])]
    tests = [test for test in matched if (test["status"] in ("long", "coverage")) == args.long]
    # Tests with the longest limits start first, so the short ones fill the end of the run.
    tests.sort(key=lambda test: -test["timeout"])
    if not tests:
        other = "make test" if args.long else "make test-long"
        names = " ".join(test["name"] for test in matched)
        sys.exit(f"no test selected{f' ({names} run with {other})' if names else ''}")
    required_passed = required_failed = 0
    known = []
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    verdicts = os.path.join(build, "verdicts.txt")
    if os.path.exists(verdicts):
        os.remove(verdicts)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool, \
            open(verdicts + ".part", "w") as record:
        futures = [pool.submit(run_one, test, root, build, args.seed, args.first_failure)
                   for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, verdict, reason, seconds, cpu, log_path = future.result()
            tag = f"{verdict} (known issue)" if test["status"] == "known-issue" else verdict
            print(f"{tag:22} {test['name']:32} {seconds:7.1f} s  cpu {cpu:7.1f} s  {reason}  "
                  f"[{log_path}]", flush=True)
            record.write(f"{test['name']} {verdict} seed {args.seed}\n")
            if test["status"] == "known-issue":
                known.append((test["name"], verdict))
            elif verdict == "PASS":
                required_passed += 1
            else:
                required_failed += 1
    os.replace(verdicts + ".part", verdicts)
    for name, verdict in known:
        print(f"known issue, not counted: {name} {verdict}")
    print(f"{required_passed} passed, {required_failed} failed")
    return 1 if required_failed else 0


if __name__ == "__main__":
    sys.exit(main())
