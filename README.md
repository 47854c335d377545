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
NumPy, and galois 0.4.11 (`pip install galois==0.4.11`). The testbench builds
use ccache when it is installed, which `make mutants` needs to finish in
reasonable time.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/hb_top.f` and `rtl/hb_eng.f` |
| `make test` | model self-tests, the engine testbench and the top-level testbench on every scenario in `dv/tests/cases` |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | applies each fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs the test named with it, for every unit whose tests passed in the last `make test` |
| `bash .ci/run` | installs what it needs (ccache, NumPy, galois) and runs `make lint test elab`, then `make mutants` |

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

### Mutants

The 30 rows of `dv/mutants/mutants.tsv` were run by `make mutants`, each on
a copy of the tree against the test it names. Rows m08, m11, m18 and m23
first survived their original tests and were run again against the tests
the table names now (m18 against the new scenario `top_padding_bits`, which
also passes on the unchanged design).

| Unit | Rows | Killed | Equivalent (eqy) | Waived | Survived |
|---|---|---|---|---|---|
| `hb_cmt` | 3 | 3 | 0 | 0 | 0 |
| `hb_csr` | 3 | 3 | 0 | 0 | 0 |
| `hb_ctab` | 3 | 3 | 0 | 0 | 0 |
| `hb_ctx` | 3 | 3 | 0 | 0 | 0 |
| `hb_emem` | 3 | 1 | 1 | 1 | 0 |
| `hb_ing` | 3 | 3 | 0 | 0 | 0 |
| lib (`hb_fifo`) | 3 | 3 | 0 | 0 | 0 |
| `hb_relay` | 3 | 2 | 0 | 1 | 0 |
| `hb_sched` | 3 | 1 | 0 | 0 | 2 |
| `hb_vnu` | 3 | 3 | 0 | 0 | 0 |

No row was drawn in `hb_cnu`, `hb_eng` or `hb_top`.

### CI time

`bash .ci/run` was run on a fresh clone pinned to two cores
(`taskset -c 0,1`) of the shared 8-core machine, with ccache already
installed. Other jobs kept the load average between 14 and 26 during the
run, so the wall-clock time is an upper bound, and half the CPU time is the
least that two idle cores would need.

| Part | Wall clock | CPU time |
|---|---|---|
| lint, both testbench builds, `make test` and `make elab` | 26 min | not measured apart |
| `make mutants` (30 rows, 2 at a time) | 52 min | not measured apart |
| whole `.ci/run` | 79 min | 91 min (45.7 min on two idle cores) |

The last eight minutes of the run overlapped with a second run of four
mutant rows on the same machine. Before the mutants were added, `.ci/run`
took 15 minutes wall clock and 24 CPU-minutes on the same two cores at a
lower load (1 to 5).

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
- `make synth` and `make pnr` are not built. `syn/run_syn.sh hb_eng DIR`
  runs the OpenROAD flow's synthesis of one engine and a timing report. On
  the current RTL it gave 563,443 cells and 12.6 mm2 (6.4 mm2 of it SRAM
  macros) before buffering. Timing before buffering and placement is not a
  usable figure, because enables with thousands of loads are still unbuffered,
  so the 80 MHz target has not been checked.
- Coverage and formal runs are not built.
- Mutants m24 (the period of a pushed window tied to zero, so every deadline
  is two cycles back) and m25 (a disabled stream's running window no longer
  marked for retirement) survive their tests, and no committed test kills
  them yet, so `make mutants` fails.
- Two mutants are waived. m02 sets a default in `hb_emem` that the first
  pass of the loop overwrites, so it is equivalent, but eqy crashed while
  partitioning the flattened `hb_emem`. m19 changes the stop reason, which
  is only reached after `eng_stop_req`, and no testbench drives that yet.
- `bash .ci/run` takes longer than the 30 minutes allowed on two cores (see CI
  time above). A top-level mutant costs about a minute of Verilator alone,
  and one that changes its unit's set of variables recompiles the whole
  model (up to 16 minutes under load). Verilator's hierarchical blocks would
  confine the rebuild, but the top-level testbench reads engine signals and
  writes the V2C RAM through the hierarchy, and the unit checkers bind to
  internal signals, which a block boundary does not allow.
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
