#!/usr/bin/env python3
"""Run every active mutant of the table against its test, each in a copy of the repository.

Usage (make mutants sets the simulator command in the environment):
    make mutants
    python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build build/mutants \\
        --jobs 8 [--ids M003 M010] [--rst build/mutants/table.rst]

After an RTL change, and before the run, python3 dv/mutants/draw.py
--update-lines moves each row to the current line of its old text and
replaces the rows whose text is gone, and the table is committed.

Each mutant gets rtl/, dv/, tools/ and the Makefile copied to BUILD/<id>/. The
line is found there by its old text (the occurrence nearest the recorded line
number), replaced by the new text with the original indentation, and the
row's test is run in that copy with dv/run_tests.py. The run stops at the
test's first failed check, because the mutant is killed from there on.

Before any mutant runs, each test named by the selected rows runs once on an
unchanged copy (BUILD/baseline). A test that fails there kills nothing, and
its mutants are reported as "baseline fails". With --baseline, the tests that
passed in a test run of the same tree at the same seed are not run again
(make ci passes the verdicts of its own test step).

Results:
    killed        the test failed with its own error (a check, an assertion
                  or the testbench watchdog)
    survived      the test passed
    build error   the mutated design did not compile or elaborate
    time-out      the limit of the test list ran out
    line gone     the old text is no longer in the file
    no test       the row names no test, or one missing from the test list

Rows with status pending are not run. Rows with status waived run and are
reported but not counted; at most two may be waived, each with a reason.
Rows with status equivalent were proved equivalent to the design; their
reason names the proof (dv/mutants/equiv/run_equiv.py) and they are listed,
not run. Rows with status gone lost their line to an RTL change and were
replaced by draw.py --update-lines; they are listed, not run.
The last line is "N passed, M failed", where passed counts killed mutants
and failed counts every other active row. The exit code is 1 when an
active mutant is not killed or the table breaks a rule.
"""
import argparse
import concurrent.futures
import csv
import difflib
import importlib.util
import os
import re
import shutil
import subprocess
import sys

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "reason"]
STATUSES = ("active", "pending", "waived", "equivalent", "gone")
MAX_WAIVED = 2
COPIED = ["rtl", "dv", "tools", "Makefile"]
# Compiler-style diagnostics: FILE:LINE[:COLUMN]: error, and PROGRAM: warning and the like.
ERROR_AT = re.compile(r"^(\S+?):(\d+)(?::\d+)?:\s*(?:fatal\s+)?error\b", re.IGNORECASE)
DIAGNOSTIC = re.compile(r"^\S+?:(?:\d+:)*\s*(?:fatal\s+)?(?:error|warning|note|info)\b",
                        re.IGNORECASE)
VERDICT = re.compile(r"^(PASS|FAIL)(?: \(known issue\))?\s+(\S+)\s+([\d.]+) s\s+cpu\s+([\d.]+) s\s+"
                     r"(.*?)\s+\[(.*)\]$")
# Mutants run at the seed the runner takes by default.
SEED = 1
WORD = re.compile(r"\d*'[sS]?[bBoOdDhH][\w?]+|\w+|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|[^\w\s]")
# Commands that run_tests.py issues for each simulator; the last one runs the test.
COMMANDS = {"sim": 1, "verilator": 2}


def load_runner(root):
    spec = importlib.util.spec_from_file_location("run_tests", os.path.join(root, "dv",
                                                                            "run_tests.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_table(path):
    with open(path, newline="") as handle:
        reader = csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        header = next(reader, None)
        if header != COLUMNS:
            sys.exit(f"{path}: header must be: {' '.join(COLUMNS)}")
        rows = []
        for number, row in enumerate(reader, 2):
            if not row:
                continue
            row += [""] * (len(COLUMNS) - len(row))
            if len(row) != len(COLUMNS):
                sys.exit(f"{path}:{number}: expected {len(COLUMNS)} columns, got {len(row)}")
            rows.append(dict(zip(COLUMNS, row)))
    return rows


def check_table(rows):
    problems = []
    ids = [row["id"] for row in rows]
    for duplicate in sorted({name for name in ids if ids.count(name) > 1}):
        problems.append(f"id {duplicate} is used twice")
    for row in rows:
        if row["status"] not in STATUSES:
            problems.append(f"{row['id']}: unknown status {row['status']!r}")
        if row["old"].strip() == row["new"].strip():
            problems.append(f"{row['id']}: new text equals old text")
        if row["status"] in ("waived", "equivalent") and not row["reason"].strip():
            problems.append(f"{row['id']}: {row['status']} without a reason")
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED}")
    return problems


# COPY AND MUTATE
def make_copy(root, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for name in COPIED:
        source = os.path.join(root, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, name), symlinks=True,
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif os.path.exists(source):
            shutil.copy2(source, os.path.join(target, name))


def apply_mutation(copy, row):
    """Replace the row's line in the copy; return the line number used, or None if gone."""
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return None
    with open(path, newline="") as handle:
        lines = handle.read().splitlines(keepends=True)
    old = row["old"].strip()
    matches = [index for index, line in enumerate(lines) if line.strip() == old]
    if not matches:
        return None
    recorded = int(row["line"]) - 1 if row["line"].isdigit() else 0
    index = min(matches, key=lambda candidate: (abs(candidate - recorded), candidate))
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    ending = line[len(line.rstrip("\r\n")):]
    lines[index] = indent + row["new"].strip() + ending
    with open(path, "w", newline="") as handle:
        handle.writelines(lines)
    return index + 1


# RUN ONE TEST
def run_test(copy, test, timeout, mutated=None):
    """Run one test in a copy; return (result, detail, log path).

    A mutant's run stops at its first failed check, which already kills it.
    """
    build = os.path.join(copy, "build", "test")
    command = [sys.executable, os.path.join("dv", "run_tests.py"), "--list",
               os.path.join("dv", "tests.list"), "--build", build,
               "--only", f"^{re.escape(test['name'])}$", "--jobs", "1", "--seed", str(SEED)]
    if mutated:
        command.append("--first-failure")
    try:
        done = subprocess.run(command, cwd=copy, capture_output=True, text=True,
                              timeout=load_runner(copy).WALL_FACTOR * timeout + 120)
    except subprocess.TimeoutExpired:
        return "time-out", "the test runner did not return", ""
    output = done.stdout + done.stderr
    for line in output.splitlines():
        match = VERDICT.match(line.strip())
        if match and match.group(2) == test["name"]:
            verdict, reason, log_path = match.group(1), match.group(5), match.group(6)
            times = f"{float(match.group(3)):.0f} s, cpu {float(match.group(4)):.0f} s"
            break
    else:
        tail = output.strip().splitlines()[-1:] or ["no output"]
        return "runner error", tail[0], ""
    if verdict == "PASS":
        return "survived", f"{reason} ({times})", log_path
    if reason.startswith(("wall-clock time-out", "processor time-out")):
        return "time-out", reason, log_path
    if reason.startswith("cannot run"):
        return "runner error", reason, log_path
    if build_failed(log_path, test, mutated or ("", 0)):
        return "build error", reason, log_path
    return "killed", f"{reason} ({times})", log_path


def build_failed(log_path, test, mutated):
    """True when the log shows that the design did not compile or elaborate.

    A build step that failed before the run command counts, and so does an
    error diagnostic naming the mutated line, or any error diagnostic in a log
    that holds nothing but diagnostics. The last rule keeps a run-time error
    of the testbench, which has the same form, from counting.
    """
    try:
        with open(log_path, errors="replace") as handle:
            lines = [line.rstrip() for line in handle]
    except OSError:
        return True
    commands = [line for line in lines if line.startswith("$ ")]
    if len(commands) < COMMANDS[test["simulator"]]:
        return True
    output = [line for line in lines[lines.index(commands[-1]) + 1:] if line.strip()]
    errors = [match for match in map(ERROR_AT.match, output) if match]
    path, number = mutated
    for match in errors:
        if match.group(1).endswith(os.sep + path) and int(match.group(2)) == number:
            return True
    return bool(errors) and all(DIAGNOSTIC.match(line) for line in output)


# REPORT
def difference(row):
    """The changed tokens of a row, as text for the result table."""
    old_text, new_text = row["old"], row["new"]
    old = list(WORD.finditer(old_text))
    new = list(WORD.finditer(new_text))
    changes = [opcode for opcode in difflib.SequenceMatcher(
        None, [match.group() for match in old], [match.group() for match in new],
        autojunk=False).get_opcodes() if opcode[0] != "equal"]
    if not changes:
        return "none"

    def span(matches, text, first, last):
        return text[matches[first].start():matches[last - 1].end()] if last > first else ""

    removed = span(old, old_text, changes[0][1], changes[-1][2])
    added = span(new, new_text, changes[0][3], changes[-1][4])
    if not added:
        return f"``{removed}`` removed"
    if not removed:
        return f"``{added}`` added"
    return f"``{removed}`` to ``{added}``"


def rst_table(rows, results):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    header = ["Mutant", "Unit", "Class", "Line", "Fault", "Test", "Result"]
    body = []
    for row in rows:
        result = results[row["id"]][0]
        if row["status"] == "waived":
            result = f"waived ({result}): {row['reason']}"
        body.append([row["id"], row["unit"], row["class"], f"{row['file']}:{row['line']}",
                     difference(row), row["test"], result])
    for cells in [header] + body:
        lines.append(f"   * - {cells[0]}")
        lines += [f"     - {cell}" for cell in cells[1:]]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--root", default=os.path.dirname(os.path.dirname(
        os.path.dirname(os.path.abspath(__file__)))))
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--ids", nargs="+", help="run only these rows")
    parser.add_argument("--rst", help="also write the result table to this file")
    parser.add_argument("--baseline", help="verdicts.txt of a test run of this tree; a test "
                        "that passed there at the mutants' seed is not run again unmutated")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    table = os.path.join(root, args.table)
    build = os.path.abspath(os.path.join(root, args.build))
    if not os.path.exists(table):
        sys.exit(f"no mutant table {args.table}: draw it first with dv/mutants/draw.py")
    rows = read_table(table)
    problems = check_table(rows)
    for problem in problems:
        print(f"table: {problem}")

    # SELECT ROWS
    selected = [row for row in rows if row["status"] in ("active", "waived")]
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"unknown ids: {' '.join(sorted(unknown))}")
        selected = [row for row in selected if row["id"] in args.ids]
    pending = sum(1 for row in rows if row["status"] == "pending")
    print(f"{len(selected)} mutants to run, {pending} pending")
    for row in rows:
        if row["status"] == "equivalent":
            print(f"{row['id']:6} proved equivalent  {row['file']}:{row['line']}  {row['reason']}")
        elif row["status"] == "gone":
            print(f"{row['id']:6} line gone          {row['file']}:{row['line']}")

    runner = load_runner(root)
    tests = {test["name"]: test
             for test in runner.parse_list(os.path.join(root, "dv", "tests.list"))}
    if any(tests[row["test"]]["simulator"] == "sim" for row in selected if row["test"] in tests):
        missing = [name for name in ("SIM_RUN", "SIM_TOP", "SIM_SEED") if name not in os.environ]
        if missing:
            sys.exit(f"{' '.join(missing)} not set: run through make mutants")

    results = {}
    runnable = []
    for row in selected:
        if row["test"] not in tests:
            results[row["id"]] = ("no test", f"test {row['test']!r} is not in the test list", "")
        else:
            runnable.append(row)

    # BASELINE
    baseline = {}
    names = sorted({row["test"] for row in runnable})
    if args.baseline:
        with open(args.baseline) as handle:
            passed = {words[0] for words in map(str.split, handle)
                      if words[1:] == ["PASS", "seed", str(SEED)]}
        for name in sorted(passed & set(names)):
            baseline[name] = "survived"
            print(f"baseline {name}: passes ({args.baseline})")
        names = [name for name in names if name not in passed]
    if names:
        make_copy(root, os.path.join(build, "baseline"))

    def run_baseline(name):
        copy = os.path.join(build, "baseline")
        return name, run_test(copy, tests[name], tests[name]["timeout"])

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, (result, detail, log_path) in pool.map(run_baseline, names):
            baseline[name] = result
            wording = {"survived": "passes", "killed": "fails"}.get(result, result)
            print(f"baseline {name}: {wording} "
                  f"({detail}) [{log_path}]", flush=True)

    # MUTANTS
    def run_mutant(row):
        if baseline[row["test"]] != "survived":
            return row, ("baseline fails", f"{row['test']} fails unmutated", "")
        copy = os.path.join(build, row["id"])
        make_copy(root, copy)
        number = apply_mutation(copy, row)
        if number is None:
            return row, ("line gone", f"{row['file']} no longer holds the old text", "")
        test = tests[row["test"]]
        outcome = run_test(copy, test, test["timeout"], (row["file"], number))
        if outcome[0] == "survived" and os.path.join(copy, row["file"]) not in \
                runner.flatten_list(test["filelist"], copy, []):
            outcome = ("survived", f"{outcome[1]}, the test does not compile this file",
                       outcome[2])
        return row, outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(run_mutant, runnable):
            results[row["id"]] = outcome
    for row in selected:
        result, detail, log_path = results[row["id"]]
        tag = f"{result} (waived)" if row["status"] == "waived" else result
        where = f" [{log_path}]" if log_path else ""
        print(f"{row['id']:6} {tag:24} {row['test']:28} {row['file']}:{row['line']}  "
              f"{detail}{where}")

    # SUMMARY
    table_text = rst_table(selected, results)
    print()
    print(table_text)
    if args.rst:
        os.makedirs(os.path.dirname(os.path.abspath(args.rst)), exist_ok=True)
        with open(args.rst, "w") as handle:
            handle.write(table_text)
    active = [row for row in selected if row["status"] == "active"]
    passed = sum(1 for row in active if results[row["id"]][0] == "killed")
    failed = len(active) - passed
    if problems:
        print(f"the table breaks {len(problems)} rules, listed at the top")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
