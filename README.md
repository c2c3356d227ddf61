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

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file list `rtl/mzd.f`, lint waivers `rtl/lint.vlt` |
| `dv/` | NumPy model (`dv/model`), top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), mutants (`dv/mutants`), fixtures (`dv/tests/fixtures`) |
| `doc/` | `interface.rst` (ports, formats, registers), `datapath.rst` (algorithm, widths, tolerances), `scheduling.rst` (ingress and scheduler), `design_review.rst` |
| `syn/` | OpenROAD flow configuration, SDC and timing script for ASAP7 |
| `sw/include/mzd_regs.h` | register header for software |

## Use

The tools are Verilator 5.052, slang, Yosys with read_slang, Python 3 with
NumPy, and for synthesis the OpenROAD flow with its ASAP7 platform in
`$FLOW_HOME`.

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build |
| `make test` | every unit testbench and the top-level tests, then the tally |
| `make elab` | Yosys reads the whole design and checks for latches, loops and driver faults |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` against their tests |
| `make synth` | ASAP7 synthesis and slow-corner timing at 320 MHz |

The test command of continuous integration is `make test`, called from
`.ci/run` with `make lint`, `make elab` and `make mutants`.

## Known Issues
