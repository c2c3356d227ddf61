#!/usr/bin/env python3
# =============================================================================
# mzd_ldpc_bg_rom_gen.py : writes the base graph and column order ROM
# =============================================================================
"""Writes mzd_ldpc_bg_rom.sv from the shift tables of 3GPP TS 38.212.

Run from the repository root with the two tables of the standard (Table
5.3.2-2 for base graph 1, Table 5.3.2-3 for base graph 2) as semicolon
separated files: row index (on the first entry of a row only), column index
and the shift value V of sets 0 to 7.

  python3 rtl/ldpc/mzd_ldpc_bg_rom_gen.py BG1.csv BG2.csv

The edges of each layer are placed in the order that the core reads and
writes them. The order is chosen with a cycle model of the core and affects
throughput only, because the core itself stalls on pending columns and on
record slots still in use.
"""

import os
import sys

OUT_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mzd_ldpc_bg_rom.sv")
BANNER = "// " + "=" * 77
SETS = 8
LATENCY = 6          # read of a layer's last edge to write of its first edge
LAYERS_IN_FLIGHT = 3  # accumulating layer and two finalized records
ROWS = {1: 46, 2: 42}


# =============================================================================
# Tables
# =============================================================================

def read_table(path):
    """Returns {row: [(column, [V of sets 0..7]), ...]}."""
    rows = {}
    row = None
    with open(path) as handle:
        for line in handle:
            fields = [field.strip() for field in line.strip().split(";")]
            if len(fields) < 2 + SETS or not fields[1].isdigit():
                continue
            if fields[0]:
                row = int(fields[0])
            rows.setdefault(row, []).append((int(fields[1]), [int(v) for v in fields[2:2 + SETS]]))
    return rows


# =============================================================================
# Cycle model
# =============================================================================

def cycles_per_iteration(orders, layers, iterations=4):
    """Edge issue one per cycle, scoreboard stall, in-order write-back."""
    written = {}      # column -> cycle of its last write
    issue = -1
    write_end = []    # per layer in flight order, cycle of its last write
    last_write = -1
    start = None
    for iteration in range(iterations):
        if iteration == iterations - 1:
            start = issue
        for layer in range(layers):
            order = orders[layer]
            if len(write_end) >= LAYERS_IN_FLIGHT:
                issue = max(issue, write_end[-LAYERS_IN_FLIGHT] )
            reads = []
            for column in order:
                issue = max(issue + 1, written.get(column, -1) + 1)
                reads.append(issue)
            first_write = max(reads[-1] + LATENCY, last_write + 1)
            for position, column in enumerate(order):
                written[column] = first_write + position
            last_write = first_write + len(order) - 1
            write_end.append(last_write)
    return issue - start


def choose_orders(rows, layers):
    """Columns that the previous layer does not write go first, those the
    next layer reads first among them; shared columns follow in the order the
    previous layer writes them."""
    sets = [set(column for column, _ in rows[layer]) for layer in range(layers)]
    orders = [sorted(sets[layer]) for layer in range(layers)]
    for _ in range(3):
        for layer in range(layers):
            previous = orders[(layer - 1) % layers]
            following = sets[(layer + 1) % layers]

            def key(column):
                if column in previous:
                    return (1, previous.index(column))
                return (0, 0 if column in following else 1, column)

            orders[layer] = sorted(sets[layer], key=key)
    return orders


# =============================================================================
# Output
# =============================================================================

def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    graphs = {1: read_table(sys.argv[1]), 2: read_table(sys.argv[2])}
    lines = []
    index = 0
    notes = []
    for graph in (1, 2):
        rows = graphs[graph]
        layers = ROWS[graph]
        assert sorted(rows) == list(range(layers)), f"BG{graph}: rows missing"
        orders = choose_orders(rows, layers)
        plain = cycles_per_iteration([sorted(c for c, _ in rows[r]) for r in range(layers)], layers)
        chosen = cycles_per_iteration(orders, layers)
        edges = sum(len(rows[r]) for r in range(layers))
        notes.append(f"BG{graph}: {edges} edges, {chosen} cycles per iteration at m {layers}, "
                     f"{plain} in ascending order")
        for layer in range(layers):
            shifts = dict(rows[layer])
            for position, column in enumerate(orders[layer]):
                last = int(position == len(orders[layer]) - 1)
                values = ", ".join(f"9'd{v}" for v in reversed(shifts[column]))
                lines.append(f"      10'd{index}: word = {{7'd{column}, 1'b{last}, {values}}};")
                index += 1
    text = f"""{BANNER}
// mzd_ldpc_bg_rom.sv : base graph edges in decoding order
{BANNER}

// Generated by mzd_ldpc_bg_rom_gen.py from 3GPP TS 38.212, Tables 5.3.2-2
// and 5.3.2-3. Do not edit.
// Entries 0 to 315 are base graph 1 and 316 to 512 base graph 2, layer by
// layer, each layer in the column order of the core.
"""
    text += "// Cycle model of the generator:\n"
    for note in notes:
        text += f"// {note}.\n"
    text += """
module mzd_ldpc_bg_rom
  import mzd_ldpc_pkg::*;
(
    input  logic [EdgeIdxW-1:0] index_i,
    input  logic [    SetW-1:0] set_i,
    output logic [    ColW-1:0] col_o,
    output logic                last_o,
    output logic [BgShiftW-1:0] shift_o
);

  localparam int unsigned WordW = ColW + 1 + NumSets * BgShiftW;

  logic [WordW-1:0] word;
  logic [NumSets-1:0][BgShiftW-1:0] shifts;

  always_comb begin
    unique case (index_i)
"""
    text += "\n".join(lines) + "\n"
    text += """      default: word = '0;
    endcase
  end

  assign col_o   = word[WordW-1-:ColW];
  assign last_o  = word[NumSets*BgShiftW];
  assign shifts  = word[NumSets*BgShiftW-1:0];
  assign shift_o = shifts[set_i];

endmodule
"""
    with open(OUT_FILE, "w") as handle:
        handle.write(text)
    for note in notes:
        print(note)


if __name__ == "__main__":
    main()
