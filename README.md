# Manzini-MIMO

Manzini-MIMO is a soft-output MIMO detector for a base-station uplink
accelerator, written in synthesizable SystemVerilog. It detects up to four
layers from up to 16 receive ports in QPSK through 256-QAM. Each vector is
ordered by MMSE reliabilities on the real-valued tree, the permuted Gram matrix
is factored, and a K-best search (K up to 32) with a-priori LLRs produces 8-bit
extrinsic LLRs together with the permutation used. Up to eight cells share the
block under deficit weighted round robin. The algorithm follows "Iterative
Reconfigurable Tree Search Detection of MIMO Systems" (Zheng, Song, Luo and
Liu, 2007), sections 3 and 4.

The second block, `mzd_ldpc_top`, is a layered 5G NR LDPC decoder with rate
recovery and HARQ soft combining, usable alone. Its extrinsic LLRs have the
format of the detector's priors. It decodes and is tested end to end against
a bit-true model, its block errors are measured against a floating-point
decoder, and it is synthesized at 320 MHz and proved in parts at a small size
(see LDPC Decoder below). It is not yet laid out.

## Block Diagram

```
 AXI4-Lite ------------------------------------------> mzd_csr  (registers, counters, irq)
                                                          |  cell config, control, events
 AXIS in 256 ---> mzd_ingress -- tile headers --> mzd_prep --> context RAM
 credits out <--- input SRAM 32 KiB                  (Gram, LDL, 1/sigma)  (in mzd_sched)
                      |                                                         |
                      |  vector beats           jobs + context stream (DWRR)    v
                      +------------------> mzd_engine x NUM_ENGINES:
                                             mzd_order -> mzd_chol -> mzd_tree
                                                                         |
 AXIS out 128 <--- mzd_llr (LLR pipeline per engine, output buffer 16 KiB)
 credits in   --->
```

## Repository

The repository holds the following folders and files.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `rtl/mzd.f` (detector) and `rtl/mzd_ldpc.f` (LDPC decoder in `rtl/ldpc`), lint waivers `rtl/lint.vlt` |
| `dv/` | NumPy model (`dv/model`), top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), loop test of the detector and the LDPC decoder (`dv/system`), proof harnesses and bound checkers (`dv/formal`), gate-level testbench (`dv/gate`), RAM macro models (`dv/models`), coverage report and exclusions (`dv/coverage`), mutants (`dv/mutants`), fixtures (`dv/tests/fixtures`), test runner and known failures |
| `doc/` | `interface.rst` (ports, formats, registers), `datapath.rst` (algorithm, widths, tolerances), `scheduling.rst` (ingress and scheduler), `verification.rst` (formal proofs), `design_review.rst`, `ldpc_interface.rst` (LDPC ports, packets, registers, errors), `ldpc_datapath.rst` (LDPC code facts, formats, decoding rules, core pipeline), `system.rst` (glue and loop test of the detector and the LDPC decoder) |
| `syn/` | OpenROAD flow configuration, SDC, elaboration, synthesis, timing and layout scripts, layout report, unit wrappers for reduced builds, all for ASAP7 |
| `sw/include/` | register headers for software, `mzd_regs.h` (detector) and `mzd_ldpc_regs.h` (LDPC decoder) |

## Use

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
yices, bitwuzla and abc, Python 3 with NumPy and the PyPI package py3gpp
0.6.0 (base graphs and encoder of the LDPC model), a C compiler for the register
header test, Icarus Verilog for gate-level simulation, and for synthesis and
layout the OpenROAD flow with its ASAP7 platform in `$FLOW_HOME`. The make
targets are listed below.

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the `1_4_4_1` and `8_16_32_4` corners, slang on the layout wrappers of `syn/`, and both on `mzd_ldpc_top` at ZMAX 384 and on its ZMAX 32 build through `syn/mzd_ldpc_build.sv`. Each part is a target of its own (`lint-top`, `lint-build-<build>`, `lint-wrapper-<wrapper>`, `lint-ldpc`, `lint-ldpc-32`), so `make -k -j` runs them side by side |
| `make test` | every unit testbench, the top-level tests, the corner builds and the loop test, then the tally, which names them `unit:<unit>`, `top:<test>`, `corner:<build>` and `system:loop` |
| `make test-unit-<unit>` | one unit testbench, such as `make test-unit-chol`, built in `build/unit/<unit>` |
| `make test-top-<test>` | one top-level test, such as `make test-top-fairness`, built in `build/tb` |
| `make ldpc-accuracy-gain1` | the LDPC accuracy points of `make test-unit-ldpc_accuracy` with channel LLRs at their natural scale, printed and not checked, outside `make test` |
| `make test-corner-<build>-<test>` | one top-level test in a build corner, such as `make test-corner-8_16_32_4-throughput_k32`, built in `build/tb_<build>` |
| `make test-system-loop` | the detector and the LDPC decoder in a closed loop (`doc/system.rst`), built in `build/system` |
| `make test COVERAGE=1` | the tests of `make test` built with `--coverage-line --coverage-user` in `build/cov`, one data folder per test |
| `make coverage` | merges the data of `make test COVERAGE=1` and prints line and branch coverage of `rtl/` per unit and in total, then the cover points of `dv/tb/tb_cover.sv` (detector) and `dv/unit/ldpc_top/tb_ldpc_cover.sv` (LDPC decoder). It fails below 90 % of lines or branches, on a cover point not hit, or when data is missing. |
| `make elab` | Yosys reads the whole detector, then the whole LDPC decoder at ZMAX 384 and at ZMAX 32, and checks every module of each for latches, combinational loops and driver faults |
| `make formal` | the 35 SymbiYosys tasks of "Formal Proofs" (proofs and covers of the detector at two or three cells, of the LDPC decoder at ZMAX 4), each printed with its kind and, for a bounded check, its depth |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run against its test, or proved equivalent by eqy where a proof `dv/mutants/<id>.eqy` stands beside the table. Survivors with a reason are listed in `dv/mutants/waivers.tsv` |
| `make synth` | ASAP7 synthesis and slow-corner timing at 320 MHz of the full default build in parts (`SYNTH_PARTS="<parts>"` to rerun some of them, `SYNTH_TOP=<unit>` for one unit, `SYNTH_BUILD=1_4_4_1` for a build corner through `syn/mzd_build.sv`, `SYNTH_ABC_AREA=1` for the flow's area mapping script in place of its speed script, `SYNTH_TOP=mzd_ldpc_top` for the LDPC decoder in parts, `SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"` for the decoder whole at another ZMAX) |
| `make pnr` | ASAP7 layout of one unit after another (`PNR_TOP=<unit>` for one, `PNR_PARAMS` for a wrapper's parameters), then the layout figures |
| `make gatesim` | Icarus simulation of the netlist of `make synth SYNTH_BUILD=1_4_4_1` from unknown flip-flop values (`GATE_CASE=smoke_qpsk_small` for the longer case) |
| `make gatesim-ldpc` | Icarus simulation of the ZMAX 32 decoder netlist of `make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"` from unknown flip-flop values |

Continuous integration runs `.ci/run`, which calls `make lint`,
`make test COVERAGE=1`, `make elab`, `make coverage`, `make formal` and
`make mutants`, so the tests run once and the coverage report reads their
data. A failing run writes no coverage data, so the known failures add nothing
to the figures. A line that no test can reach by design may be excluded only
in `dv/coverage/exclusions.txt`, with its reason, and the file lists none.
`make synth`, `make pnr`, `make gatesim` and `make gatesim-ldpc` are not called by `.ci/run`.

## Features

The block provides the following. Each item names the tests that exercise it.

- Eight units at the top level (`mzd_top`): `mzd_ingress`, `mzd_sched`, `mzd_prep`, and per engine `mzd_order`, `mzd_chol` and `mzd_tree`, then `mzd_llr` and `mzd_csr` (`top:smoke_qpsk`, `top:multi_cell`).
- 256-bit AXI4-Stream input with TDEST per cell, per-cell input rings in a 32 KiB SRAM (four single-port banks), credit return with init messages, and packet checks that fault one cell only (`unit:ingress`, `top:isolation_overrun`, `top:isolation_format`).
- One to four layers, one to 16 receive ports, QPSK to 256-QAM (Gray-coded, unit average energy), and K from 1 to K_MAX per cell at run time (`top:multi_cell`, `top:cover_points`, `top:reconfig`, `corner:1_4_4_1`, `corner:8_16_32_4`, `unit:tree`).
- MMSE ordering in real mode and complex per-layer mode with a stable sort, and reuse of a saved permutation with its validity check (`unit:order`, `top:worked_example`, `top:order_256qam`).
- Per-tile Gram matrix, MMSE matrix by LDL solve, and reciprocals by seed table and Newton steps, one tile every 111 cycles at Nr = 16 (`unit:prep`).
- Index-reversed 8x8 Cholesky with pivot floor and both substitutions, in a hand-written pipeline of eight column stages, a forward substitution stage and an output scaling stage on 45 multipliers, one vector every 8 cycles (`unit:chol`).
- K-best search over eight level stages with the prior term, and max-log LLRs with clip, prior subtraction, de-permutation and 8-bit saturation (`unit:tree`, `unit:llr`, `top:corner_cases`, `top:llr_saturated`, `top:accuracy_16qam`, `top:accuracy_64qam`, `top:accuracy_qpsk` and the accuracy runs on further seeds).
- Deficit weighted round robin over 32-vector quanta times a weight of 1 to 4, with tiles and prep requests counted in vectors from each tile's header, turns in round order that wait for their contexts in prep so that a prep-bound cell keeps its share, an early job for a cell that waits 2,560 cycles for its first turn, prep visits in the order of the turns, four context slots per cell, commits in dispatch order and an output drain in commit order, quarantine of faulted cells, and a flush that waits for all work of the cell and never cuts a record (`unit:sched`, `top:fairness`, `top:fairness_paced_tile32`, `top:fairness_paced_tile33`, `top:fairness_paced_tile16`, `top:fairness_paced_mixed`, `top:fairness_paced_mixed_prep`, `top:fairness_paced_startup`, `top:prep_bound_cell`, `top:start_latency_small_tiles`, `top:flush_reenable`, `top:flush_drain`).
- 128-bit AXI4-Stream output with per-cell rings in a 16 KiB buffer and downstream credits, and records that carry the modulation and Nt that produced them (`unit:llr`, `top:isolation_stall`, `top:reconfig`).
- AXI4-Lite registers with refusals, sticky status, counters and an interrupt, and the C header `sw/include/mzd_regs.h`. The ID register reads 0x4D5A_0100, version 1.0 with MAJOR in bits 15:8 and MINOR in bits 7:0 (`unit:csr`).
- Build corners: the default 8 cells, NR_MAX 16, K_MAX 16 and 2 engines, and the corners 1/4/4/1 and 8/16/32/4 (cells, NR_MAX, K_MAX, engines), linted by `make lint` and tested by `corner:1_4_4_1` and `corner:8_16_32_4`.

## Measured Results

Every figure below was printed by the make target named with it. Top-level
tests run on seed 1, and unit tests on the fixed seeds of their make files.
The targets of throughput, fairness, fault cost, start latency, accuracy,
coverage and mutants are the figures of the requirements, and the other
targets are the limits that the tests check. The throughput cases have 4
layers and Nr 16 and are measured from record 1/8 to record 7/8 of the run,
which spans at least nine tiles of each cell. Fairness, fault cost and the
idle causes are defined in "Input and Scheduling", sections 2.8 and 2.10.

| Figure | Condition | Result | Target | Make target |
|---|---|---|---|---|
| Aggregate throughput | 64-QAM, K 16, priors: 1 cell (1,024-beat rings) and 2 cells (512) with tiles of 256, 1 cell (1,024) and 4 cells (256) with tiles of 32 | 0.2500, 0.2500, 0.2500, 0.2500 vectors/cycle | 0.25 | `make test-top-throughput_64qam` |
| Aggregate throughput, one cell on tiles of 32 | 64-QAM, K 16, one prior beat per vector, cell 0 alone on 32 tiles of 32 vectors, rings of 1,024 beats, records 128 to 896 | 0.2527 vectors/cycle | 0.25, less one vector per engine at the window edges | `make test-top-throughput_one_cell_tile32` |
| Aggregate throughput | 256-QAM, K 16, priors and saved order, the same four cases | 0.1250, 0.1250, 0.1250, 0.1250 vectors/cycle | 0.125 | `make test-top-throughput_64qam` |
| Aggregate throughput | 64-QAM, K 32, 8/16/32/4 corner build (4 engines), the same four cases | 0.2084, 0.2500, 0.1983, 0.2449 vectors/cycle | 0.125 | `make test-corner-8_16_32_4-throughput_k32` |
| Vectors per busy engine cycle | the same K 32 cases, busy cycles being the window less the idle cycles of each engine | 0.0625, 0.0625, 0.0625, 0.0625 (2,297 vectors in 36,752 cycles, 4,608 in 73,728, 1,550 in 24,818, 1,532 in 24,507) | 1/16, one vector per engine allowed at the window edge | `make test-corner-8_16_32_4-throughput_k32` |
| Engine idle cycles | every 64-QAM and 256-QAM case at K 16 above, per engine, over the measured records (`IDLE` lines) | 0 | none, printed and not checked | `make test-top-throughput_64qam` |
| Fairness, worst count per cell in an 8,192-record window | weights 4:2:1:1, 64-QAM, K 16, Nr 8, rings of 512, 256, 128 and 128 beats, tiles of 256 | 4,096, 2,048, 1,024, 1,024 records | 4,096 +-81, 2,048 +-40, 1,024 +-20, 1,024 +-20 | `make test-top-fairness` |
| Fairness, worst count per cell in an 8,192-record window | the same with tiles of 32 | 4,096, 2,048, 1,024, 1,024 records | 4,096 +-81, 2,048 +-40, 1,024 +-20, 1,024 +-20 | `make test-top-fairness` |
| Fairness, worst count per cell in an 8,192-record window | the same with tiles of 32, cells enabled while input arrives 4:2:1:1 from the enables on, seeds 1 to 4 | 4,096, 2,048, 1,024, 1,024 records on every seed | 4,096 +-81, 2,048 +-40, 1,024 +-20, 1,024 +-20 | `make test-top-fairness_paced_tile32` |
| Fairness, worst count per cell in an 8,192-record window | the same with tiles of 32, sender seeds 36, 39, 57 and 113, whose arrival orders start cell 3 during cell 0's first grant | 4,096, 2,048, 1,024, 1,024 records on every seed | 4,096 +-81, 2,048 +-40, 1,024 +-20, 1,024 +-20 | `make test-top-fairness_paced_startup` |
| Fairness, worst count per cell in an 8,192-record window | the same with tiles of 256 on cells 0 to 2 and of 33 on cell 3, seeds 1 to 3 | 4,096, 2,048, 1,024, 1,024 records on every seed | 4,096 +-81, 2,048 +-40, 1,024 +-20, 1,024 +-20 | `make test-top-fairness_paced_tile33` |
| Fairness, worst count per cell in an 8,192-record window | the same with tiles of 16 on every cell, so prep is the bottleneck, seeds 1 to 3 | 4,096, 2,048, 1,024, 1,024 records on every seed | 4,096 +-81, 2,048 +-40, 1,024 +-20, 1,024 +-20 | `make test-top-fairness_paced_tile16` |
| Fairness, worst count per cell in an 8,192-record window | the same with tiles of 48, 20, 100 and 24 on cells 0 to 3, seeds 1 and 2 | 4,096, 2,048, 1,024, 1,024 records on both seeds | 4,096 +-81, 2,048 +-40, 1,024 +-20, 1,024 +-20 | `make test-top-fairness_paced_mixed` |
| Fairness, worst count per cell in an 8,192-record window | the same with tiles of 8, 40, 57 and 200, where cell 0 alone would need seven eighths of prep, seeds 3 and 4 | 4,096, 2,048, 1,024, 1,024 records on both seeds | 4,096 +-81, 2,048 +-40, 1,024 +-20, 1,024 +-20 | `make test-top-fairness_paced_mixed_prep` |
| Cost of a stalled cell to the others | weights 4:2:1:1 with a fifth cell stalled, rings of 448, 224, 112, 112 and 112 beats, 16, 8, 4 and 4 tiles of 256, every cell backlogged past the rate window | 0.0000 % (0.2505 vectors/cycle with the fifth cell idle, 0.2505 with it stalled) | 2 % | `make test-top-fairness`, `make test-top-fairness_rate_window` |
| Cost of a stalled cell to the others | cells 0 to 2 at 16-QAM, K 16, records 512 to 2,560, cell 3 with its output stalled against cell 3 idle | 0.0000 % | 2 % | `make test-top-isolation_stall` |
| Cost of a cell faulted by a malformed packet | the same cells, cell 3 FAULTED by a header with Nt = 5 against cell 3 idle | 0.0000 % | 2 % | `make test-top-isolation_format` |
| Cost of a cell whose vectors are flagged PIVOT | the same cells, cell 3 on a rank-deficient tile against a healthy tile of the same shape | 0.0000 % (0.1893 and 0.1893 vectors/cycle) | 2 % | `make test-top-isolation_pivot` |
| Fairness with a prep-bound cell, worst count per cell in an 8,192-record window | cells 0 to 2 at weights 1:2:1 with 8, 16 and 8 tiles of 256, cell 3 at weight 4 with tiles of 1 to 4 vectors, 64-QAM, K 16, rings of 128, 256, 128 and 512 beats, 4,097 windows | 1,024, 2,048, 1,024, 4,096 records | 1,024 +-20, 2,048 +-40, 1,024 +-20, 4,096 +-81 | `make test-top-prep_bound_cell` |
| Rate of the other cells beside a prep-bound cell | the same, records 1/8 to 7/8 of cells 0 to 2 | 0.2500 vectors/cycle with cell 3 idle, 0.0201 with it sending (cell 3 at 0.0201, 303,212 engine cycles lost to prep waits) | none, printed and not checked | `make test-top-prep_bound_cell` |
| 256-QAM records under MMSE ordering | 273 vectors in real and complex mode, 107 of them with more than one allowed order | every permutation allowed, all equal to the model's stable order | an allowed order, LLRs within the datapath tolerance | `make test-top-order_256qam` |
| Share after a weight change under traffic | two backlogged cells, weight of one from 1 to 3, windows of 2,048 records | 50.0 % before, 75.0 % after | 50 % and 75 %, within 2 points | `make test-top-weight_change` |
| Start latency, worst | seven cells backlogged at weight 1, 64-QAM, K 16, six trials. Wait of cell 7 from its last input beat to its first record, less the same wait with cell 7 alone | 955 cycles | 4,096 | `make test-top-start_latency` |
| Start latency behind cells of small tiles, worst | cells 0 to 6 at weight 1 on 40 tiles of 1 to 4 vectors each, Nr 16, rings of 128 beats, cell 7 sending one tile of 32 vectors 1,500 to 3,000 cycles later, three trials, less the same wait alone (737 cycles) | 2,361 cycles | 4,096 | `make test-top-start_latency_small_tiles` |
| Hard-decision bit errors, block / model | 4x4, 16-QAM, K 16, 8 / 11 / 14 dB, 4,096 bits each | 413/414, 151/151, 11/11 | at most 1.1 x model | `make test-top-accuracy_16qam` |
| Hard-decision bit errors, block / model | the same on seeds 2120 and 2126 | 248/248, 100/100, 8/8 and 306/305, 196/196, 6/6 | at most 1.1 x model | `make test-top-accuracy_16qam_seed2120`, `make test-top-accuracy_16qam_seed2126` |
| Hard-decision bit errors, block / model | 4x4, 64-QAM, K 16, 14 / 17 / 20 dB, 6,144 bits each | 488/493, 175/176, 82/82 | at most 1.1 x model | `make test-top-accuracy_64qam` |
| Hard-decision bit errors, block / model | the same on seed 2164 | 419/419, 197/199, 73/73 | at most 1.1 x model | `make test-top-accuracy_64qam_seed2164` |
| LLR sign agreement where the model's magnitude exceeds 1 | both sets above | 100 % of 11,546 and 17,459 bits | 99.5 % | `make test-top-accuracy_16qam`, `make test-top-accuracy_64qam` |
| Agreement with exhaustive max-log MAP | 4x4 QPSK, 4 dB, 2,048 bits | 100 % | 99 % | `make test-top-accuracy_qpsk` |
| Cholesky interval | back to back, 96 vectors in 35 jobs, and 64 vectors with a job switch at every vector | 8.0000 and 8.0000 cycles per vector | 8 | `make test-unit-chol` |
| K-best interval | K 16 at QPSK, 64-QAM and 256-QAM, 64 back-to-back vectors each | 8.00, 8.00, 16.00 cycles per vector | 8, 8, 16 | `make test-unit-tree` |
| Prep interval | Nr 16, Nt 4 | 111.0 cycles per tile | 128 | `make test-unit-prep` |
| Register port outputs between clock edges | every test of `unit:csr`, request inputs changed after the edge or at the falling edge, among them 16 writes and 16 reads with responses held 4 to 16 cycles and 150 of each with random gaps and holds of up to 12 cycles | no output moved in 12,663 cycles | none ("External Interface", section 10.2) | `make test-unit-csr` |
| Register accesses back to back | one channel at a time, responses taken at once, 60 cycles | 20 writes, 20 reads | one every three cycles per channel | `make test-unit-csr` |
| Line coverage of `rtl/` | Verilator line points (one per statement block), every test of `make test COVERAGE=1` that passes | 98.0 % (2,076 of 2,118 points) | 90 % | `make coverage` |
| Branch coverage of `rtl/` | the same data | 98.7 % (1,445 of 1,464 points) | 90 % | `make coverage` |
| Cover points of `dv/tb/tb_cover.sv` | the same data | 55 of 55 hit | every point hit | `make coverage` |
| Cover points of `dv/unit/ldpc_top/tb_ldpc_cover.sv` | the same data, from `unit:ldpc_top` and `unit:ldpc_accuracy` | 52 of 52 hit | every point hit | `make coverage` |
| Formal tasks | proofs and covers of "Formal Proofs" | 33 of 35 passed, 23 of the detector and 10 of the LDPC decoder, `ldpc_progress/reach` by failing as it must; `progress/prove_c3` and `progress/prove_c3_e2` undecided at the 900 s limit, listed known failures (963 s in the last whole `.ci/run`, six cores), both proved without the limit in 3,931 s and 4,551 s | every task passes | `make formal` |
| Mutants | one-line faults of `dv/mutants/mutants.tsv`, 33 of the detector and 30 of the LDPC decoder | 61 killed, m59 proved equivalent by eqy (`dv/mutants/m59.eqy`) and m57 waived (`dv/mutants/waivers.tsv`, see Known Issues), in the last whole `.ci/run` | every mutant killed or proved equivalent, at most two waived | `make mutants` |

The SNR is Es/N0 per receive antenna, `1/(2 sigma^2)`, on i.i.d. Rayleigh
channels with variance 0.5 per real dimension. An accuracy tile that the model
would flag PIVOT at the reset pivot floor is redrawn ("Manzini-MIMO Detector:
Datapath", section 2.4).

The coverage data comes from every test of `make test COVERAGE=1` except
the known failure `unit:order/run-printed`, which writes no data, in the last whole
`.ci/run` on six cores (see Continuous Integration Time). The table
gives the figures of `make coverage` per unit. `mzd_engine` holds no statement
block of its own, and the one of `mzd_top` belongs to its reset-window
assertion.

| Unit | Line points | Branch points |
|---|---|---|
| mzd_chol | 451 of 465, 97.0 % | 95 of 96, 99.0 % |
| common (FIFO, RAM, arbiter, reset synchronizer) | 14 of 14, 100.0 % | 26 of 26, 100.0 % |
| mzd_csr | 70 of 70, 100.0 % | 45 of 46, 97.8 % |
| mzd_ingress | 92 of 94, 97.9 % | 102 of 104, 98.1 % |
| LDPC decoder (`rtl/ldpc`, ZMAX 32 builds) | 715 of 733, 97.5 % | 335 of 340, 98.5 % |
| mzd_llr | 88 of 88, 100.0 % | 119 of 120, 99.2 % |
| mzd_order | 122 of 122, 100.0 % | 218 of 218, 100.0 % |
| mzd_prep | 314 of 320, 98.1 % | 195 of 200, 97.5 % |
| mzd_sched | 95 of 97, 97.9 % | 178 of 178, 100.0 % |
| mzd_top | 2 of 2, 100.0 % | none |
| mzd_tree | 113 of 113, 100.0 % | 132 of 136, 97.1 % |
| Total | 2,076 of 2,118, 98.0 % | 1,445 of 1,464, 98.7 % |

### Continuous Integration Time

The table gives the time of each stage of `.ci/run` on a clean clone with an
empty HOME, limited with `taskset` to six cores (2 to 7), as printed by
`.ci/run`, for this tree and the tree before the scheduler's turns waited for
prep. The six-core run of this tree shared the machine with nothing of
weight. Two cores were measured only on the tree before, and eight cores not
alone.

| Stage | This tree, 6 cores | Previous tree, 2 cores | Previous tree, 6 cores |
|---|---|---|---|
| `make lint` | 43 s | 78 s | 59 s |
| `make test COVERAGE=1` | 1,667 s, 59 passed and 1 known failure | 4,080 s, 54 passed and 3 known failures | 1,932 s, the same |
| `make elab` | 190 s, beside the tests | 292 s, beside the tests | 207 s, beside the tests |
| `make coverage` | 1 s | 1 s | 2 s |
| `make formal` | 963 s, 33 of 35 and 2 known failures (undecided at 900 s) | 1,515 s, 33 of 35, two undecided at 900 s | 990 s, 33 of 35 and 2 known failures |
| `make mutants` | 444 s, 61 killed, 1 equivalent, 1 waived | 1,021 s, 61 killed, 1 equivalent, 1 waived | 546 s, the same |
| Whole run | 3,118 s (52 min) | 6,700 s (112 min) | 3,533 s (59 min) |

The check pass of Yosys copies a
cell's whole port for every bit edge, so the detector's buffers and
multiplexers of up to 92,274 bits kept it busy for over half an hour.
`make elab` now cuts them into slices of 64 bits (`syn/elab_slice.v`) before
the check, which keeps every driver and bit edge, and a planted loop and a
planted double driver through 200-bit cells are still reported. The
detector's elab peaks at 3.9 GB. The unit testbenches of the detector, whose
runs take seconds, compile at -O0, and the top-level testbench compiles the
design at -O1 (`TB_OPT` in `dv/tb/tb.mk`), at which the fairness test took as
much CPU time as at -O2. Every build goes through ccache in `build/ccache`,
the mutant copies build with coverage like the tests and take every unchanged
object from that cache, and the top-level tests start as soon as their build
ends. The copy of a killed mutant is removed after its run, because the
copies of the whole table would take about 13 GB.

In the six-core run of this tree the LDPC decoder's tests took 1,746 s of job
time (`system:loop` 402 s, `unit:ldpc_top` 299 s, `unit:ldpc_accuracy` 298 s,
`unit:ldpc_random` 292 s, `unit:ldpc_decode` 210 s, `unit:ldpc_core` 185 s,
the rest under a minute).

## Synthesis

`make synth` takes the full default build in parts. The engines are
identical, so the top is synthesized with `mzd_engine` as a black box, and
each engine unit (`mzd_order`, `mzd_chol`, `mzd_tree`) is synthesized once,
flat, and counted once per engine. `mzd_engine` holds no logic of its own.
mzd_tree is split the same way. Each of its eight level stages is synthesized
once with its own level through `syn/mzd_tree_stage_build.sv`, and the rest of
mzd_tree (the coefficient unit and the final list) is synthesized with the
stages as black boxes. At most two parts run at once, and a part starts only
while at least 8 GB of memory are available (`MZD_FREE_GB`).
`make synth SYNTH_PARTS="<parts>"` reruns the parts named, and the sum then
reads the reports that the other parts left in the same folder.

Each part is timed alone at the slow corner at 320 MHz, after synthesis and
before placement (ideal clock, no wire load, recovery checks of the unbuffered
reset net left to layout). The ports of a part and the data pins of the black
boxes inside it carry the port delays of `syn/mzd.sdc`, so a path cut at a
part boundary is timed in two halves, each against 30 % of the period. OpenSTA
gives the pins of a module that it does not know no direction, and such a pin
takes no input delay. `syn/synth.sh` therefore writes each black box as a
Liberty cell of its ports, without timing arcs, from the design that Yosys
elaborated. The reset pin of a black box is left untimed, like the reset port.

A RAM that is tiled into many macros shares its address and enables among
them. Yosys leaves such a net with the single driver that ABC chose, because
ABC does not see the macro pins, and before layout the net then shows up to
3 ns of delay, which layout removes by buffering. `syn/timing.tcl` therefore
splits every net that feeds more than 8 macro pins into a tree of BUFx4, each
driving at most 8 pins, before timing. Tied nets are left alone. These
buffers are not counted in the cells and area, and `timing.rpt` gives their
number. No RAM of the detector has more than 4 macros, so its figures below
are unchanged by the split.

`syn/synth.sh` writes the sum to `build/synth_mzd_top/total.rpt`. For every
part it gives the cells, area, worst slack and RAM macros, the peak memory and run time
that `/usr/bin/time -v` measured (`time.rpt` beside the part's reports), the
last commit of `rtl/` that the part read, and the start and end point of the
worst path.

The parts of the last `make synth` are listed below, with the cells and area
of one instance. The full build counts the top once and every other part
twice.

| Part | Cells | Area (um2) | Worst slack (ps) | Worst path | Peak memory (GB) | Run time |
|---|---|---|---|---|---|---|
| mzd_top, engines as black boxes | 345,138 | 70,897 | 497.4 | output buffer macro to a register of the LLR buffer (`pivot_pending_q`) | 1.8 | 21 min 35 s |
| mzd_order | 219,819 | 28,660 | 1,096.3 | input port to output port (`ctx_i` to `ctx_ready_o`) | 1.1 | 16 min 33 s |
| mzd_chol | 372,361 | 47,750 | 508.1 | register to output port (`vec_ready_o`) | 1.8 | 37 min 37 s |
| mzd_tree, level stages as black boxes | 70,859 | 8,832 | 1,049.3 | register to output port (`vec_ready_o`) | 0.8 | 8 min 13 s |
| mzd_tree_stage, level 0 | 99,934 | 12,834 | 711.8 | register to register (batch sort) | 0.7 | 9 min 43 s |
| mzd_tree_stage, level 1 | 110,221 | 14,053 | 709.9 | register to register (batch sort) | 0.8 | 11 min 36 s |
| mzd_tree_stage, level 2 | 112,717 | 14,289 | 644.5 | register to register (batch sort) | 0.8 | 9 min 48 s |
| mzd_tree_stage, level 3 | 116,741 | 14,702 | 706.0 | register to register (metric lanes into the batch sort) | 0.8 | 9 min 52 s |
| mzd_tree_stage, level 4 | 119,221 | 15,003 | 706.5 | register to register (metric lanes into the batch sort) | 0.8 | 8 min 39 s |
| mzd_tree_stage, level 5 | 124,492 | 15,520 | 584.0 | register to register (batch sort) | 0.8 | 9 min 57 s |
| mzd_tree_stage, level 6 | 127,089 | 15,693 | 693.9 | register to register (batch sort) | 0.8 | 10 min 7 s |
| mzd_tree_stage, level 7 | 128,647 | 15,775 | 769.3 | register to register (batch sort) | 0.8 | 10 min 22 s |
| Full build, two engines | 3,549,340 | 477,114 | 497.4 | | | |

Every part meets timing. The tree of one engine comes to 1,009,921 cells and
126,699 um2, against 1,393,439 cells for the whole tree before its level
stages were reduced. The parts ran two at a time beside simulations and
layout runs, in several calls of `make synth SYNTH_PARTS="<parts>"`: the
engine parts first, then a rerun of the mzd_tree part after the last change
of `syn/mzd.sdc`, and mzd_top last. The mzd_top part was run again alone on
the current RTL (`make synth SYNTH_PARTS=mzd_top`) in a new folder, and the
sum line of the table adds it by hand to the engine parts of the earlier
calls. The parts read
different commits of `rtl/` (the column rtl of `total.rpt`). Since the engine
parts ran, only units of the top part (mzd_prep, mzd_sched, mzd_csr, mzd_llr,
mzd_top) and one package constant that only they use changed, apart from
elaboration checks in mzd_chol that add no logic and came in before the
mzd_chol part ran. The last change of `syn/mzd.sdc` sets a minimum output
delay, which timing before placement does not check. A call with
`SYNTH_PARTS` alone finds the reports of the other parts missing when their
folder is new, so its own sum fails.

In the rest of mzd_tree the token runs as a wire from one black-box stage to
the next and from the last stage to the `vec_o` port. Such a path is charged
the port budget at both ends, so it shows 1,250 ps of slack with no logic on
it. The worst path of mzd_order is five gates from its context input to its
context ready output, so it carries both port budgets. The worst path of the
top part runs from a macro of the LLR output buffer to the pivot flags of the
buffer, register to register.

Units synthesized alone and earlier figures are listed below. Each row names
the run that printed it.

| Unit | Cells | Area (um2) | Worst slack (ps) | Run |
|---|---|---|---|---|
| mzd_ingress | 50,305 | 17,745 | 1,193 | `make synth SYNTH_TOP=mzd_ingress` |
| mzd_sched | 51,085 | 17,708 | 1,062 | `make synth SYNTH_TOP=mzd_sched` |
| mzd_csr | 10,387 | 1,331 | 519 | `make synth SYNTH_TOP=mzd_csr` |
| mzd_llr | 71,286 | 14,652 | 558 | `make synth SYNTH_TOP=mzd_llr` |
| mzd_prep | 201,851 | 23,961 | 895 | `make synth SYNTH_TOP=mzd_prep`, earlier RTL |
| mzd_chol, before its vector record was trimmed | 471,158 | 62,287 | 938 | `make synth SYNTH_TOP=mzd_chol` |
| mzd_tree, before its level stages were reduced | 1,393,439 | 173,360 | 1,084 | `make synth SYNTH_TOP=mzd_tree` |
| mzd_tree_stage, level 0 alone | 120,317 | 15,013 | 662 | `make synth SYNTH_TOP=mzd_tree_stage` |
| mzd_build, `1_4_4_1` corner | 1,718,923 | 235,736 | 632 | `make synth SYNTH_BUILD=1_4_4_1` |

The rows of mzd_sched, mzd_csr and mzd_llr read the current RTL. Every other
row was synthesized from older RTL than the parts above, and each of its
units has changed since, if only by added resets or the version fields of the
ID register. The worst path of mzd_csr runs from `cell_state_i` to
`ctl_enable_o`, port to port, so it carries both port budgets. The row marked earlier RTL comes from
before the cell index width moved to the package. The mzd_build row predates
the last changes of mzd_prep, mzd_sched and mzd_top. A part of
`make synth` is flat, while `SYNTH_TOP=<unit>` keeps the unit's hierarchy, so
the two counts of one unit differ. The level 0 stage counts 99,934 cells as a
part against 120,317 alone with its hierarchy, and the difference was not
broken down. The area changes that brought a level stage from 152,184 to
120,317 cells are given in "Manzini-MIMO Detector: Datapath", section 6.6.
They moved its worst slack from 1,203 to 662 ps, on the first half of the
batch sort.

## Layout and Gate-Level Simulation

### RAM Macros

With `MZD_ASAP7_MACROS` defined, as `syn/config.mk` does, `mzd_ram_sp` is
built from the single-port ASAP7 macros of the platform and `mzd_ram_1r1w`
from its register files, and any other shape stops elaboration with `$error`.
A 256-word array maps one to one to `fakeram7_256x256` or `fakeram_256x128`.
A shallower single-port array is tiled across its width from
`fakeram7_64x256` (up to 64 words) or `fakeram7_128x64` (up to 128 words),
and a 1R1W array from `fakeregfile_32x46`, `fakeregfile_64x64` or
`fakeregfile_128x64`, the shallowest that holds it. The top bits of the last
tile are tied off. A Yosys read of the default build, which no
make target runs, found every array over 4,096 bits behind the wrapper, apart
from the reciprocal square root seed table of `mzd_chol_rsqrt_rom` (384 x 40
bits, one per engine), which is a constant table and maps to logic. The
`8_16_32_4` corner was not scanned.

The wrapper instances of the detector are listed below.

| Instance | Macro | Count in the default build |
|---|---|---|
| Ingress banks (`mzd_ingress_banks`) | `fakeram7_256x256` | 4 |
| Context RAM (`mzd_sched_ctx_ram`) | `fakeram7_256x256` | 4 |
| Output buffer banks (`mzd_llr_buffer`) | `fakeram_256x128` | 4 |

The wrapper instances of the LDPC decoder are listed below, with the macros
of each build as `make synth` counted them.

| Instance | Words x bits | Macro | ZMAX 384 | ZMAX 32 |
|---|---|---|---|---|
| APP, two banks (`mzd_ldpc_banks`, 1R1W) | 68 x ZMAX*10 | `fakeregfile_128x64` | 2 x 60 | 2 x 5 |
| CH, two banks (`mzd_ldpc_banks`) | 66 x ZMAX*8 | `fakeram7_128x64` | 2 x 48 | 2 x 4 |
| Records (`mzd_ldpc_core`) | 64 x ZMAX*36 | `fakeram7_64x256` | 54 | 5 |
| Q words (`mzd_ldpc_core`, 1R1W) | 32 x ZMAX*11 | `fakeregfile_32x46` | 92 | 8 |
| Total | | | 362 | 31 |

The simulation models in `dv/models` keep the port names of the platform's
Liberty and LEF views. Each shape is a thin module on one shared model per
kind, as listed below.

| Macro | Model | Used by |
|---|---|---|
| `fakeram7_256x256` | `mzd_fakeram_model` | detector |
| `fakeram_256x128` | `mzd_fakeram_model` | detector |
| `fakeram7_64x256` | `mzd_fakeram_model` | LDPC decoder |
| `fakeram7_128x64` | `mzd_fakeram_model` | LDPC decoder |
| `fakeregfile_32x46` | `mzd_fakeregfile_model` | LDPC decoder |
| `fakeregfile_64x64` | `mzd_fakeregfile_model` | none at ZMAX 384 or 32 |
| `fakeregfile_128x64` | `mzd_fakeregfile_model` | LDPC decoder |

A read returns the word one cycle later, with the read data changing
0.218 ns after the clock edge as the Liberty views give. The single-port
model writes on `ce_in` and `we_in` and reads on `ce_in` alone, and `rd_out`
holds between reads, as in the behavioral model of `mzd_ram_sp`. The register
file model has a write port on `wclk` and a read port on `rclk`, which the
wrapper ties to one clock. It writes the bits of `wdata_in` whose `wmask_in`
bit is 1 (the wrapper ties the mask high), and `rdata_out` holds while
`ren_in` is low, as in the behavioral model of `mzd_ram_1r1w`. An unknown
enable, or an unknown address while its enable is high, fills the whole
array and the read data with X. Verilator has no X, so these cases only take
effect in Icarus, as in the gate-level simulation.

The Liberty views leave the following open, and the models choose as stated:

- The read data between reads. Both models hold it. A copy of each model that
  drives X on every cycle without a read also passes the macro test of the
  decoder, so the decoder does not depend on the held value. For the detector
  this was not tried, so its gate-level simulation does not show whether it
  depends on the value.
- A register file read of the word written on the same edge. The model
  returns X in Icarus and the old word in Verilator, and `mzd_ram_1r1w`
  asserts that its users never do it.
- The polarity of `wmask_in`. The model takes 1 as write.

The platform's Verilog views of `fakeregfile_64x64` and `fakeregfile_128x64`
declare a single port (`clk`, `ce_in`, `we_in`, `addr_in`), which does not
match their own Liberty and LEF views with separate read and write ports.
The Verilog views also OR the new data into the old word, and the view of
`fakeregfile_32x46` ignores its mask. The wrapper and the models follow the
Liberty and LEF views, so the platform's Verilog views cannot stand in for the
models.

`make test-unit-ldpc_top` runs the 90 packets of its ZMAX 32 build a second
time with `MZD_ASAP7_MACROS` defined and the models compiled in (target
`run-macros`, 31 macros), so the tiling of both wrappers is simulated, and
every output must equal the model as in the normal build. It passed, and it
took 19 s to build and 15 s to run on two cores of the shared machine. The 24
packets of the ZMAX 384 build on the models (362 macros) passed as well, but
they took 67 s to build and 40 s to run, so they are left out of `make test`
and run with
`make -f dv/unit/ldpc_top/unit.mk BUILD=build/unit/ldpc_top run-macros-384`.
The testbench sets no time unit, so the macro builds pass `--timescale 1ns/1ps`
to keep the 0.218 ns read delay well inside its clock period of 2 ns.

Two faults planted in copies of the wrappers failed the ZMAX 32 run: the read
data of the Q word tiles in reverse order (1,766 failed beats) and bit 6 of
the CH address dropped (91 failed beats).

The detector's top-level testbench builds on the models with `MACROS=1`
(`make -f dv/tb/tb.mk BUILD=build/tb_macros MACROS=1 TEST=<test> run`),
outside `make test`. The tests `smoke_qpsk`, `corner_cases`, `multi_cell`,
`reset_midtraffic` and `flush_reenable` passed in it. The build and the
first test took 190 s on two cores.

### Layout

`make pnr` runs the stock OpenROAD flow on ASAP7 for one unit at a time, from
`syn/config.mk` and `syn/mzd.sdc`, in `build/pnr_<unit>`. The clock is
3,125 ps. Every port apart from the clock carries a maximum delay of 937.5 ps,
in and out, a minimum input delay of 20 ps and a minimum output delay of
-20 ps. The inputs assume that a neighbour's data changes no earlier than
20 ps after the edge, and the negative output delay holds every output of the
unit to the same rule. A unit is laid out alone,
while the neighbours that drive and take its ports sit on the same clock
tree, so the port delays are taken from the clock at one register of the unit
(`-reference_pin`). After clock tree synthesis the ports therefore see the
unit's own insertion delay rather than an ideal edge, and before it the
reference adds nothing. The reset port is timed like a data input here, while
the netlist timing of `make synth` leaves it untimed because it is not yet
buffered. The macro placer keeps a halo of 6 um around each RAM macro, with a
placement blockage of 2 um, so hold buffers at the port and macro pins find
room beside the macros. The flow runs with 3 threads unless `NUM_CORES` says
otherwise.

The resizer repairs hold after clock tree synthesis and again after global
routing, each time against the worse of the two corners. Nothing repairs
hold after detailed routing, so `syn/config.mk` sets a hold margin of 10 ps
(`HOLD_SLACK_MARGIN`) to leave room for the routed parasitics. Without it a
port-to-macro path of mzd_sched missed hold at the BC corner by 3.4 ps.

A run closes when every net is routed, the router reports no DRC violation
and neither corner (WC, BC) has negative setup or hold slack.
`syn/pnr_check.tcl` times the routed design with its extracted parasitics,
and `syn/pnr_report.py` reads the flow's reports and prints the figures. A
missing report or field fails it. `make pnr` fails when any run does not
close. The hold slack of each corner covers every endpoint, and the output
hold columns give the worst hold slack at an output port alone.

The table lists the layout runs of the current RTL and SDC, each printed by
`syn/pnr_report.py` at the end of the command in its first column. Run time
is the `make pnr` figure of `run_time.txt`, and peak memory is the largest
resident set of one process of the run, as `/usr/bin/time -v` printed it.
Simulations, syntheses or other layout runs shared the machine during every
run, apart from the detailed routing of mzd_sched and mzd_ingress. NUM_CORES
was 2 for the four blocks, mzd_csr and mzd_ldpc_csr, 3 for mzd_ingress and the
reduced mzd_llr build, and 4 for mzd_sched. The register block of the LDPC
decoder is laid out from the decoder's file list, which `MZD_FILELIST` gives
as an absolute path.

| Command | Cells | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Output hold WC (ps) | Output hold BC (ps) | Unrouted nets | DRC violations | Closed | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `make pnr PNR_TOP=mzd_csr` | 12,007 | 1,450.2 | 264.3 | 15.2 | 803.7 | 16.8 | 102.2 | 37.1 | 0 | 0 | yes | 1,445 s | 4.0 GB |
| `MZD_FILELIST=$PWD/rtl/mzd_ldpc.f make pnr PNR_TOP=mzd_ldpc_csr` | 1,235 | 171.7 | 1,532.3 | 14.0 | 1,890.6 | 17.3 | 101.5 | 37.5 | 0 | 0 | yes | 221 s | 1.3 GB |
| `make pnr PNR_TOP=mzd_sched` | 56,375 | 18,362.7 | 666.8 | 29.2 | 1,660.3 | 19.0 | 88.5 | 28.9 | 0 | 0 | yes | 3,132 s and 2,680 s | 23.7 GB |
| `make pnr PNR_TOP=mzd_ingress` | 49,343 | 17,873.2 | 932.4 | 37.9 | 1,132.6 | 1.4 | 99.1 | 35.6 | 0 | 0 | yes | 5,007 s | 22.5 GB |
| `make pnr PNR_TOP=mzd_llr_build PNR_PARAMS="NumCells 1 KMax 4 NumEngines 1"` | 30,500 | 9,611.9 | 868.4 | 27.9 | 1,587.0 | 20.5 | 78.3 | 22.9 | 0 | 0 | yes | 3,236 s | 13.5 GB |
| `make pnr PNR_TOP=mzd_order_rank` | 5,562 | 722.6 | 1,075.3 | 20.1 | 1,661.3 | 16.0 | 97.8 | 36.2 | 0 | 0 | yes | 1,012 s | 2.5 GB |
| `make pnr PNR_TOP=mzd_prep_recip` | 9,170 | 1,123.8 | 562.1 | 31.2 | 1,867.8 | 21.3 | 102.7 | 38.7 | 0 | 0 | yes | 1,362 s | 3.6 GB |
| `make pnr PNR_TOP=mzd_chol_rsqrt_build` | 10,817 | 1,244.5 | 87.1 | 88.3 | 712.0 | 41.4 | 104.4 | 41.4 | 0 | 0 | yes | 1,715 s | 3.7 GB |
| `make pnr PNR_TOP=mzd_tree_lanes PNR_PARAMS="Level 0 Slots 1"` | 30,384 | 4,126.3 | 1,246.3 | 39.4 | 1,717.1 | 20.9 | 99.7 | 34.7 | 0 | 0 | yes | 3,149 s | 9.2 GB |

Cells and area count every placed instance apart from fillers, tap and decap
cells. The worst hold path of `mzd_chol_rsqrt_build` at the BC corner ends at
an output port, so the output constraint sets its hold slack. In every other
run the worst hold endpoint lies inside the unit or at a macro pin. The least
hold slack, 1.4 ps at BC in mzd_ingress, is on a path from a write data
register to the data pin of an input bank macro, which asks for 50 ps of
hold. The repair aims at the 10 ps margin before detailed routing, and the
routed parasitics took the rest.

`mzd_chol_rsqrt_build` holds the reciprocal square root of a column stage of
mzd_chol and one of its update lanes, with 221 port bits, because a whole
column stage has too many pins for a block (see below). Its worst path runs
from `minuend_i` to `update_o`. In the update lane the minuend joins the sum
of the second stage without a register, so the wrapper charges this path the
port delay on both sides.

The RTL of each run is that of this README, apart from the layouts of the
four blocks and of mzd_ingress, which read the RTL before the changes to the
LLR calculation, the drain, the register blocks, the scheduler and the cell
choice of prep. None of those changes reaches a module of these five runs.
The layouts of mzd_csr, mzd_ldpc_csr and the reduced mzd_llr build read the
RTL before the last scheduler changes, which reach none of their modules.

mzd_sched ran with `NUM_CORES=4` in two calls of the same command. The first
was stopped by the kernel for lack of memory in detailed routing, and the
second resumed the flow from global routing, so its run time is given for
both calls. The detailed routing of the second call shared the machine only with small proofs and peaked at 23.7 GB,
within about 1 GB of the machine's memory.

The following are not laid out:

- The default build (`mzd_top`), at over three million cells, which cannot be laid out on a machine of 24 GB.
- mzd_prep, mzd_order, mzd_chol and mzd_tree, whole or in the reduced builds of the table below, at over 90,000 cells each. Their laid-out blocks are `mzd_prep_recip`, `mzd_order_rank`, `mzd_chol_rsqrt_build` and `mzd_tree_lanes` at level 0.
- mzd_llr in the default build (71,286 cells in `make synth SYNTH_TOP=mzd_llr`). Its reduced build `mzd_llr_build` with NumCells 1, KMax 4 and NumEngines 1 is laid out (table above).
- A column stage of mzd_chol, for its pin count (see below).

Units above about 30,000 cells are laid out at a reduced size or as one of
their repeated stages. The unit tops take the build as the struct parameter
`Cfg`, so each has a wrapper in `syn/` (`mzd_llr_build`, `mzd_prep_build`,
`mzd_order_build`, `mzd_tree_build`, `mzd_tree_stage_build`) that takes the
unit's parameters as integers, builds `Cfg` and brings every unit port to its
own ports. `syn/config.mk` reads `syn/<top>.sv` after the file list whenever
that file exists. `mzd_chol_rsqrt_build` joins two leaves of a column stage.
Modules with integer parameters only, such as
`mzd_chol_column` and `mzd_tree_lanes`, are named directly. Parameters are
given as name value pairs, for example
`make pnr PNR_TOP=mzd_llr_build PNR_PARAMS="NumCells 1 KMax 4 NumEngines 1"`,
and the build folder carries them in its name. The wrappers are read by slang
in `make lint`. Verilator `-Wall` flags the unused constants of the packages of
units that a wrapper leaves out, and they are not linted with it.

The table gives the synthesis of the candidates, one
`make synth SYNTH_TOP=<target> SYNTH_PARAMS="<parameters>"` each, with the
hierarchy kept. The rows of `mzd_llr_build`, `mzd_prep_recip`,
`mzd_order_rank` and `mzd_tree_lanes` were laid out (table above).

| Unit | Target | Parameters | Cells | Area (um2) | Worst slack (ps) |
|---|---|---|---|---|---|
| mzd_llr | `mzd_llr_build` | NumCells 1 KMax 4 NumEngines 1 | 30,825 | 9,435 | 1,193.1 |
| mzd_prep | `mzd_prep_build` | NumCells 1 | 203,176 | 24,073 | 1,003.2 |
| mzd_prep | `mzd_prep_recip` | | 9,801 | 1,195 | 965.2 |
| mzd_order | `mzd_order_build` | NrMax 4 | 205,963 | 26,799 | 1,022.0 |
| mzd_order | `mzd_order_rank` | | 5,626 | 716 | 1,607.5 |
| mzd_chol | `mzd_chol_column` | Column 5 | 29,632 | 3,388 | -132.6 |
| mzd_chol | `mzd_chol_column` | Column 7 | 47,741 | 5,476 | -136.7 |
| mzd_tree | `mzd_tree_stage_build` | KMax 4 Level 0 | 93,593 | 11,913 | 662.2 |
| mzd_tree | `mzd_tree_lanes` | Level 0 Slots 1 | 29,921 | 3,989 | 1,767.5 |

A reduced build hardly shrinks mzd_prep, mzd_order or a tree stage, because
their matrix datapaths are sized by the four layers, not by the cell count,
Nr or K. The failing path of a mzd_chol column stage runs from its `phase_i`
input straight to its `update_o` output, which alone is charged the port delay
on both sides. Its register-to-register slack is 1,827.4 ps. A column stage
has 92,311 input pins, because its record input holds 13 records, so it cannot
be laid out as a block of this size.

### Gate-Level Simulation

`make gatesim` simulates the netlist that `make synth SYNTH_BUILD=1_4_4_1`
writes (`mzd_build` with 1 cell, NR_MAX 4, K_MAX 4 and 1 engine). Icarus
Verilog compiles `dv/gate/tb_gate.sv`, the netlist, the RVT cell models and
`empty.v` of the ASAP7 platform, and the macro models. The cell models set no
initial value on any flip-flop, so the run starts with all of them at X.

The top-level testbench cannot be used, because Icarus does not read the named
assignment patterns of `mzd_pkg`. `tb_gate` lays out the packed port structs by
hand and replays a case through the same steps as `test_smoke_qpsk`. The case
`smoke_qpsk` needs cell 2, Nr up to 16 and K 16, which the `1_4_4_1` build
does not have. `smoke_qpsk_short`, the default, is the same generator cut to
cell 0, Nr 4, K 4 and two tiles of up to 12 vectors, each sent a second time
with priors and the saved order (28 records), so that a run takes well under
an hour. `GATE_CASE=smoke_qpsk_small` selects two tiles of up to 32 vectors
(110 records). Built by hand under Verilator with the RTL of the
build and random initial values of every register and memory
(`--x-initial unique`, seeds 1 and 2), `tb_gate` passed both cases in 1,191 to
1,903 and 4,493 to 5,815 cycles. No make target runs that build.

The testbench checks the following.

| Check | Rule |
|---|---|
| Records | header, permutation and status exact, LLRs within 0.5 + 2 % of the model, padding zero |
| Registers | reset values, SERVED, STATUS and ERRORS at the end, cell disable |
| Control outputs | input TREADY, output TVALID, credit message valid, downstream credit ready, AWREADY, WREADY, BVALID, ARREADY, RVALID and the interrupt known on every cycle from the assertion of reset to the end, and every payload known while its valid is high |
| Reset window | every ready and valid low during reset and for 3 cycles after its release |

It prints a line every ten records.

#### First-Use Clears

Several datapath registers without a reset used to be cleared on their first
use by logic, such as the MMSE accumulators of `mzd_order_mmse`, which add
each column's product to `(first ? 0 : acc_q)`. In RTL simulation the clear
masks the power-up X, but in the mapped netlist the clear was merged into the
adder and the X survived. The first gate-level run therefore put X into the
permutation, status and LLRs of its first record (cycle 603), while a
four-state Icarus run of a Yosys word-level netlist of the same RTL kept every
port known.

These registers now have an asynchronous reset: the MMSE accumulators, the
first-hypothesis flags and halves of `mzd_llr_calc`, the K-best list of
`mzd_tree_merge`, the accumulators of `mzd_prep_solve`, the tile metas of
`mzd_sched_slots` and the job store of `mzd_order`. The last three were found
by reading every register without a reset for a value that is read before it
is written and cleared only by logic. Pipeline registers that load in every
cycle, the bubble records of `mzd_chol` and the empty-FIFO reads of
`mzd_llr_buffer` were judged safe by reading and were not simulated.

#### LDPC Decoder

`make gatesim-ldpc` simulates the netlist that
`make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"` writes, with the
same cell models, `empty.v` and macro models as the detector's run.
`dv/gate/tb_ldpc_gate.sv` lays out the ports of `mzd_ldpc_build` by hand and
takes its register offsets from the C header, as `tb_ldpc_top` does. Its case
is written by `gen_top_cases.py --short` of `dv/unit/ldpc_top` in the file
format of `tb_ldpc_top`, so every expected beat comes from the model. The
four packets are listed in the table below.

| Packet | Content |
|---|---|
| `gate_crc16` | BG2, Z 8, 8 layers, CRC16, early termination, soft and HARQ output |
| `gate_bad_z` | descriptor with Z 17, payload of three beats discarded |
| `gate_harq` | BG1, Z 16, 6 layers, 2 iterations, CRC24A, HARQ input and output, soft output, OFFSET 3 |
| `gate_crc24b` | BG2, Z 32, 5 layers, CRC24B, rv 2, ITER_CAP 3 |

After the reset the testbench reads ID, BUILD, CTRL and STATUS, enables the
DESC and LENGTH interrupts and sets CTRL.ENABLE. It sends the packets with
random input gaps and takes the output under 25 % back-pressure. Every output
beat must match the model in TDATA, TDEST and TLAST, and at the end BLOCKS,
FAILED, ITERATIONS, DISCARDED, STATUS and the interrupt are compared with the
packet list before STATUS is cleared. Input TREADY, output TVALID, AWREADY,
WREADY, BVALID, ARREADY, RVALID and the interrupt must be known in every
cycle from the assertion of reset, and low during reset and for 2 cycles
after its release. Output beats, read data and write responses must be known
while their valid is high. The same case also passed a run of the ZMAX 32
build of `tb_ldpc_top` on the RTL, started by hand.

#### Runs

The table lists the netlists of `make synth SYNTH_BUILD=1_4_4_1` with their
`make gatesim` runs, and in its last row the ZMAX 32 decoder with its
`make gatesim-ldpc` run. Synthesis times are those of `make synth` on this
machine, which other jobs shared. The detector's runs were not repeated for
the decoder's row.

| RTL and mapping | Synthesis | Cells | Icarus | Result |
|---|---|---|---|---|
| before the resets, speed script | 1 h 43 min, 5.4 GB | 1,714,299 | compile 10 min and 11 GB, load 8 min and 6.4 GB, 50 to 65 cycles a minute | X in the first record (cycle 603), then no error up to cycle 5,941, where the run was stopped |
| with the first three resets, area script (`SYNTH_ABC_AREA=1`) | 40 min, worst slack 1,051.9 ps | 2,306,660 | compile stopped by the out-of-memory killer at 24 GB | not simulated |
| with every reset, speed script | 1 h 32 min, 6.2 GB, worst slack 631.6 ps | 1,718,923 | compile 9 min and 17.8 GB, load about 7 min and 6.5 GB, 40 to 60 cycles a minute | `smoke_qpsk_short` passed: all 28 records matched, 2,550 cycles, 55 min 53 s for the whole `make gatesim` |
| decoder ZMAX 32 (`mzd_ldpc_build`), RTL of 68a476f, speed script | 3 min 54 s, 0.6 GB, worst slack 764.9 ps | 132,318 | compile 9 s and 1.4 GB, run 57 s and 0.5 GB, about 1,800 cycles a minute | passed: all 101 output beats and the counters matched, 1,684 cycles, 1 min 10 s for the whole `make gatesim-ldpc` |

The netlist with every reset predates the last changes of mzd_prep,
mzd_sched, mzd_top and the ID register of mzd_csr, so the current RTL has no
gate-level run. The case `smoke_qpsk_small` ran beside the short case from
the same compiled netlist. Its first 20 records matched the model (cycle
1,704), and it was stopped at cycle 1,998 to leave the machine to the short
case. In Icarus the random flow control of the testbench runs slower than in
Verilator. A four-state run of a Yosys word-level netlist of the RTL before
the resets passed `smoke_qpsk_small` in 9,030 cycles, so a whole gate-level
run of that case would take about three hours.

Every control output stayed known from the assertion of reset in the three
detector runs that were simulated and in the decoder run, and every ready and
valid was low in the reset window.

## LDPC Decoder

`mzd_ldpc_top` (file list `rtl/mzd_ldpc.f`) decodes 5G NR code blocks of
both base graphs of 3GPP TS 38.212 with layered offset min-sum. Its ports,
packets and registers are specified in `doc/ldpc_interface.rst`, its code
facts, formats and decoding rules in `doc/ldpc_datapath.rst`.

```
 AXI4-Lite -----------------------------------------> mzd_ldpc_csr (registers, counters, irq)
                                                          | enable, offset, iteration cap
 AXIS in 256 --> mzd_ldpc_ingress --> mzd_ldpc_ratedm --> mzd_ldpc_banks (2 x APP 1R1W, CH)
 (descriptor,     rules, lengths,     k0, walk, HARQ          |      ^
  HARQ, LLRs)     padding, discard    combining, APP init      v      |
                                                         mzd_ldpc_core: edge ROM, scoreboard,
                                                         mod-Z rotators, ZMAX lanes, records
                                                                  |
 AXIS out 256 <-- mzd_ldpc_egress: status and hard bits with CRC, soft LLRs, HARQ buffer
```

The decoder provides the following. Each item names the tests that exercise it.

- Every lifting size up to ZMAX (384 by default), both base graphs, 4 to 46 or 42 layers, 1 to 31 iterations, with `V mod Z` by restoring subtraction and two rotators modulo Z (`unit:ldpc_core`).
- One zero-fill lane shifter, `mzd_ldpc_shift`, is used for the two rotators modulo Z of the core (`mzd_ldpc_rotate`), the lane placement of rate recovery and the gather of the output (`unit:ldpc_core`, `unit:ldpc_ratedm`, `unit:ldpc_egress`).
- One edge per cycle with Z lanes, a column scoreboard, at most three layers open (one accumulating and two finalized records), a C2V record RAM and a Q FIFO in a 1R1W RAM; L of 6 cycles; early termination with no write of the next iteration before the decision and the reads in flight abandoned (`unit:ldpc_core`).
- k0 of every rv without a divider, the buffer walk with wrap at Ncb and filler skip, repetition, HARQ_IN, combining in the order of k with saturation, and APP initialization with punctured columns at 0 and fillers at +511 (`unit:ldpc_ratedm`).
- Status with iterations, PARITY and CRC_OK (CRC24A, CRC24B, CRC16), hard bits, soft LLRs sat8(APP - CH) in the order of e_k, and the HARQ buffer, on a 256-bit stream with TDEST (`unit:ldpc_egress`).
- Two banks passed from rate recovery to the core to the output in input order (`unit:ldpc_decode`).
- Descriptor rules, the three errors of the interface document with a status packet in order, enable, offset, iteration cap, sticky status, interrupt and counters, reset in mid-block, and the header `sw/include/mzd_ldpc_regs.h` (`unit:ldpc_top`).
- Cover points sampled at the ports of `mzd_ldpc_top` by `dv/unit/ldpc_top/tb_ldpc_cover.sv`, listed in `doc/verification.rst` section 7 (`unit:ldpc_top`, `unit:ldpc_accuracy`).
- Register writes that honour WSTRB per byte and ignore address bits 1:0, as the detector's registers do (`unit:ldpc_top`).
- Block errors on BPSK over AWGN within 1.1 times those of a floating-point layered offset min-sum decoder (`dv/model/ldpc_float.py`), for both graphs at a low and a high rate, and 1,200 noisy blocks through the ZMAX 32 build equal to the bit-true model (`unit:ldpc_accuracy`, "LDPC Decoder: Datapath" section 6).
- Random packets at the top level over both base graphs, every lifting set, every rv, Ncb = N and below N, repetition, fillers, HARQ_IN, HARQ_OUT, SOFT_OUT, every CRC type, 1 to 31 iterations and early termination on and off, with the errors of the interface document interleaved, offset and iteration cap changed between packets, and random gaps and back-pressure on both streams (`unit:ldpc_random`).
- The edge table is generated from the standard's tables by `rtl/ldpc/mzd_ldpc_bg_rom_gen.py`, whose cycle model orders the columns of each layer.

The model (`dv/model/ldpc_model.py`) is bit-true and takes its base graphs
and encoder from py3gpp. The case writers check every ROM entry against
those tables and every codeword against the checks of its graph. Every
unit test runs in a ZMAX 32 and a ZMAX 384 build, except the accuracy test,
which runs the ZMAX 32 build only. The table lists what they measured.

| Figure | Condition | Result | Target | Make target |
|---|---|---|---|---|
| Bit-true match of the core | 34 blocks per build: both graphs at the largest Z, every lifting set, m from 4 to its largest, early termination in the first and a later iteration followed back to back by a block of the same graph, 1 and 31 iterations, fillers, full-scale LLRs, offsets 0 to 7 | every APP word, iteration count and PARITY equal | equal on every block | `make test-unit-ldpc_core` |
| Rotators | every lifting size up to 384 (51) and every shift, forward and inverse | 4,479 cases correct | all | `make test-unit-ldpc_core` |
| Zero-fill shifters | the shapes of rate recovery and the output: every 9-bit amount (512) up from 32 lanes to 384 and down from 384 to 32, every 5-bit amount (32) up and down on 32 lanes | every output lane correct | all | `make test-unit-ldpc_core` |
| Cycles per iteration | BG1, Z 384, m 46, 8 iterations | 434.6 | about 500 at L = 8 | `make test-unit-ldpc_core` |
| Cycles per iteration | BG2, Z 384, m 42, 8 iterations | 305.8 | about 350 at L = 8 | `make test-unit-ldpc_core` |
| L, read of a layer's last edge to write of its first | the same blocks | 6 cycles | at most 8 | `make test-unit-ldpc_core` |
| Rate recovery | 31 blocks per build: every rv with Ncb = N and below N, k0 in the filler gap, repetition, HARQ_IN with full-scale values, BG2 Z 7 F 30 Ncb 56 E 32, a single non-filler position | CH and APP words equal | equal | `make test-unit-ldpc_ratedm` |
| Output packets | 20 blocks per build under 30 % back-pressure, every CRC type valid and corrupted, errors | every beat, TDEST and TLAST equal | equal | `make test-unit-ldpc_egress` |
| Decode path | 34 coded blocks per build, mixed options under input gaps and back-pressure, HARQ combining over two to four transmissions of different rv | every output beat equal | equal | `make test-unit-ldpc_decode` |
| Input LLRs per cycle | Z 384, 8 iterations, no early termination, blocks back to back (the last three of five), BG1 m 46 E 66Z and BG2 m 42 E 50Z, without options | 7.23 (3,504 cycles per block) and 7.89 (2,432) | at least 6 | `make test-unit-ldpc_decode` |
| Input LLRs per cycle | the same with HARQ_IN, HARQ_OUT and SOFT_OUT | 6.31 (4,019 cycles per block) and 7.77 (2,471) | at least 6 | `make test-unit-ldpc_decode` |
| Top level | 24 packets per build: every error between good blocks, with its STATUS bit, DISCARDED and interrupt checked as its status leaves, offset and iteration cap changed while the previous payload streams in, and every row of the register table. 66 more in the ZMAX 32 build: CTRL.ENABLE cleared under traffic, a 6,000-cycle output stall with the input busy, both graphs at all 23 lifting sizes up to 32, a reset while a bank fills, decodes and drains, each followed by traffic, and five blocks for cover points (rv 0 from a buffer below N, a clean first iteration, a CRC failure of each type) | every output beat, counter and register equal, no port ready or valid in reset or in the two synchronizer cycles, the first access after each reset served | equal | `make test-unit-ldpc_top` |
| Top level on the macro models | the 90 packets of the ZMAX 32 build, with `MZD_ASAP7_MACROS` defined and the models of `dv/models` | every output beat, counter and register equal | equal | `make test-unit-ldpc_top` |
| Partial writes | every writable register written with the strobe of byte 0 low, then with byte 0 alone | a byte without its strobe keeps its value, a W1C bit without its strobe stays set | see the run below | `make test-unit-ldpc_top` |
| Register port timing | ZMAX 32 build, every request input changed at a falling edge: AW alone then W, responses held then BREADY and RREADY raised, AW, W and AR together, 60 cycles back to back per channel, then 400 random writes and 400 random reads against a register model with responses held at random | no output moved between edges in 2,467 cycles of random traffic or in the steps before, 30 writes and 30 reads back to back, every response equal to the model | no output moves between edges, one access every two cycles per channel ("LDPC Decoder: Interface", section 6.3) | `make test-unit-ldpc_top` |
| Block errors, bit-true / float, BG1 Z 32 m 46 E 2,112 (rate 1/3) | BPSK over AWGN, Es/N0 -3.8 / -3.6 / -3.4 dB, 600 / 1,200 / 4,000 blocks, 8 iterations with early termination, channel LLRs with a gain of 2 and OFFSET 4 | 215/208, 178/181, 155/165 | at most 1.1 x float, at least 100 float errors | `make test-unit-ldpc_accuracy` |
| Block errors, bit-true / float, BG1 Z 32 m 4 E 768 (rate 11/12) | the same at 3.8 / 4.1 / 4.4 dB, 600 / 1,200 / 3,000 blocks | 263/266, 224/230, 168/158 | the same | `make test-unit-ldpc_accuracy` |
| Block errors, bit-true / float, BG2 Z 32 m 42 E 1,600 (rate 1/5) | the same at -6.3 / -6.0 / -5.7 dB, 600 / 1,200 / 4,000 blocks | 253/241, 206/210, 217/200 | the same | `make test-unit-ldpc_accuracy` |
| Block errors, bit-true / float, BG2 Z 32 m 4 E 384 (rate 5/6) | the same at 2.5 / 2.9 / 3.3 dB, 600 / 1,200 / 5,000 blocks | 228/230, 165/161, 167/161 | the same | `make test-unit-ldpc_accuracy` |
| Block errors of the RTL, float / bit-true / RTL | ZMAX 32 build, the first 300 blocks of each middle point above (BG1 low, BG1 high, BG2 low, BG2 high), back to back | 40/37/37, 53/52/52, 46/45/45, 34/34/34, every status and hard-bit beat equal to the bit-true model | RTL equal to the bit-true model | `make test-unit-ldpc_accuracy` |
| Block errors, bit-true / float, channel LLRs at natural scale | the same blocks with a gain of 1 and OFFSET 2, the twelve points in the order above | 214/208, 211/181, 185/165, 265/266, 235/230, 157/158, 272/241, 228/210, 234/200, 234/230, 164/161, 170/161 | none, printed and not checked | `make ldpc-accuracy-gain1` |
| Random top level | 200 packets per seed: seeds 21 and 22 in the ZMAX 32 build at Z 16 and below, seed 23 in the ZMAX 384 build with 4 packets above Z 32, about a fifth malformed or lost behind a missing TLAST, every descriptor rule broken, output stalls of up to 4,000 cycles, CTRL.ENABLE cleared before about 3 % of the descriptors | every output beat (TDATA, TDEST, TLAST), the counters, STATUS and the interrupt equal, no assertion failed | equal, no assertion | `make test-unit-ldpc_random` |
| Input LLRs per cycle at the input port | Z 384, 8 iterations, no early termination, seven blocks back to back from an idle decoder, descriptor of the fourth to that of the seventh, BG1 m 46 E 66Z and BG2 m 42 E 50Z, without options | 7.29 (3,477 cycles per block, 434.6 per iteration) and 7.85 (2,446, 305.8) | at least 6 | `make test-unit-ldpc_random` |
| Input LLRs per cycle at the input port | the same with HARQ_IN, HARQ_OUT and SOFT_OUT | 7.29 (3,477, 434.6) and 7.73 (2,483, 310.4) | at least 6 | `make test-unit-ldpc_random` |

The accuracy test decodes every block in both model decoders and, for
the RTL blocks and a sample of the others, in the per-block model, as
described in "LDPC Decoder: Datapath" section 6. Under `make test
COVERAGE=1` it took 3 min 48 s with two jobs on six cores that other builds shared:
132 s for the instrumented build, 38 s for the twelve model points, about
40 s for the RTL blocks in the per-block model and 18 s of simulation. The
model points alone took 38 to 119 s on the shared machine, so
all twelve run in `make test` and no separate target is needed. The
Verilator build uses `-O1`, because at `-O0` it builds in 24 s but
simulates for 213 s. The time of all the decoder's tests together on eight
cores was not measured.

The input rate of `unit:ldpc_decode` is measured on `mzd_ldpc_decode`, below
the input port, from the descriptor of the third block of a group to that of
the fifth. With every option, BG1 is bound there by the output and refill of
the free bank (1,618 output and 1,584 input beats) rather than by decoding.
`unit:ldpc_random` measures at the input port of `mzd_ldpc_top`, with the
input at full rate and the output always ready. The interval from the third
to the fourth descriptor of BG1 with every option is 5,221 cycles, and the
later intervals settle at 3,477 cycles, as without options.

The random test runs each build to its end with the design's assertions
counted rather than fatal, and fails if a run printed a FAIL line or an
assertion failed. Its case writer checks every CRC it attaches against the
model's CRC. On the shared machine under load, the whole target took 279 s,
about 230 s of it for the ZMAX 384 build at -O1. The two ZMAX 32 runs took
6.4 s and 7.6 s (117,512 and 140,525 cycles), the ZMAX 384 run 20.1 s
(115,969 cycles) and the throughput run 15.2 s (91,483 cycles). The shared AXI4-Stream models of `dv/tb` serve
the detector's credit ports, so the test drives the input through
`mzd_axis_src_bfm` with credits ignored, takes TREADY from
`mzd_axis_sink_bfm`, and compares the output beats with a monitor of its own.

### Synthesis

`make synth SYNTH_TOP=mzd_ldpc_top` synthesizes the default build (ZMAX 384)
in three flat parts, in the way the detector is split (see Synthesis). The
check-node lanes are identical, so `mzd_ldpc_cnu` is synthesized once and
counted 384 times. The core is synthesized with its lanes as black boxes, and
the top with the core as a black box, which leaves in the top part the
ingress, rate recovery, banks, output and registers.
`make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"` synthesizes the
ZMAX 32 build whole, with its hierarchy kept, through `syn/mzd_ldpc_build.sv`,
which takes ZMAX as an integer. Every part is timed alone at the slow corner
at 320 MHz before placement, with the macro nets split into buffer trees as
described under Synthesis, and the sum of the parts is written to
`build/synth_mzd_ldpc_top/total.rpt`.

The table lists the parts and the whole ZMAX 32 build. Each row was printed
by the command in its last column, on the RTL of the commit given.

| Part | Cells | Area (um2) | Worst slack (ps) | Worst path | RAM macros | Peak memory (GB) | Run time | RTL | Command |
|---|---|---|---|---|---|---|---|---|---|
| `mzd_ldpc_cnu`, one lane, counted 384 times | 548,736 (1,429 per lane) | 69,144.2 | 169.5 | input `wr_slot_i` to output `app_o` | 0 | 0.4 | 14 s | 542262e | `make synth SYNTH_TOP=mzd_ldpc_top` |
| `mzd_ldpc_core`, lanes as black boxes | 304,190 | 121,356.7 | 1,228.6 | register `s1_valid_q` to a lane's `old_load_i` | 146 | 1.7 | 16 min 12 s | 542262e | `make synth SYNTH_TOP=mzd_ldpc_top` |
| `mzd_ldpc_top`, core as a black box | 252,483 | 93,900.8 | 702.0 | register `desc_q` of rate recovery to output `axis_in_rsp_o` | 216 | 2.9 | 20 min 21 s | 542262e | `make synth SYNTH_TOP=mzd_ldpc_top` |
| Decoder, ZMAX 384, sum of the parts | 1,105,409 | 284,401.7 | 169.5 | | 362 | | | | `make synth SYNTH_TOP=mzd_ldpc_top` |
| `mzd_ldpc_build`, ZMAX 32, whole | 135,151 | 30,175.8 | 747.4 | register `pos_q` of the rate recovery walk to output `axis_in_rsp_o` | 31 | 0.6 (Yosys log) | 4 min 25 s | 542262e | `make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"` |
| `mzd_ldpc_build`, ZMAX 32, whole | 132,318 | 29,837.1 | 764.9 | register `pos_q` of the rate recovery walk to output `axis_in_rsp_o` | 31 | 0.6 (Yosys log) | 3 min 54 s | 68a476f | `make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"` |
| `mzd_ldpc_build`, ZMAX 32, whole | 132,886 | 29,901.6 | 675.6 | register `gap_start_o` of the k0 unit of rate recovery to output `axis_in_rsp_o` | 0.6 (Yosys log) | 7 min 3 s | bedc3cc | `make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"` |

All parts and the ZMAX 32 build meet timing. The worst path of the lane part
runs from its `wr_slot_i` input to its `app_o` output, so it carries both port
budgets. Inside the core, the same logic runs from the write-back registers to
the APP register of the inverse rotation. The worst paths of the core and top
parts end at a black box or a port, where a part boundary charges the budget.
Their worst register-to-register paths have 1,231.8 ps (core) and
1,304.9 ps (top).

Two paths were changed for timing. The CRC of the output folded 256 hard bits
a cycle through the serial steps of the register, which synthesis mapped into
a chain of about 70 XOR gates. `mzd_ldpc_crc` now forms each remainder bit as
one XOR of a constant mask over the remainder and the chunk, computed at
elaboration, and keeps the one-cycle update, so no latency changed. The ports
of `mzd_ldpc_top` were gated by the synchronized reset, whose net reaches
every flip-flop and is not buffered before layout. They are now gated by a
flop of their own, one cycle after the reset is released (see
`doc/ldpc_interface.rst`, section 7). `V mod Z` in `mzd_ldpc_seq` met timing
as it was and was left alone. The table gives the slack of each path in the
ZMAX 32 build, before the two changes (commit 122788c) and after them.

| Path | Before (ps) | After (ps) | Make target |
|---|---|---|---|
| CRC, `pack_q` to the remainder register | -1,650.2 | 2,374.5 | `make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"` |
| Reset synchronizer to the AXI4-Lite ports | -745.2 | 1,014.0 | the same |
| `V mod Z`, fetch register to the edge register of `mzd_ldpc_seq` | 1,121.4 | unchanged | the same |

In the core part before the macro nets were split, the read enable of the Q
word RAM, one inverter driving 92 macro pins, left the part 1,212.3 ps short.
The split adds 224 buffers on 20 nets in the core part and 364 buffers on 50
nets in the top part, and none in the ZMAX 32 build.

The flow's memory list (`mem.json`) of every part and of the ZMAX 32 build
holds no array over 4,096 bits apart from the edge table of
`mzd_ldpc_bg_rom`, which Yosys reads as 1,024 words of 76 bits. It is a
constant table and maps to logic, so `syn/config.mk` raises
`SYNTH_MEMORY_MAX_BITS` to 81,920.

## Detection-Decoding Loop

`make test-system-loop` builds the default detector and the default LDPC
decoder (ZMAX 384) in one testbench (`dv/system`) and passes 80 code blocks
through them twice. Pass 1 detects and decodes, and pass 2 detects again
with the decoder's soft LLRs as priors and the saved order, then decodes.
The glue between the blocks (bit selection and interleaving of 3GPP TS
38.212, section 5.4.2.2, the mapping onto 64-QAM vectors of 4 layers and
the way back) and the set-up are specified in `doc/system.rst`. The channel
is 4x4 i.i.d. Rayleigh at 14 dB, and the code is BG2 with Z 32, K' 304 and
E 480. The table lists the figures that the test printed.

| Figure | Condition | Result | Target | Make target |
|---|---|---|---|---|
| Block errors of the composed models, pass 1 / pass 2 | 80 blocks, detector model, glue and bit-true decoder model | 43 / 21 | fewer in pass 2 | `make test-system-loop` |
| Bit errors of the composed models, pass 1 / pass 2 | the same, 24,320 bits | 1,406 / 1,061 | none, printed | `make test-system-loop` |
| Block errors of the RTL, pass 1 / pass 2 | the same blocks through mzd_top and mzd_ldpc_top | 43 / 22 | fewer in pass 2, pass 2 at most 1.1 x models + 1 block (24) | `make test-system-loop` |
| Bit errors of the RTL, pass 1 / pass 2 | the same | 1,403 / 1,076 | pass 2 at most 1.1 x models + K' (1,471) | `make test-system-loop` |
| Decoder output equal to the decoder model on the RTL detector's LLRs | both passes, every status, hard-bit and soft beat | 160 of 160 blocks | every block | `make test-system-loop` |
| Hard-decision bit errors of the detector, block / model on the same inputs | pass 1 / pass 2, 38,400 bits each | 3,519 / 3,524 and 2,050 / 2,036 | at most 1.1 x model | `make test-system-loop` |
| LLR sign agreement where the model's magnitude exceeds 1 | the same | 100 % of 33,409 and 35,981 bits | 99.5 % | `make test-system-loop` |
| Run time of the whole test, build included | two cores (`taskset`, `JOBS=2`), machine shared | 5 min 13 s (503 s of processor time) with 1.6 cores used, 7 min 53 s (515 s) with 1.1 | about 6 min, the guide for this test | `make test-system-loop` |

## Release 1.0

Release 1.0 is the block that this README and `doc/` describe: the default
build (8 cells, NR_MAX 16, K_MAX 16, 2 engines), the build corners 1/4/4/1
and 8/16/32/4, the register header `sw/include/mzd_regs.h` and the
testbenches, proofs and mutants that `.ci/run` runs. The ID register reads
0x4D5A_0100 (MAJOR 1, MINOR 0). Every measured target under Measured Results
is met.

The table lists each target that 1.0 misses or does not show, with its best
figure.

| Target | Best figure in 1.0 | Make target |
|---|---|---|
| The design closes on ASAP7 at 320 MHz on one clock (requirement 4) | Default build not laid out. `make synth` in parts: 3,549,340 cells, worst slack 497.4 ps before placement. Closed at both corners on the current SDC: mzd_csr, mzd_sched and mzd_ingress at full size, mzd_llr in its reduced build (1 cell, K_MAX 4, 1 engine), and the blocks mzd_order_rank, mzd_prep_recip, mzd_chol_rsqrt_build and mzd_tree_lanes at level 0 | `make synth`, `make pnr` |
| The worked example of the reference document reproduced from its printed H and y | The printed MMSE outputs and the order 3, 1, 2, 4 are reproduced only with two signs of the printed inputs inverted, and `unit:order/run-printed` fails | `make test-unit-order` |
| Gate-level simulation of the released RTL | Not run on the 1.0 RTL. The last netlist of the `1_4_4_1` build, from earlier RTL, passed `smoke_qpsk_short` (28 records) | `make gatesim` |
| `.ci/run` within half an hour | 3,118 s (52 min) on six cores, all stages passed; two cores not measured on this tree (6,700 s, 112 min, on the tree before) | `.ci/run` |

## Known Issues

Each line is a missed target, a failing test kept in the suite, a feature not
yet built or a weakness that a test or a reading found.

- The LDPC decoder is synthesized and timed only before placement, in parts at ZMAX 384 and whole at ZMAX 32 (LDPC Decoder, Synthesis), and is not laid out. Its RAMs are tiled into 362 macros at ZMAX 384, and their shared address and enable nets meet timing only through the buffer trees that `syn/timing.tcl` adds before timing and layout would build. Its macro tiling is simulated on the models of `dv/models` at ZMAX 32 in `make test` and at ZMAX 384 only by `run-macros-384` of `dv/unit/ldpc_top/unit.mk`. The only gate-level run of the decoder is `make gatesim-ldpc`, four packets on the ZMAX 32 netlist (1,684 cycles). Length errors, the disable under traffic, the mid-block resets, the long output stall, partial register writes and the ZMAX 384 build have not been simulated at gate level, and the testbench was not checked against a netlist with a planted fault.
- The formal proofs of the LDPC decoder (`doc/verification.rst` section 6) run at ZMAX 4. The banks and the output stream are proved without a bound, but the core is proved only to a depth of 23 cycles (27 on graphs of 3-edge layers, which reaches the second iteration), with its sequencer, lanes and RAMs replaced by models with free data, and its progress only for base graph 2 with 4 layers and 1 iteration. The edge table, the lane arithmetic, rate recovery, the CRC and the input stream are not proved.
- Mutant m57 of `mzd_ldpc_core` survives and is waived (`dv/mutants/waivers.tsv`). It leaves `continue_q` set after the first write of an iteration, so a write of iteration i + 2 could leave before the decision on i + 1. That needs the first edge of layer 0 finalized within a cycle of the last write of the stopping iteration. No block of `unit:ldpc_core` reaches that timing, including eight blocks of four layers that stop in iterations 3 to 7, and the core proofs end before a third iteration, so neither a test nor a proof shows whether the standard's tables can reach it.
- `unit:ldpc_random` does not instantiate the cover module `tb_ldpc_cover.sv`, so its packets add nothing to the decoder's cover points, which `unit:ldpc_top` and `unit:ldpc_accuracy` hit.
- The synthesis rows of the decoder at ZMAX 384 were run before the record slot check of `mzd_ldpc_core`, the k0 start condition, the lane register width of `mzd_ldpc_egress` and the register readies of `mzd_ldpc_csr`, and were not run again.
- The mid-block resets, the long output stall, the disable under traffic and the list of every lifting size up to 32 run in the ZMAX 32 build of `unit:ldpc_top` only. The ZMAX 384 build runs the 24 packets of errors and register changes.
- The LDPC decoder takes a stored HARQ value of -128 as -127, and its CRC_OK is 0 for a block without a CRC type.
- The LDPC accuracy target is met only with channel LLRs scaled by 2 before the 8-bit input format (OFFSET 4). At their natural scale (`make ldpc-accuracy-gain1`, OFFSET 2) the bit-true model has 1.166, 1.121, 1.129 and 1.170 times the floating-point block errors at four of the six low-rate points. A floating-point decoder fed with the same quantized LLRs makes as many errors as the bit-true model, so the loss comes from the input step of 1/4 LLR and not from the widths inside the decoder. The gain that a source of LLRs, such as the detector, must apply is not specified in `doc/ldpc_interface.rst`.
- The LDPC accuracy ratios rest on 155 to 272 block errors per point, so their statistical spread is a few percent. The largest, 1.085 at BG2 rate 1/5 and -5.7 dB, is close to the 1.1 limit, and other seeds could put a point above it.
- The LDPC accuracy test runs the RTL on 300 blocks of each middle point, not on the whole point, because every RTL block is also decoded by the per-block model, at about 0.1 s per block. Those blocks have no input gaps, no output back-pressure, no fillers, no CRC and one rv.
- The model and the testbenches of the LDPC decoder were written from `doc/ldpc_datapath.rst` and `doc/ldpc_interface.rst` together with its RTL, not independently of it. The expectations of `unit:ldpc_random` and of the model's packet functions were written later from the documents and the ports of `mzd_ldpc_top`. The base graphs, the encoder and the CRCs of the stimulus come from py3gpp, so the ROM and the CRC check are checked against code that shares nothing with them.
- With 384 lanes the coverage build of an LDPC test takes longer than a quarter of an hour, so the LDPC coverage data comes from the ZMAX 32 builds only, and the ZMAX 384 builds run without instrumentation.

- The loop test (`make test-system-loop`) was timed only on the shared machine, where it took 5 min 13 s with 1.6 of its two cores used and 7 min 53 s with 1.1, about 510 s of processor time each. The second run misses the aim of about six minutes on two cores, and `make test` grows by this time. The ZMAX 32 decoder (`make test-system-loop ZMAX=32`) gives the same figures in 3 min 48 s (303 s). Under `COVERAGE=1` the loop test instruments the detector only, because the instrumented ZMAX 384 decoder takes over a quarter of an hour to build, and it took 9 min 21 s (642 s) with 1.1 cores used.
- The loop test's limit on pass 2 of the RTL (1.1 times the models' errors plus one block) carries the detector's own targets over to decoded errors, but it is not derived exactly: near the decoding threshold a small rise of the detector's errors can move more than one block. It runs one SNR, one code and one extra pass, with both streams at full rate and no HARQ combining.
- The loop maps the interleaved bits onto the detector's own 64-QAM labels, not those of 3GPP TS 38.211, section 5.1.5, so it shows the loop of the two blocks, not a standard-conformant uplink chain.
- The worked example of the reference document ("Iterative Reconfigurable Tree Search Detection of MIMO Systems", section 4, example 1) does not reproduce its own MMSE outputs from H and y as printed. Inverting the signs of Re H(3,1) and Re y(4) reproduces all four outputs and the order 3, 1, 2, 4, which `unit:order` and `top:worked_example` check. The case with the printed figures, `unit:order/run-printed`, fails and is listed in `dv/known_failures.txt`.
- The K = 32 throughput cases run only in the 8/16/32/4 corner build, under `corner:8_16_32_4/throughput_k32` of `make test`. In that build one cell cannot keep four engines busy. With tiles of 256 the idle monitor puts 6,590 of 7,472 idle engine cycles under output or retirement back-pressure (the cell's job FIFO or output ring). With tiles of 32 it puts 2,902 of 6,158 under a context still in prep and 2,737 under back-pressure. A single cell therefore reaches 0.2084 and 0.1983 vectors/cycle at K 32 against 0.25 for four busy engines. The K = 32 target of 0.125 is met, and a busy engine takes a vector every 16 cycles.
- The synthesis total of `make synth` rests on part boundaries. A path that crosses one is timed in two halves against 30 % of the period each, so the total says nothing of how the parts would close as one netlist, and no part was laid out at full size. A wire that runs through a part from one black box to another, or to a port, is charged both budgets and shows 1,250 ps of slack with no logic on it.
- The design is large. The K-best tree is 1,009,921 cells per engine in `make synth`, against about 1.4 million before its stages were reduced. In a level stage the metric lanes, the batch sort, the merge loop and the coefficient rows carried for later levels are the largest parts, at 17,000 to 31,000 cells each in the first stage. The merge loop keeps its single layer of 136 compares, because a merge network of fewer cells needs more than one compare layer inside the one-cycle loop. The sort network kept in the stage costs 6 % more cells than the sort it replaced.
- mzd_llr meets timing alone by 557.6 ps before placement (`make synth SYNTH_TOP=mzd_llr`). The worst path runs from the record FIFO of one engine through the urgent flags, the drain's record selection and the buffer arbitration into the record FIFO count of the same engine. Only its reduced build (1 cell, K_MAX 4, 1 engine) is laid out, and it closes with 868.4 ps of setup slack at WC, so the margin of the default unit after placement is not known.
- The drain of mzd_llr takes the scheduler's flush pulse unregistered, only to cancel a record that it selected in the cycle of the scheduler's check, and registered one cycle later for everything else. This relies on the pulse following the check by exactly one cycle. A register added on that path would let a record be cut again, which the assertions `a_flush_idle` of mzd_llr and `a_port_record` of mzd_llr_drain would report in simulation.
- A turn waits for its contexts in prep, so a cell bound by prep sets the pace of every backlogged cell: in `top:prep_bound_cell` cells 0 to 2 run at 0.0201 vectors/cycle beside cell 3 on tiles of 1 to 4 vectors, against 0.2500 without it, and the engines lose 303,212 cycles to prep waits. The requirements ask for the weighted shares of backlogged cells and set their 2 % cost limit only for a stalled output or a faulting job ("Input and Scheduling", section 2.8, review R18).
- A cell that waits 2,560 cycles for its first turn after an idle spell gets one job ahead of the round, outside its deficit, so the windows of 8,192 records that contain it can hold one job more or less of that cell. The fairness tests of `make test` meet the limit in every window. The start latency bound of "Input and Scheduling" 2.9 meets the 4,096-cycle target only at the reset weights (4,220 cycles with every weight at 4).
- The readies AWREADY, WREADY and ARREADY of mzd_csr are low while the response of their channel is valid, including the cycle in which it transfers, so each channel of the detector's register port takes one access every three cycles with its responses taken at once. The readies of mzd_ldpc_csr are low while a response is held, and a write address or data beat that arrives alone is held, so its port takes one access every two cycles per channel.
- The formal proofs of `doc/verification.rst` run at two or three cells. The whole-unit scheduler proof stays bounded at 17 and 20 cycles; its commit, context and slot properties are proved without a bound on the scheduler's parts (retire, stream, slots and the links between them), whose assumptions on one another form a circle that is argued in the document and not checked by a tool. The drain proof shows that no record is skipped, repeated or cut, but not that every committed record is sent in the end. The harnesses read internal signals (section 5 of the document), so renaming one breaks them.
- The progress bound of the scheduler (section 3.3 of `doc/verification.rst`) leaves out the cycles in which no engine can take the next job or a job or read handshake is pending, and the cycles of jobs of other cells ahead of the round with the restart of the turns they cut, because cells that go idle and start again can repeat such jobs while the engines hold the issue. It counts every other cycle. It assumes a prep model that takes the tile of a waiting turn within 3 cycles and finishes it within 6, so the waits of a turn for prep are bounded by that model, not by mzd_prep. It is proved at two cells with weights fixed for the run. The three-cell tasks `progress/prove_c3` and `progress/prove_c3_e2` reach the 900 s limit of `make formal` undecided and are listed in `dv/known_failures.txt`; without the limit they were proved in 3,931 s and 4,551 s. A cell whose own context is in prep is not eligible, so the bound says nothing about how long prep takes to reach the first tile of that cell.
- The 112-beat output rings of cells 2 and 3 in the stall-cost part of `top:fairness` hold 56 records, fewer than two 32-vector jobs, so such a cell can find the records of its previous job still reserved, keep its deficit and lose a turn. The longer input of that part keeps every cell backlogged past the rate window, so the rate figures no longer show this, but the ring sizing of `doc/scheduling.rst` section 2.8 (one turn's records) does not keep every turn whole.
- Almost no 256-QAM vector clears the ordering margin of the stimulus writer, so the 256-QAM tiles of the top-level cases use REUSE_ORDER, except in `top:order_256qam`. That test accepts any order within the ordering tolerance. The block returned the model's stable order for all 273 vectors, including the 107 with more than one allowed order, so a record carrying another allowed order has not been seen at the top level.
- Jobs of about five vectors or fewer leave bubbles in an engine, because a context stream takes about 50 cycles and an order slot frees 20 cycles after its last vector. Such jobs still occur at the end of tiles whose count is not a multiple of 32, under an output ring of fewer than 32 records, and when a stalled cell with no release pending issues the vectors it has.
- `.ci/run` took 52 min on six cores on this tree (see Continuous Integration Time), over the half hour aimed at for six or more. Two cores were not measured on this tree; the tree before took 112 min there, over the 100 minutes aimed at and within the 180 minutes that CI allows, and this tree adds about 80 s of job time in new tests, while `unit:sched/run-fairness-mixed` and `top:fairness_paced_mixed_prep` now finish as passes. The formal stage waits 900 s for each of the two undecided three-cell progress proofs. The LDPC decoder's tests, proofs and mutants take more than the 10 minutes aimed at for them, most of it `system:loop`, `unit:ldpc_accuracy` and `unit:ldpc_random`.
- No test sends whole packets against the credit count of mzd_ingress while the ring fills. `sched_job_size` of `make test-unit-sched` takes the input stall flag from its own model, and the ingress and top-level sources send beats on credit, so the ingress stall flag of a nearly full ring is checked only with no room left (review R2).
- No run measures the block's rate at K = 32 with 256-QAM. `make test-unit-tree` (`rate_k32_256qam`) checks the tree interval of 32 cycles per vector for that case, taking its limit from the RTL's own interval function, and the corner test of K = 32 runs 64-QAM only (review R12).
- The reciprocal steps of `mzd_prep_solve` read the result of `mzd_prep_recip` a fixed number of cycles after they start it, with no handshake and no assertion on that latency, so a change of the reciprocal's pipeline depth would corrupt the MMSE matrix without a direct error. `make test-unit-prep` would show it as an accuracy failure.
- The base rate of `make test-top-isolation_pivot` (three cells at 16-QAM with a healthy fourth) is 0.1893 vectors/cycle, below the 0.25 of two busy engines. Both runs of the test move together, so the cost stays near 0 %, and the idle engine cycles were not investigated.
- No exclusion is listed, so the coverage misses include lines that may be unreachable by design, such as default items of full case statements. The misses are written to `build/cov/coverage/misses.txt`.
- The LDPC decoder misses 18 line points and 5 branch points in `make coverage` (last whole `.ci/run`). Six are default items of full case statements (the state machines of mzd_ldpc_banks, mzd_ldpc_core, mzd_ldpc_egress, mzd_ldpc_ingress and mzd_ldpc_ratedm, and the register write decode of mzd_ldpc_csr). Ten are case items and if branches that leave a function through `return` (the numerator of mzd_ldpc_k0, `sat_app` of mzd_ldpc_cnu and the lifting size check of mzd_ldpc_ingress), which Verilator 5.052 counts as 0 even when they run, as a small example built with `--coverage-line` showed. The other seven are the update matrix function of mzd_ldpc_crc, which runs only at elaboration to form the constant XOR masks. More than two thirds of the LDPC line points belong to the edge table ROM (`mzd_ldpc_bg_rom`), and all of those are hit.
- `dv/unit/ldpc_top/tb_ldpc_cover.sv` takes ITER_CAP from the register writes on the AXI4-Lite port at their write response, so a descriptor taken between a register update and its response would be scored against the old value. `unit:ldpc_top` changes ITER_CAP only while no descriptor is offered, and `unit:ldpc_accuracy` leaves it at its reset value.
- The K-best stages start at most ceil(K_MAX / 8) parents per cycle, so QPSK and 16-QAM use fewer than 16 lanes per cycle. The interval of 8 cycles is still met.
- The rule that a cell's output ring changes only while the cell is disabled is checked in simulation by the assertion `a_ring_stable` of mzd_llr, and the CSR refuses ring writes to a cell that is not disabled. No formal proof of the rule exists.
- The error of the MMSE matrix grows with the condition number of the tile (about 6e-6 times the condition number, relative).
- An engine read port delivers the first beat of a request five cycles after an idle port accepts it. While an engine takes a beat in every cycle, each cycle in which one of its reads loses its bank to an input write or to another read port costs that engine one cycle, because writes always win their bank.
- The top-level testbench and the assertion `a_quiet_in_reset` of mzd_top check the reset window from the second clock edge of a reset that starts at time zero, because the simulator applies an asynchronous reset that starts at time zero only at the first edge.
- The LLR unit test takes about 100 seconds per K_MAX build, over the 60-second guide.
- mzd_chol (372,361 cells, 47,750 um2 in the flat `make synth` part) is about the size of the generated design it replaced (357,156 cells and 46,335 um2, hierarchical). Its schedule functions in `mzd_chol_pkg.sv` give the live range of each record entry by repeating where the column, substitution and output stages read the record. Elaboration checks next to every read and write-back hold the stages to these ranges (section 5.2 of `doc/datapath.rst`), but a read that `record_live` leaves out goes unnoticed while another read of the same entry keeps the range open, and the Verilator simulation builds only warn when a check fails.
- mzd_chol uses 45 multipliers where the design review budgets about 40. Every column stage owns its lanes, so the stages of the last columns leave most of their phases idle.
- The default build is not laid out, because at over three million cells it cannot be laid out on a machine of 24 GB, so requirement 4 (closure on ASAP7 at 320 MHz) is shown only by `make synth` in parts (worst slack 497.4 ps before placement) and by the layouts of single units and blocks. mzd_sched, mzd_ingress and mzd_csr close at full size, mzd_llr closes in its reduced build, and mzd_order_rank, mzd_prep_recip, mzd_chol_rsqrt_build and mzd_tree_lanes at level 0 close as blocks (see Layout). mzd_prep, mzd_order, mzd_chol and mzd_tree are laid out only as these blocks. The detailed routing of mzd_sched and mzd_ingress peaks at 23.7 and 22.5 GB, so each needs the machine nearly to itself, and a first call of the mzd_sched layout was stopped for lack of memory while small proofs and simulations ran beside it.
- `make gatesim` runs the short case `smoke_qpsk_short` (28 records). The 110-record case `smoke_qpsk_small` has not run to its end on a netlist with the resets: it matched its first 20 records and was stopped at cycle 1,998, and a whole run would take about three hours at the measured speed. The area-script netlist of the build cannot be compiled by Icarus in this machine's 23 GB. The resets of `mzd_prep_solve`, `mzd_sched_slots` and `mzd_order` guard against a hazard that was found by reading and not seen in a simulation.
- `dv/tb/tb_cover.sv` samples some cover points through hierarchical references to internal RTL signals, so renaming one of them breaks the testbench build.
- mzd_chol's column stages and its substitution stage repeat the same operand selection and scale lane pattern. They were not merged.
- A flush completes only after the cell's init message has been taken on the credit port, so a sender that holds ready low keeps the cell FLUSHING for as long as it does. No time-out ends such a flush.
