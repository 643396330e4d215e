#!/usr/bin/env python3
# ============================================================================
# run_mutants.py
# Applies table mutants to copies and runs their tests
# ============================================================================

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw_mutants import read_table  # noqa: E402

RESULT_COLUMNS = ["id", "unit", "class", "operator", "test", "verdict", "seconds", "note"]

# ============================================================================
# Copies
# ============================================================================


def tracked_files(root):
    listing = subprocess.run(
        ["git", "-C", root, "ls-files", "-z"], capture_output=True, text=True, check=True
    ).stdout
    return [path for path in listing.split("\0") if path and not path.startswith("build/")]


def make_copy(root, files, target):
    """Fresh copy of the tracked files of the work tree."""
    if os.path.exists(target):
        shutil.rmtree(target)
    for path in files:
        source = os.path.join(root, path)
        if not os.path.isfile(source):
            continue
        destination = os.path.join(target, path)
        os.makedirs(os.path.dirname(destination), exist_ok=True)
        shutil.copy2(source, destination)


def apply_mutant(copy, row):
    """Replace the row's line in the copy. Returns a note, or raises LookupError."""
    path = os.path.join(copy, row["file"])
    if not os.path.isfile(path):
        raise LookupError(f"{row['file']} is gone")
    with open(path) as handle:
        lines = handle.read().split("\n")

    def code(text):
        return text.split("//")[0].strip()

    number = int(row["line"])
    note = ""
    if not (number <= len(lines) and code(lines[number - 1]) == row["old"]):
        matches = [index + 1 for index, text in enumerate(lines) if code(text) == row["old"]]
        if len(matches) != 1:
            raise LookupError(f"line {number} of {row['file']} is gone ({len(matches)} matches)")
        note = f"line moved from {number} to {matches[0]}"
        number = matches[0]

    original = lines[number - 1]
    indent = original[: len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return note


# ============================================================================
# Commands
# ============================================================================


def run_command(command, folder, log, timeout):
    """Runs a shell command with a wall-clock limit. Returns the exit status or None."""
    with open(log, "w") as handle:
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=folder,
            stdout=handle,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def top_simulator(folder, scenario):
    with open(os.path.join(folder, "dv/tests/tests.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == scenario and len(fields) >= 3:
                return fields[2]
    raise LookupError(f"scenario {scenario} is not in dv/tests/tests.txt")


def test_command(args, folder, test):
    """Command and pass line of a test column entry."""
    if test.startswith("dv/unit/"):
        name = os.path.basename(test)
        command = args.unit_command.format(files=f"{test}/files.f", top=f"tb_{name}")
        return command, f"PASS tb_{name}", None
    if test.startswith("dv/tests/"):
        scenario = os.path.basename(test)
        result = f"build/test/results/top.{scenario}.{top_simulator(folder, scenario)}.res"
        # The scenario's own limit is set past ours, so a hang ends as a time-out here
        command = (
            f"{args.make} --no-print-directory TEST_TIMEOUT={args.timeout + 60} "
            f"{result}"
        )
        return command, None, result
    raise LookupError(f"unknown test {test}")


def run_test(args, folder, test, unit, log_prefix):
    """Lint then test in one copy. Returns (verdict, note)."""
    lint = args.lint_command.format(unit=unit)
    status = run_command(lint, folder, f"{log_prefix}.lint.log", args.timeout)
    if status is None:
        return "error", "lint time-out"
    if status != 0:
        return "error", "does not build (lint)"

    command, pass_line, result = test_command(args, folder, test)
    log = f"{log_prefix}.test.log"
    status = run_command(command, folder, log, args.timeout)
    if status is None:
        return "error", "wall-clock time-out"
    if result is not None:
        result_path = os.path.join(folder, result)
        if not os.path.exists(result_path):
            return "error", "no test result"
        with open(result_path) as handle:
            passed = handle.read().strip() == "PASS"
        return ("pass", "") if passed else ("fail", "scenario result FAIL")

    with open(log, errors="replace") as handle:
        passed = status == 0 and any(line.startswith(pass_line) for line in handle)
    return ("pass", "") if passed else ("fail", f"exit {status}")


# ============================================================================
# Jobs
# ============================================================================


def baseline_job(args, files, test, unit):
    folder = os.path.join(args.out, "baseline", test.replace("/", "_"))
    make_copy(args.root, files, folder)
    outcome, note = run_test(args, folder, test, unit, os.path.join(folder, "run"))
    return test, outcome, note


def mutant_job(args, files, row, baselines):
    started = time.time()
    folder = os.path.join(args.out, row["id"])
    make_copy(args.root, files, folder)

    def finish(verdict, note):
        return row, verdict, round(time.time() - started), note

    outcome, note = baselines[row["test"]]
    if outcome != "pass":
        return finish("error", f"unmutated test fails ({note})")
    try:
        moved = apply_mutant(folder, row)
    except LookupError as fault:
        return finish("error", str(fault))

    outcome, note = run_test(args, folder, row["test"], row["unit"], os.path.join(folder, "run"))
    note = "; ".join(part for part in (moved, note) if part)
    if outcome == "fail":
        return finish("killed", note)
    if outcome == "pass":
        if row["waiver"]:
            return finish("waived", row["waiver"])
        return finish("survived", note)
    return finish("error", note)


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the mutant table")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--joined", help="run only rows of the units listed in this file")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit per step")
    parser.add_argument("--unit-command", required=True, help="unit test command ({files}, {top})")
    parser.add_argument("--lint-command", required=True, help="build check command ({unit})")
    parser.add_argument("--make", default="make", help="make command with its variables")
    args = parser.parse_args()

    args.root = subprocess.run(
        ["git", "rev-parse", "--show-toplevel"], capture_output=True, text=True, check=True
    ).stdout.strip()
    args.out = os.path.abspath(args.out)
    _, rows = read_table(args.table)

    if args.joined:
        with open(args.joined) as handle:
            joined = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
        rows = [row for row in rows if row["unit"] in joined]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("error: no mutant selected")

    os.makedirs(args.out, exist_ok=True)
    files = tracked_files(args.root)

    # Unmutated runs first, so a test that already fails counts as no kill
    tests = {}
    for row in rows:
        tests.setdefault(row["test"], row["unit"])
    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, outcome, note in pool.map(
            lambda item: baseline_job(args, files, *item), tests.items()
        ):
            baselines[test] = (outcome, note)
            print(f"baseline {test}: {outcome} {note}".rstrip(), flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(mutant_job, args, files, row, baselines) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, seconds, note = job.result()
            results.append((row, verdict, seconds, note))
            print(f"{verdict.upper():8} {row['id']} {row['unit']} {row['operator']} "
                  f"({seconds} s) {note}".rstrip(), flush=True)

    results.sort(key=lambda item: item[0]["id"])
    with open(os.path.join(args.out, "results.tsv"), "w") as handle:
        handle.write("\t".join(RESULT_COLUMNS) + "\n")
        for row, verdict, seconds, note in results:
            fields = [row["id"], row["unit"], row["class"], row["operator"], row["test"],
                      verdict, str(seconds), note]
            handle.write("\t".join(fields) + "\n")

    passed = sum(verdict in ("killed", "waived") for _, verdict, _, _ in results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
