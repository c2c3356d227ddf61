#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Runs the rows of mutants.tsv whose unit is listed in enabled_units.txt.

Each mutant is applied to a copy of rtl/ and dv/ in the build folder and run
against its test. A mutant is killed when its test reports FAIL, an assertion
fires or the testbench watchdog expires. A build error or a wall-clock time-out
is no kill and fails the run. A survivor fails the run unless waivers.tsv names
it with a reason.
"""
import os
import shutil
import subprocess
import sys

TIMEOUT_SECONDS = 600
KILL_MARKS = ("FAIL", "Assertion failed", "%Error: ", "watchdog")


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def apply(copy_root, file_name, line_number, old, new):
    path = os.path.join(copy_root, file_name)
    with open(path) as handle:
        lines = handle.readlines()
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return False
    index = min(matches, key=lambda value: abs(value + 1 - line_number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def main():
    build = os.path.abspath(sys.argv[1] if len(sys.argv) > 1 else "build/mutants")
    os.makedirs(build, exist_ok=True)
    enabled_path = os.path.join("dv", "mutants", "enabled_units.txt")
    enabled = set()
    if os.path.exists(enabled_path):
        with open(enabled_path) as handle:
            enabled = {line.split()[0] for line in handle
                       if line.strip() and not line.startswith("#")}
    waived = {}
    waiver_path = os.path.join("dv", "mutants", "waivers.tsv")
    if os.path.exists(waiver_path):
        for row in read_table(waiver_path):
            waived[row[0]] = row[1]
    rows = read_table(os.path.join("dv", "mutants", "mutants.tsv"))
    killed = survived = broken = 0
    failures = []
    for identifier, unit, file_name, line_number, kind, old, new, test in rows:
        if unit not in enabled:
            print(f"NOT-RUN {identifier} {unit}: unit tests not yet in CI")
            continue
        copy_root = os.path.join(build, identifier)
        shutil.rmtree(copy_root, ignore_errors=True)
        os.makedirs(copy_root)
        for folder in ("rtl", "dv"):
            shutil.copytree(folder, os.path.join(copy_root, folder))
        shutil.copy("Makefile", copy_root)
        if not apply(copy_root, file_name, int(line_number), old, new):
            print(f"BROKEN {identifier}: line '{old}' not found in {file_name}")
            broken += 1
            failures.append(identifier)
            continue
        kind_name, target = test.split(":")
        if kind_name == "unit":
            command = ["make", "-f", f"dv/unit/{target}/unit.mk", "BUILD=build/unit"]
        else:
            command = ["make", "-f", "dv/tb/tb.mk", "BUILD=build/tb", f"TEST={target}"]
        log_path = os.path.join(copy_root, "mutant.log")
        try:
            with open(log_path, "w") as log:
                result = subprocess.run(command, cwd=copy_root, stdout=log,
                                        stderr=subprocess.STDOUT, timeout=TIMEOUT_SECONDS)
            status = result.returncode
        except subprocess.TimeoutExpired:
            print(f"TIMEOUT {identifier}: no kill, wall-clock limit reached")
            broken += 1
            failures.append(identifier)
            continue
        with open(log_path, errors="replace") as handle:
            log_text = handle.read()
        ran = "PASS" in log_text or any(mark in log_text for mark in KILL_MARKS[:2])
        if status != 0 and ran and any(mark in log_text for mark in KILL_MARKS):
            print(f"KILLED {identifier} {unit} by {test}")
            killed += 1
        elif status != 0:
            print(f"BROKEN {identifier}: build error, see {log_path}")
            broken += 1
            failures.append(identifier)
        elif identifier in waived:
            print(f"SURVIVED-WAIVED {identifier}: {waived[identifier]}")
            survived += 1
        else:
            print(f"SURVIVED {identifier} {unit}: {file_name}:{line_number} '{new}'")
            survived += 1
            failures.append(identifier)
    print(f"mutants killed {killed}, survived {survived}, broken {broken}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
