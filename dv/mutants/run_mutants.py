#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Runs the rows of mutants.tsv whose unit is listed in enabled_units.txt.

Each mutant is applied to a copy of rtl/, dv/ and sw/ in the build folder and run
against its test through dv/run_tests.sh, so any test id of make test can kill
it. A mutant is killed when its test reports FAIL, an assertion
fires or the testbench watchdog expires. A row with a proof <id>.eqy beside the
table is run through eqy instead, against a copy of the unchanged rtl/ in gold/.
A build error or a wall-clock time-out is no kill and fails the run. A survivor fails the run unless waivers.tsv names
it with a reason.
"""
import concurrent.futures
import os
import shutil
import subprocess
import sys

# Wall-clock guard of one mutant, build included. A time-out is no kill. Four
# workers that each build the ingress testbench on all cores take about 14
# minutes for it, so the guard leaves room for that build.
TIMEOUT_SECONDS = 1500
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


def build_env():
    """The copies build with coverage, as make test COVERAGE=1 does, and share
    its ccache folder (MZD_CCACHE_DIR), so only the C++ of the mutated module
    compiles again."""
    env = dict(os.environ)
    env["COVERAGE"] = "1"
    if "MZD_CCACHE_DIR" in env:
        env["MZD_CCACHE_DIR"] = os.path.abspath(env["MZD_CCACHE_DIR"])
    return env


def run_row(build, row, enabled, waived):
    identifier, unit, file_name, line_number, kind, old, new, test = row
    if unit not in enabled:
        print(f"NOT-RUN {identifier} {unit}: unit tests not yet in CI", flush=True)
        return "not-run", identifier
    copy_root = os.path.join(build, identifier)
    shutil.rmtree(copy_root, ignore_errors=True)
    os.makedirs(copy_root)
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(folder, os.path.join(copy_root, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy("Makefile", copy_root)
    if not apply(copy_root, file_name, int(line_number), old, new):
        print(f"BROKEN {identifier}: line '{old}' not found in {file_name}", flush=True)
        return "broken", identifier
    # an equivalent mutant is shown so by its eqy proof instead of a test
    proof = os.path.abspath(os.path.join("dv", "mutants", f"{identifier}.eqy"))
    if os.path.exists(proof):
        shutil.copytree("rtl", os.path.join(copy_root, "gold"))
        try:
            with open(os.path.join(copy_root, "eqy.log"), "w") as log:
                result = subprocess.run(["eqy", "-f", proof, "-d", "eqy"], cwd=copy_root,
                                        stdout=log, stderr=subprocess.STDOUT,
                                        timeout=TIMEOUT_SECONDS)
        except subprocess.TimeoutExpired:
            print(f"TIMEOUT {identifier}: eqy undecided, wall-clock limit reached", flush=True)
            return "broken", identifier
        with open(os.path.join(copy_root, "eqy.log"), errors="replace") as handle:
            proved = "DONE (PASS" in handle.read()
        if result.returncode == 0 and proved:
            print(f"EQUIVALENT {identifier} {unit}: proved by eqy", flush=True)
            shutil.rmtree(copy_root, ignore_errors=True)
            return "equivalent", identifier
        print(f"SURVIVED {identifier} {unit}: eqy found no equivalence", flush=True)
        return "survived", identifier
    command = ["bash", "dv/run_tests.sh", "--one", "build", test]
    log_path = os.path.join(copy_root, "mutant.log")
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(command, cwd=copy_root, stdout=log, env=build_env(),
                                    stderr=subprocess.STDOUT, timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        print(f"TIMEOUT {identifier}: no kill, wall-clock limit reached", flush=True)
        return "broken", identifier
    with open(log_path, errors="replace") as handle:
        log_text = handle.read()
    ran = "PASS" in log_text or any(mark in log_text for mark in KILL_MARKS[:2])
    if result.returncode != 0 and ran and any(mark in log_text for mark in KILL_MARKS):
        print(f"KILLED {identifier} {unit} by {test}", flush=True)
        # a copy with its builds takes about 200 MB, so only a survivor's is kept
        shutil.rmtree(copy_root, ignore_errors=True)
        return "killed", identifier
    if result.returncode != 0:
        print(f"BROKEN {identifier}: build error, see {log_path}", flush=True)
        return "broken", identifier
    if identifier in waived:
        print(f"SURVIVED-WAIVED {identifier}: {waived[identifier]}", flush=True)
        return "waived", identifier
    print(f"SURVIVED {identifier} {unit}: {file_name}:{line_number} '{new}'", flush=True)
    return "survived", identifier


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
    # MZD_MUTANTS="m04 m25" runs only the named rows
    chosen = os.environ.get("MZD_MUTANTS", "").split()
    if chosen:
        rows = [row for row in rows if row[0] in chosen]
    # half the cores by default, as every build also compiles on all of them
    jobs = int(os.environ.get("MZD_JOBS", max(2, len(os.sched_getaffinity(0)) // 2)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(build, row, enabled, waived), rows))
    killed = sum(1 for outcome, _ in outcomes if outcome == "killed")
    survived = sum(1 for outcome, _ in outcomes if outcome in ("survived", "waived"))
    broken = sum(1 for outcome, _ in outcomes if outcome == "broken")
    failures = [identifier for outcome, identifier in outcomes
                if outcome in ("survived", "broken")]
    equivalent = sum(1 for outcome, _ in outcomes if outcome == "equivalent")
    print(f"mutants killed {killed}, equivalent {equivalent}, survived {survived}, broken {broken}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
