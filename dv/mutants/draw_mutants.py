#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines with shuf and pick their faults
# =============================================================================
"""Draws one-line RTL faults across the units and appends them to mutants.tsv.

Candidate lines are the statements of rtl/<unit>/ files that some operator in
OPERATORS can change. A line is control when it names a state, valid, ready,
count, pointer, credit, deficit, flag or enable signal, else datapath, judged on
the words of its names (slot_valid_q, OutSlot, tready). Lines are drawn by shuf
with a fixed random source, half from each class, spread over the units in turn.
Rows already in the table are kept, so a later draw only adds.

With --unit the draw adds --rows rows for that unit alone, still half from each
class, and --since limits the candidates to lines changed since a git revision.
"""
import argparse
import os
import re
import subprocess

UNITS = ["ingress", "sched", "prep", "order", "chol", "tree", "llr", "csr", "ldpc", "ldpc_ratedm",
         "ldpc_egress", "ldpc_top"]
UNIT_DIRS = {"order": "engine", "chol": "engine", "tree": "engine"}
UNIT_TESTS = {unit: f"unit:{unit}" for unit in UNITS}
# the default build only, where a unit test covers several builds
UNIT_TESTS.update({"tree": "unit:tree/run-k16", "llr": "unit:llr/run_k16",
                   "ldpc": "unit:ldpc_core/run-core32", "ldpc_ratedm": "unit:ldpc_ratedm/run-32",
                   "ldpc_egress": "unit:ldpc_egress/run-32", "ldpc_top": "unit:ldpc_top/run-32"})
# units of the LDPC decoder share one folder
UNIT_FILES = {
    "ldpc": ["rtl/ldpc/mzd_ldpc_cnu.sv", "rtl/ldpc/mzd_ldpc_core.sv", "rtl/ldpc/mzd_ldpc_seq.sv",
             "rtl/ldpc/mzd_ldpc_shift.sv", "rtl/ldpc/mzd_ldpc_rotate.sv"],
    "ldpc_ratedm": ["rtl/ldpc/mzd_ldpc_k0.sv", "rtl/ldpc/mzd_ldpc_ratedm.sv",
                    "rtl/ldpc/mzd_ldpc_walk.sv"],
    "ldpc_egress": ["rtl/ldpc/mzd_ldpc_crc.sv", "rtl/ldpc/mzd_ldpc_egress.sv"],
    "ldpc_top": ["rtl/ldpc/mzd_ldpc_banks.sv", "rtl/ldpc/mzd_ldpc_csr.sv",
                 "rtl/ldpc/mzd_ldpc_decode.sv", "rtl/ldpc/mzd_ldpc_ingress.sv",
                 "rtl/ldpc/mzd_ldpc_top.sv"],
}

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

CONTROL = ("state", "valid", "ready", "count", "ptr", "pointer", "credit", "deficit", "flag",
           "enable", "busy", "full", "empty", "last", "done", "grant", "turn", "slot", "fault",
           "flush")
SKIP = re.compile(r"^\s*(//|`|assert|a_|input|output|localparam|parameter|typedef|"
                  r"module|endmodule|import|logic|wire|end|begin|else\s*$|case|"
                  r"unique|default|always|for\s*\(|if\s*\(!rst_ni\)|\)|\.)")


def is_control(text):
    """A word of some name starts with a control word, after at most one letter
    of prefix as in tvalid. WordOne holds no 'done' and return no 'turn'."""
    words = [word.lower() for word in re.findall(r"[A-Z]?[a-z]+|[A-Z]+(?![a-z])", text)]
    return any(word.startswith(CONTROL) or word[1:].startswith(CONTROL) for word in words)


def unit_files(unit):
    if unit in UNIT_FILES:
        return UNIT_FILES[unit]
    folder = os.path.join("rtl", UNIT_DIRS.get(unit, unit))
    names = sorted(os.listdir(folder))
    prefix = f"mzd_{unit}"
    paths = [os.path.join(folder, name) for name in names
             if name.startswith(prefix) and name.endswith(".sv")]
    # generated constant tables are left out
    return [path for path in paths if "generated" not in open(path).read(400).lower()]


def changed_lines(path, revision):
    """Line numbers of path that differ from revision."""
    result = subprocess.run(["git", "diff", "-U0", revision, "--", path], capture_output=True,
                            text=True, check=True)
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first = int(hunk.group(1))
        count = int(hunk.group(2)) if hunk.group(2) is not None else 1
        numbers.update(range(first, first + count))
    untracked = subprocess.run(["git", "cat-file", "-e", f"{revision}:{path}"],
                               capture_output=True).returncode != 0
    if untracked:
        with open(path) as handle:
            numbers.update(range(1, len(handle.readlines()) + 1))
    return numbers


def candidates(unit, since=None):
    rows = []
    for path in unit_files(unit):
        changed = changed_lines(path, since) if since else None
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
                # generate conditions only change the structure, which does not build
                if re.search(r"begin\s*:\s*g_", text):
                    continue
                if changed is not None and number not in changed:
                    continue
                # operators of an assignment's right side only, outside bit selects
                assign = re.match(r"^\s*(\w+:\s*)?(assign\s+|if\s*\([^;]*?\)\s*)?"
                                  r"[\w\[\]\.:'+\-\s]*?(<=|=)(?!=)", text)
                start = assign.end() if assign else 0
                masked = re.sub(r"\[[^\]]*\]", lambda hit: " " * len(hit.group(0)), text)
                for pattern, replacement in OPERATORS:
                    match = re.compile(pattern).search(masked, start)
                    if match:
                        new = text[:match.start()] + replacement + text[match.end():]
                        kind = "control" if is_control(text) else "datapath"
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
    parser = argparse.ArgumentParser()
    parser.add_argument("total", nargs="?", type=int, default=30,
                        help="table size to fill up to, over all units")
    parser.add_argument("--unit", choices=UNITS, help="draw for this unit only")
    parser.add_argument("--rows", type=int, default=4, help="rows to add with --unit")
    parser.add_argument("--since", help="git revision, only lines changed since it")
    args = parser.parse_args()
    table = os.path.join("dv", "mutants", "mutants.tsv")
    units = [args.unit] if args.unit else UNITS
    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if line.strip() and not line.startswith("#")]
    taken = {(row[2], row[3]) for row in existing}
    total = len(existing) + args.rows if args.unit else args.total
    pools = {}
    for unit in units:
        drawn = shuffled(candidates(unit, args.since), f"mzd-{unit}")
        pools[unit] = {kind: [row for row in drawn if row[4] == kind]
                       for kind in ("control", "datapath")}
    rows = []
    kinds = ["control", "datapath"]
    turn = 0
    while len(existing) + len(rows) < total:
        progress = False
        for unit in units:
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
        start = max([int(row[0][1:]) for row in existing] + [0])
        for offset, (unit, path, number, kind, old, new) in enumerate(rows):
            handle.write(f"m{start + offset + 1:02d}\t{unit}\t{path}\t{number}\t{kind}\t"
                         f"{old}\t{new}\t{UNIT_TESTS[unit]}\n")
    print(f"{len(rows)} rows added to {table}")


if __name__ == "__main__":
    main()
