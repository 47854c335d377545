# Humpback-BP

Humpback-BP is a shared real-time belief-propagation decoder for CSS quantum
LDPC codes of up to 288 data qubits, written in Verilog-2005 for the digital
core of a control ASIC (IHP SG13G2, one 80 MHz clock). Four iterative engines
serve sixteen syndrome streams (eight code blocks, X and Z bases). Each stream
is decoded in sliding windows of 8 syndrome rounds that commit 4 rounds and
carry the measurement flips of the last committed round into the next window.

```
 syndromes        +--------+   +---------------+   +--------+   +--------+       corrections
 AXI4-S 64b ----->| hb_ing |-->| syndrome SRAM |-->| hb_ctx |-->| hb_eng |x4 -->| hb_cmt |--> AXI4-S 64b
 (TDEST=stream)   +--------+   +---------------+   +--------+   +--------+       +--------+    (TDEST=stream)
                      | window ready                  ^  ^         | ticks, done      | carry, ring release
                      v                               |  |         v                  v
                  +----------+   dispatch             |  |     +----------+      +---------+
                  | hb_sched |------------------------+  +-----| hb_ctab  |<-----| hb_csr  |<-- AXI4-Lite 32b
                  +----------+                               +----------+      +---------+--> irq
```

Each engine (`hb_eng`) holds 48 check-node units (`hb_cnu`), 96 variable-node
units (`hb_vnu`), a banked edge memory with its routing networks (`hb_emem`)
and a leg sequencer (`hb_relay`) that checks every decision pass against the
syndrome and applies the stop rules.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, packet and frame formats, registers, errors, reset, requests that meet |
| `doc/architecture.rst` | number formats, engine numbering, arithmetic, legs and stop rules, shared units |
| `doc/design_review.rst` | cases that broke the plan, their fixes and the tests that cover them |
| `doc/test_plan.rst` | testbenches, tests, cover points and planned tests |
| `sw/hb_regs.h` | C register header, generated from `rtl/include/hb_regs.vh` by `sw/gen_regs_h.py` |

## Features

Built and tested:

- One engine per window at full size (288 qubits, 144 checks per basis, 8 rounds):
  min-sum check nodes with offset and the tabled Gaussian-log correction,
  variable nodes with the memory term, legs with hashed memory strengths,
  up to 4 kept solutions, the iteration cap, erasures, pinned and padding
  variables, and unused ports for qubits of degree 2.
- Four engines shared by sixteen streams with earliest-deadline dispatch.
- Syndrome ingest with detection events, missing rounds (gaps of 1 to 4),
  loss of synchronization, ring-full and packet checks, window assembly and
  the boundary carry.
- Code tables with four double-buffered classes, binary32 priors converted on
  chip, the commit check and the reference masks.
- Commit with frames in window order, output backpressure and the carry.
- Registers, counters, error log and interrupt over AXI4-Lite, and a C header.
- Stream and epoch tags checked on every shared-memory access.

Specified but not built yet (see the known issues): deficit-weighted round
robin, preemption with context save and resume, truncation at the deadline,
latest-start dispatch, and the long performance runs.

## Running the checks

The flow needs Verilator 5, Yosys with `read_slang`, slang, Python 3 with
NumPy, and galois 0.4.11 (`pip install galois==0.4.11`).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/hb_top.f` and `rtl/hb_eng.f` |
| `make test` | model self-tests, the engine testbench and the top-level testbench on every scenario in `dv/tests/cases` |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make synth` | OpenROAD flow for IHP SG13G2, not run by CI: synthesizes one engine and the shared part apart, times both at 80 MHz at both corners, places `hb_cnu` alone, and prints cells, area and slack per block (needs `FLOW_HOME` and `PDK_ROOT`, work folder `SYN_WORK`) |
| `bash .ci/run` | installs what it needs and runs `make lint test elab` |

CI runs `bash .ci/run`. Build output goes to `build/`.

## Measured results

All figures below were measured by `make test` on the scenarios in
`dv/tests/cases`.

| Quantity | Target | Measured |
|---|---|---|
| cycles per full-size iteration (`engine_iteration_time`, `top_iteration_time`) | at most 72 | 70 |
| cycles from start to done of a 200-iteration window with legs of 8 (`eng_budget_cap200`) | at most 15,514 (the window budget less the load) | 15,102 |
| engine cases bit-exact against the model (results, committed words, edge and marginal snapshots) | all | 57 of 57 |
| top-level runs matching the model frame by frame and in every register read and error-log entry, each converged frame also checked over GF(2) (18 scenario files, two of them run again with a reset in mid-traffic) | all | 20 of 20 |

The deadline, fairness and accuracy targets need the long runs of `make perf`,
which do not exist yet, so they have not been measured.

The figures below were measured by `make synth` and are reproduced with
`make synth SYN_WORK=<folder>` (with `FLOW_HOME` and `PDK_ROOT` set). We do
not synthesize `hb_top` flat. One engine is synthesized on its own, and the
shared part is synthesized with a flop stub in place of each engine, whose
cells are left out of its figure. The `hb_top` row is four engines plus the
shared part. Blocks are timed with an ideal clock after `repair_design` has
built the fanout trees and before placement, so there are no wire
parasitics, and only data pins are timed because resets are not buffered
yet. Both checks are made at the slow corner (1.08 V, 125 C) and at the fast
corner (1.32 V, -55 C). Every port has its own minimum and maximum delay.

| Block | Cells | Cell area (mm2) | SRAM macros | Macro area (mm2) | Setup slack, slow / fast (ns) | Hold slack, slow / fast (ns) |
|---|---|---|---|---|---|---|
| `hb_eng` (one engine) | 307,318 | 4.45 | 126 | 6.40 | +3.60 / +7.18 | -0.81 / -0.34 |
| shared part of `hb_top` | 119,256 | 2.29 | 3 | 0.85 | +2.92 / +7.91 | -0.65 / -0.27 |
| `hb_top` (4 engines and the shared part) | 1,348,528 | 20.09 | 507 | 26.46 | +2.92 / +7.18 | -0.81 / -0.34 |

Cells and cell areas are counted after buffering. No path has negative setup
slack in this view. The worst engine path is the weight sum of the
variable-node array (`vnu_marg_s4` to `vnu_out_weight`), and the worst
shared path is the read of the 2048x64 code-table macro.

`hb_cnu` is also placed alone (global and detailed placement, the flow's
buffering, placement parasitics), with the port budgets of
`syn/constraint.sdc` on its ports. It has 65,133 cells in 0.78 mm2, +0.17 ns
of setup slack at the slow corner and +0.01 ns of hold slack at the fast
corner. Its worst setup paths start at the `cnu_offset` port, which inside
the engine is a class parameter held in a flop.

## Known issues

Each line is a feature not built yet, a target not measured or missed, or a
weakness that no committed test shows. No test is listed as failing
(`dv/tests/known_issues.txt` is empty).

- Deficit-weighted round robin is not built. The scheduler dispatches by
  earliest deadline only, so stream weights have no effect yet.
- Preemption with context save and bit-identical resume is not built. The
  engine has the stop and resume controls and the relay state words, but the
  scheduler never asks for a stop and the context SRAM does not exist.
- Truncation at the deadline is not built, for running, preempted and never
  dispatched windows. A window past its deadline still runs to its own end
  and is committed with the late flag.
- Latest-start dispatch, which keeps an in-share window from missing its
  deadline behind other in-share windows, is not built.
- The deadline target (one stream at its cap, 15 at nominal load, 2,000
  windows), the fairness target (each stream within 3% of its weighted share
  over every 80,000 cycles at weights 1:2:4:8) and the accuracy target
  (2,000 windows of the 144-qubit code against the floating-point model) have
  not been measured, because `make perf` does not exist yet.
- `make pnr` is not built, and no block has been placed and routed whole.
  Only `hb_cnu` is placed by `make synth`. `hb_vnu`, `hb_emem`, `hb_relay`
  and the shared part hold SRAM macros, and the platform's power grid script
  that the flow setup uses does not connect the macro supply pins (VDD!,
  VDDARRAY!, VSS!). The whole engine (126 macros) has not been placed
  either. These blocks are timed only before placement, so their margin once
  wires are added is not known.
- Hold fails before clock tree synthesis at the data inputs of the SRAM
  macros (0.81 ns in the engine, from `u_emem.u_wrnet.emem_wr_data_s6`,
  and 0.65 ns in the shared part, from `u_cmt.cmt_result` and
  `u_ctab.host_wdata_q`), because the macros ask for a long hold time. The
  flow's hold repair after clock tree synthesis is meant to fix this, and it
  has not been run.
- The engine and the shared part are timed apart. The shared part sees the
  stub's flops at the engine ports and the engine sees 3.75 ns input and
  output delays, so a path that crosses an engine port is not checked as a
  whole.
- `make synth` took about 87 minutes on a loaded 8-core machine, not the
  hour we aim for. The engine sets the pace: its flat synthesis took 64
  minutes and `repair_design` on its 567,000 mapped cells another 16, while
  the shared part and `hb_cnu` ran beside it.
- Coverage, formal and mutation runs are not built.
- The engine's stop, truncate and resume paths are not driven by any
  committed test. Abort is driven through a stream disable.
- When one input packet with a gap makes two windows ready, the second is
  announced a cycle later, so its deadline is one cycle later than the ready
  time defines.
- The commit unit reads one engine at a time and holds it for about 111
  cycles, so when four engines finish together the last one waits about 447
  cycles, longer than the 64 cycles the window budget allows for the hand-over.
- Whether the late flag is right for a window committed within a cycle or two
  of its deadline was shown only by a scratch simulation, and no committed
  test decides it. The same holds for earliest-deadline order when a window
  becomes ready in the two cycles before an engine frees.
- The AXI4-Lite checker's one-transaction-at-a-time properties never fire,
  because the testbench host never overlaps transactions.
- `make test` takes about 6 minutes on 8 cores (the top-level testbench
  compile alone is about 10 CPU-minutes), so on a 2-core machine the CI run
  exceeds its ten-minute aim.
