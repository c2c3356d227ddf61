#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines with shuf and pick their faults
# =============================================================================
"""Draws one-line RTL faults across the units and appends them to mutants.tsv.

Candidate lines are the statements of rtl/<unit>/ files that some operator in
OPERATORS can change. A line is control when it names a state, valid, ready,
count, pointer, credit, deficit, flag or enable signal, else datapath. Lines are
drawn by shuf with a fixed random source, half from each class, spread over the
units in turn. Rows already in the table are kept, so a later draw only adds.
"""
import os
import re
import subprocess
import sys

UNITS = ["ingress", "sched", "prep", "order", "chol", "tree", "llr", "csr"]
UNIT_DIRS = {"order": "engine", "chol": "engine", "tree": "engine"}
UNIT_TESTS = {unit: f"unit:{unit}" for unit in UNITS}
# the default build only, where a unit test covers several builds
UNIT_TESTS.update({"tree": "unit:tree/run-k16", "llr": "unit:llr/run_k16"})

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<=!])<(?![<=])", "<="),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"!(?!=)", ""),
]

CONTROL = re.compile(
    r"state|valid|ready|count|ptr|pointer|credit|deficit|flag|enable|busy|"
    r"full|empty|last|done|grant|turn|slot|fault|flush", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|assert|a_|input|output|localparam|parameter|typedef|"
                  r"module|endmodule|import|logic|wire|end|begin|else\s*$|case|"
                  r"unique|default|always|for\s*\(|if\s*\(!rst_ni\)|\)|\.)")


def unit_files(unit):
    folder = os.path.join("rtl", UNIT_DIRS.get(unit, unit))
    names = sorted(os.listdir(folder))
    prefix = f"mzd_{unit}"
    paths = [os.path.join(folder, name) for name in names
             if name.startswith(prefix) and name.endswith(".sv")]
    # generated constant tables are left out
    return [path for path in paths if "generated" not in open(path).read(400).lower()]


def candidates(unit):
    rows = []
    for path in unit_files(unit):
        in_assertions = False
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                if "ifndef SYNTHESIS" in text:
                    in_assertions = True
                if in_assertions and "endif" in text:
                    in_assertions = False
                    continue
                if in_assertions or SKIP.match(text) or "rst_ni" in text:
                    continue
                # operators of an assignment's right side only, outside bit selects
                assign = re.match(r"^\s*(assign\s+)?[\w\[\]\.:'+\-\s]*?(<=|=)(?!=)", text)
                start = assign.end() if assign else 0
                masked = re.sub(r"\[[^\]]*\]", lambda hit: " " * len(hit.group(0)), text)
                for pattern, replacement in OPERATORS:
                    match = re.compile(pattern).search(masked, start)
                    if match:
                        new = text[:match.start()] + replacement + text[match.end():]
                        kind = "control" if CONTROL.search(text) else "datapath"
                        rows.append((path, number, text.rstrip("\n"), new.rstrip("\n"), kind))
                        break
    return rows


def shuffled(rows, seed_name):
    lines = [f"{index}" for index in range(len(rows))]
    source = f"<(openssl enc -aes-256-ctr -pass pass:{seed_name} -nosalt </dev/zero 2>/dev/null)"
    result = subprocess.run(["bash", "-c", f"shuf --random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [rows[int(value)] for value in result.stdout.split()]


def main():
    table = os.path.join("dv", "mutants", "mutants.tsv")
    total = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if line.strip() and not line.startswith("#")]
    taken = {(row[2], row[3]) for row in existing}
    pools = {}
    for unit in UNITS:
        drawn = shuffled(candidates(unit), f"mzd-{unit}")
        pools[unit] = {kind: [row for row in drawn if row[4] == kind]
                       for kind in ("control", "datapath")}
    rows = []
    kinds = ["control", "datapath"]
    turn = 0
    while len(existing) + len(rows) < total:
        progress = False
        for unit in UNITS:
            if len(existing) + len(rows) >= total:
                break
            kind = kinds[turn % 2]
            turn += 1
            pool = pools[unit][kind] or pools[unit][kinds[turn % 2]]
            while pool:
                path, number, old, new, found_kind = pool.pop(0)
                if (path, str(number)) not in taken:
                    taken.add((path, str(number)))
                    rows.append((unit, path, number, found_kind, old.strip(), new.strip()))
                    progress = True
                    break
        if not progress:
            break
    with open(table, "a") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy\n")
            handle.write("# of the RTL, never to the product, and run against the named test.\n")
            handle.write("# id\tunit\tfile\tline\tclass\told text\tnew text\ttest\n")
        start = len(existing)
        for offset, (unit, path, number, kind, old, new) in enumerate(rows):
            handle.write(f"m{start + offset + 1:02d}\t{unit}\t{path}\t{number}\t{kind}\t"
                         f"{old}\t{new}\t{UNIT_TESTS[unit]}\n")
    print(f"{len(rows)} rows added to {table}")


if __name__ == "__main__":
    main()
