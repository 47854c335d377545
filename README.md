# Humpback-BP

Humpback-BP is a shared real-time belief-propagation decoder for CSS
quantum LDPC codes of up to 288 data qubits, written in Verilog-2005 for the
digital core of a control ASIC (IHP SG13G2, one 80 MHz clock). Four
iterative engines serve sixteen syndrome streams (eight code blocks, X and Z
bases) with deficit-weighted sharing, preemption at leg boundaries and a
deadline guard that truncates a window early enough for its frame to be
committed by its deadline. Each stream is decoded in sliding windows of 8
syndrome rounds that commit 4 rounds and carry the measurement flips of the
last committed round into the next window.

This tree is release 1.0 with the deadline guard and soft syndrome input
added. Release 1.0 had every feature of the specification built and tested.
The tree does not meet every target: the fairness and deadline targets of
the long sharing runs are missed. The three laid-out blocks, the scheduler
included, pass `make pnr` sign-off at 80 MHz. The measured figures are below
and each miss is in Known issues.

```
 syndromes        +--------+   +---------------+   +--------+   +--------+       corrections
 AXI4-S 64b ----->| hb_ing |-->| syndrome SRAM |-->| hb_ctx |<->| hb_eng |x4 -->| hb_cmt |--> AXI4-S 64b
 (TDEST=stream)   +--------+   +---------------+   +--------+   +--------+       +--------+    (TDEST=stream)
                      | window ready                ^  |  ^        | ticks, state     | carry, ring release
                      v                             |  |  |        v                  v
                  +----------+ dispatch, truncate   |  |  |    +----------+      +---------+
                  | hb_sched |----------------------+  |  +----| hb_ctab  |<-----| hb_csr  |<-- AXI4-Lite 32b
                  +----------+   stop requests         v       +----------+      +---------+--> irq
                                                 context SRAM
```

Each engine (`hb_eng`) holds 48 check-node units (`hb_cnu`), 96 variable-node
units (`hb_vnu`), a banked edge memory with its routing networks (`hb_emem`)
and a leg sequencer (`hb_relay`) that checks every decision pass against the
syndrome and applies the stop rules. The scheduler (`hb_sched`) charges each
stream's deficit in executed iterations, the context manager (`hb_ctx`)
loads each engine with its own load sequencer and saves and restores windows
through the engines' wide context ports, and the commit unit (`hb_cmt`)
reads the four engines in parallel into its own output-buffer banks.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, packet and frame formats, registers, errors, reset, requests that meet |
| `doc/architecture.rst` | number formats, engine numbering, arithmetic, legs and stop rules, shared units |
| `doc/design_review.rst` | cases that broke the plan, their fixes and the tests that cover them |
| `doc/test_plan.rst` | testbenches, tests, cover points, formal proofs and planned tests |
| `sw/hb_regs.h` | C register header, generated from `rtl/include/hb_regs.vh` and the error codes of `rtl/include/hb_defs.vh` by `sw/gen_regs_h.py` |

## Features

Built and tested:

- One engine per window at full size (288 qubits, 144 checks per basis, 8
  rounds): min-sum check nodes with offset and the tabled Gaussian-log
  correction, variable nodes with the memory term, legs with hashed memory
  strengths, up to 4 kept solutions, the iteration cap, erasures, pinned and
  padding variables, and unused ports for qubits of degree 2.
- Four engines shared by sixteen streams: a deficit per stream charged in
  executed iterations and topped up by weight, kept across the hand-over
  between two windows of a stream, latest-start urgency, three dispatch
  classes (urgent, within share, any other) with earliest deadline first,
  and stop requests at leg boundaries to engines of over-share streams.
  Among the candidates the stop that lands first is taken, windows that
  would then miss their deadline go last, and a window that its stream's
  balance covers, or whose rest fits its stream's share of the engines
  until its deadline while no waiting stream of a greater weight holds a
  leg of credit, is stopped only for an urgent window. A window announced
  after the selection's pick was made is offered in the pick's place when
  it alone outranks it, so trains of announcements never leave engines
  idle.
- Preemption through a wide context port (one marginal row of all twelve
  lanes, or one decision row, per cycle) into twelve lane-interleaved
  context banks, so a save takes 80 cycles and a restore 83 when alone.
  Only the kept decision that can still be committed is saved. Resume into
  any free engine is bit-identical to an uninterrupted run. Every context
  access is checked against an owner record of stream and epoch, and a
  commit whose context read fails the check after its hand-over leaves no
  frame.
- One load sequencer per engine, sharing the syndrome SRAM and the code
  tables. Engines cache the schedules of all eight class copies, filled by a
  broadcast when a written copy is committed, so a load writes only events
  and parameters (37 cycles alone). When no engine is idle, the scheduler
  offers a new window to an engine whose save is still running, and the
  context manager loads it beside the save and starts it at the release.
- A deadline guard. Each window is truncated at a point ahead of its
  deadline that covers what must still happen before its commit: the rest
  of an iteration, the final scan and the hand-over for a running window,
  and for windows committed without an engine (from a saved context, or with
  their events folded into the carry) their place on the one commit lane in
  deadline order. Such commits go ahead of loads, saves and restores on the
  context banks and the ring. A stop that could no longer land, save and
  commit in time turns into a truncation, a window too close to its
  deadline for one iteration is never given an engine, and a load whose
  point passes, or whose stream is disabled, is aborted before its start.
  The lane's ranks count every head that may still need the lane, running
  ones and second ready windows included, and the context lane writes its
  frames into a two-port bank that the output reader reads beside it. In
  the lane tests, with the consumer always ready, lane commits back to back
  take 56 to 62 cycles from their offer, within the 66 that the guard
  charges. The late flag means a commit after the deadline. Output
  backpressure can cause it, and so can the commit lane with `PERIOD` below
  546 cycles (282 with one window per stream), where the lane's points can
  lie before the windows are ready. `MISSES` counts truncated and late
  windows.
- A stream that becomes backlogged with no credit receives its quantum at
  once, and a top-up also comes while an engine runs an over-share window
  and only over-share windows wait, so that no window keeps its engine leg
  after leg while others wait without asking for a stop.
- Commit through five parallel lanes, each with its own output-buffer bank,
  within 64 cycles of an engine's done, with frames in window order, output
  backpressure and the carry. The context manager's lane has a two-port bank
  (two 256x32 two-port macros), so the output reader never waits for its
  writes when it commits back to back.
- Syndrome ingest with detection events, missing rounds (gaps of 1 to 4),
  loss of synchronization, ring-full and packet checks, window assembly and
  exact ready times. A stream halted by a loss of synchronization drops its
  windows without frames, as a disable does.
- Soft syndrome input. A stream switched to soft input (`INPUT_MODE`, written
  only while the stream is disabled) sends a 4-bit readout confidence code
  for every check after the hard syndrome beats of each round. Ingest keeps
  the codes in a ring of their own beside the events (nine 256x64 banks, one
  per confidence word, so a round is read in one cycle), and the context
  manager writes a soft window's eight rounds of codes and its class's
  16-entry prior table into the engine at every load and restore, beside the
  events. In the variable phase each measurement variable then takes the
  table entry of its code as its prior, and padding and pinned variables and
  erased rounds keep their rules. Codes are never saved, so a resumed soft
  window is bit-identical. Hard streams decode exactly as before.
- Code tables with four double-buffered classes, binary32 priors converted on
  chip (the soft prior tables included), the commit check and the reference
  masks.
- Registers, counters, error log and interrupt over AXI4-Lite, and a C header.
- Stream and epoch tags checked on every shared-memory access.

`make pnr` takes `hb_cnu`, the syndrome ingest with its SRAM and the
scheduler through the whole flow to routed, signed-off layouts at 80 MHz
(see Layout).

## Running the checks

The flow needs Verilator 5, Yosys with `read_slang`, slang, Python 3 with
NumPy, and galois 0.4.11 (`pip install galois==0.4.11`). The testbench builds
use ccache when it is installed, which `make mutants` needs to finish in
reasonable time.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/hb_top.f` and `rtl/hb_eng.f` |
| `make test` | model self-tests, the engine testbench and the top-level testbench on every scenario in `dv/tests/cases`, on plain builds, which compile and run faster (CI runs the same tests through `make coverage`) |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make coverage` | CI's test step: builds both testbenches with line and user coverage and port toggle cover points into `build/cov_eng_tb` and `build/cov_top_tb`, runs every test of `make test` on them once with its verdict checked, and reports line, branch and port toggle coverage per unit (the engine units' lines and branches from the engine testbench, the shared units' from the top-level testbench) and every covergroup bin (full report in `build/cov/coverage_report.txt`). It fails on a failing test, a unit under 90% of lines or branches, or a cover point of the test plan that is missing or not hit without a listed reason, and prints each unit against the goal of 95% of lines |
| `make mutants` | applies each fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs the test named with it, once the tests that the unit's rows name have passed in the later of the last `make test` and the last `make coverage`, or proves a row equivalent with the miter harness it names, built on the mutated file. A row that is neither killed nor proved counts as a waiver, and more than two fail the run |
| `make formal` | SymbiYosys proofs of `hb_fifo`, the commit arbiter, one check node, the prior converter, the schedule check, the table read port of the code tables, the dispatch selection, the ingest's code port, the parser with the code ring and the enable pulses of `hb_csr` against references written from the specifications, then a Verilator run of each harness with its properties as concurrent assertions under random stimulus (needs SymbiYosys with bitwuzla, Yices 2 and yosys-abc) |
| `make synth` | OpenROAD flow for IHP SG13G2, not run by CI: synthesizes one engine and the shared part apart, times both at 80 MHz at both corners, places `hb_cnu` alone, and prints cells, area and slack per block (needs `FLOW_HOME` and `PDK_ROOT`, work folder `SYN_WORK`) |
| `make pnr` | OpenROAD flow for IHP SG13G2 at 80 MHz, not run by CI: lays out each block in `PNR_BLOCKS` (`hb_cnu`, the syndrome ingest with its ring SRAM as `hb_ing_ram` with a power grid that joins the macro supply pins, and the scheduler `hb_sched`) from synthesis to GDS, and prints post-route setup, hold, recovery and removal slack at both corners, DRC, antenna, area, utilization and power per block, failing for a block without a routed view or GDS, with a negative or missing slack, a router DRC or antenna violation, an unrouted net or an open power grid node (work folder `PNR_WORK`) |
| `make gls` | the routed netlist of each block in `GLS_BLOCKS` (`hb_cnu`, `hb_ing_ram` and `hb_sched`) in Icarus with the PDK cell and SRAM models, started from X through reset, against its RTL on seeded random inputs, cycle by cycle (needs `make pnr` first; `GLS_NETLIST_<block>` takes another netlist) |
| `make perf-overload` | the deadline run: one stream at its cap, 15 at nominal load, 2,000 windows |
| `make perf-overload-quiet` | the deadline run again with the overloaded stream's windows ending in their initial pass, and its nominal misses compared window by window with those of the last `make perf-overload` on the same build |
| `make perf-fairness` | the fairness run: 16 saturated streams at weights 1, 2, 4 and 8, 2,000 windows |
| `make perf-accuracy` | the accuracy run: 2,000 windows of the 144-qubit code on the engine testbench against the floating-point model |
| `make perf-accuracy-soft` | the same run on soft input (3% data error, readout Gaussians 3.76 sigma apart), against the floating-point model on the exact readout LLRs, with the hard-input counts of the same noise beside it |
| `make perf` | `perf-fairness`, `perf-overload`, `perf-overload-quiet`, `perf-accuracy` and `perf-accuracy-soft` |
| `bash .ci/run` | installs what it needs (ccache, NumPy, galois) and runs `make lint coverage elab formal`, then `make mutants` |

CI runs `bash .ci/run`, whose test step is `make coverage`. Build output goes to `build/`.

## Measured results

The figures in the first table were measured by one `make test` run of
release 1.0 on the scenarios in `dv/tests/cases`. The long sharing runs (`make
perf-fairness`, `make perf-overload`, `make perf-overload-quiet`) were run on
this tree's RTL. The deadline guard
changes the sharing, load and restore figures, and those rows have not been
measured again on this tree, which adds the guard's tests and its checker
assertions (each truncated frame committed by its deadline, every load,
save, restore and engine-less commit within its proven bound) to `make
coverage` instead.

| Quantity | Target | Measured |
|---|---|---|
| cycles per full-size iteration (`engine_iteration_time`, `top_iteration_time`) | at most 72 | 70 |
| cycles from start to done of a 200-iteration window with legs of 8 (`eng_budget_cap200`) | at most 15,539 (the window budget less the load) | 15,103 |
| engine cases bit-exact against the model (results, committed words, edge and marginal snapshots, stop, wide save and restore, truncation and abort) | all | 74 of 74 |
| top-level runs matching the model frame by frame and in every register read and error-log entry, each converged frame also checked over GF(2) (58 scenario files, two of them run again with a reset in mid-traffic) | all | 60 of 60 |
| cycles of a new window's load, a save and a restore, each alone (`top_one_stream_144`, `top_preempt_resume`) | load within 200, save about 50 to 80, restore about 100 | 37, 80, 83 |
| saves beside restores of other streams (`top_save_beside_restore`, three windows a stream, 32 saves and 32 restores) | each within about twice its alone figure (160 and 166) | the save and restore checked side by side 117 and 83; longest save 166 from its stop to the release (6 cycles over twice the alone figure), with two other saves beside it, longest restore 101 |
| four new windows dispatched as close together as the scheduler allows (within 9 cycles) beside input traffic (`top_four_loads`) | each load within 200 | 80 to 93 |
| longest load and longest restore over every load of `make test` (`top_load_time`, asserted on every load; in the coverage step of the CI run of this tree) | at most 200 | 128 (in `top_soft_four_loads`), 172 (in `top_overload`) |
| the accuracy run cut to 100 windows (`accuracy_ci`), windows bit-exact on the engine testbench | all | 100 of 100 |
| cycles from an engine's done to its window's commit (`top_four_finish`, four engines done in one cycle) | at most 64 | longest 46, and the commit checker asserts the bound on every window of every test |
| windows within their share that finish by their deadline, late flag compared (`top_latest_start`, one weight-8 and fifteen weight-1 streams) | all | 48 of 48, `MISSES` 0 |
| late windows of the 15 nominal streams while stream 0 runs never-converging windows at cap 200 (`top_overload`, six windows a stream) | none | none; stream 0 late in 6 of 6, its ring at most 12 rounds |
| nominal windows truncated or late over 2,000 windows while stream 0 runs at its cap (`make perf-overload`) | none | missed: 5 of 1,875 truncated (164 to 199 iterations), none late; stream 0's ring at most 11 rounds |
| nominal misses that the overloaded stream adds, against the same run with its windows ending at once (`make perf-overload-quiet` beside `make perf-overload`) | none | missed: 1 (stream 4 window 88); 4 misses in both runs, and stream 4 window 41 only with stream 0 quiet |
| share at weights 1:2:4:8 in each of 24 intervals of 80,000 cycles (`make perf-fairness`) | within 3% | missed: worst -22.4% at weight 1, -11.6% at weight 2, +6.7% at weight 4, -4.7% at weight 8; every stream within 0.2% over the whole run; a heavier weight never served less |
| share of the iterations at weights 1:2:4:8 in each 80,000-cycle interval, as a deviation from the stream's own weighted share (`top_fairness`, three intervals) | within 3% | missed at every weight: worst +17.5% (+0.29 points) at weight 1, +5.4% (+0.18 points) at weight 2, -6.2% (-0.42 points) at weight 4, +6.2% (+0.83 points) at weight 8 (`make test` on this tree) |
| each stream's share over the whole of `top_fairness` | within 3% | missed: 15 of 16, stream 12 (weight 1) at +4.7%, one leg of 8 over its 184 iterations |
| a heavier weight served less than a lighter one in an interval (`top_fairness`) | never | never |
| engine time idle while a window could be dispatched, past the scheduler's decision latency of 8 cycles (`top_fairness`) | none | none (670 engine cycles within the latency, 0.05% of engine time) |
| engine time under saturation (`top_fairness`) | reported | 77.6% running, 11.2% idle, 4.7% stopped for a context save, 3.9% loading, 2.5% done |
| saves of over-share windows and resumes on another engine (`top_preempt_resume`) | at least 2, at least 1 | 3 saves; stream 1 stopped on engine 1 and resumed on engine 3, stream 3 stopped on engine 3 and resumed on engine 2; frames bit-exact |
| the stop goes to the never-converging stream although the nominal windows' stops would land first (`top_stop_lands_first`) | yes, nominal windows on time | yes: it had done 2 of its 8 iterations, the three nominal windows 6; all on time |
| a window at the cap waiting behind a victim stopped within one iteration of its leg start (`top_stop_leg_start`) | on time | on time, the victim stopped with 0 of the 8 iterations of its leg done |

The soft input tests were run one by one and in a whole `make test` of the
merged tree before the last scheduler fixes. A soft window's load alone
takes 37 cycles, as a hard one does, because its eight code rounds are read
one per cycle beside the events. In `top_soft_load_beside_save` a soft load
dispatched one cycle into an 80-cycle save finished inside it and its
window started 1 cycle after the release, the cycle the latest start's
fixed cost counts (the design started it a cycle later until its load
sequencer took the release itself as the end of the save). In `top_soft_four_loads` four
soft loads dispatched within 9 cycles took 121 to 128 cycles each while 40
input beats arrived, against the allowance of 200, and the longest soft
restore of these tests took 89 cycles (`top_soft_cap`). Preempted soft
windows resumed bit-identical (`top_soft_preempt_resume`), and a soft
stream at its cap beside seven nominal soft streams left every nominal
window on time (`top_soft_cap`).

The sharing runs also replay the scheduler's port trace through the
dispatch and preemption rules of the specification. The trace carries every
stream's deficit and balance at every dispatch, stop request and top-up,
and the replay compares them with its own.

`make perf-overload` took 14 minutes after the testbench build. Over 2,000
windows, 5 of the 1,875 windows of the 15 nominal streams were truncated by
the deadline guard and none was committed late (see Known issues). Stream 0
was late in none of its 125 windows and its ring stayed within 11 rounds,
the rule replay agreed with all 2,210 dispatches, 228 stop requests and
10,113 top-ups and with the deficits and balances at 25,096 points, the
frames matched the model cut where they ended, and no engine sat idle
beside a dispatchable window past the decision latency. `make
perf-overload-quiet` then ran the same traffic with stream 0 noiseless (13
minutes on the same build). Its 125 windows of stream 0 all converged in
the initial pass and matched the model, the rule replay agreed with all
2,644 dispatches, 809 stop requests and 1,912 top-ups, and 5 nominal
windows were truncated, 4 of them the same as in the deadline run (see
Known issues). `make perf-fairness` (19 minutes, beside the other two)
missed the fairness target at every weight over its 24 intervals (worst
-22.4%, -11.6%, +6.7% and -4.7% at weights 1, 2, 4 and 8), with every
stream within 0.2% of its share over the whole run, no heavier weight
served less, no engine idle beside a dispatchable window past the decision
latency (4,718 engine cycles within it) and every ring within 12 rounds.
The frames and counters matched the model. Its rule replay agreed with all
5,550 dispatches, 5,052 stop requests and 771 top-ups. The three runs give
the same counts and figures as on the tree before the share protection
compared weights.

The accuracy target was measured by `make perf-accuracy` on 2,000 windows of
the 144-qubit code at 0.5% data and measurement error, as 200 streams of 10
windows. Every window ran on the engine testbench and matched the model bit
for bit. A stream counts as a logical failure when the residual error left
by the committed words read from the engine has a syndrome or flips a
logical operator. The engine has not changed in a way that affects decoding
since this run.

| Quantity | Target | Measured |
|---|---|---|
| logical failures of the design | within 20% of the floating-point count, or within 5, whichever is larger | 0 |
| logical failures of the floating-point sum-product model on the same noise | | 0 |
| windows bit-exact against the model | all | 2,000 of 2,000 |
| unconverged windows of the design | | 3 |
| unconverged windows of the floating-point model | | 0 |

Iterations per window of the design in the same run:

| Iterations | 0 | 1 to 4 | 5 to 8 | 9 to 16 | 17 to 32 | 33 to 64 | 65 to 128 | 129 to 200 |
|---|---|---|---|---|---|---|---|---|
| Windows | 3 | 1,970 | 15 | 6 | 2 | 1 | 0 | 3 |

At 0.5% neither decoder fails, so the soft-input run (`make
perf-accuracy-soft`) is made at 3% data error with readouts from two
Gaussians 3.76 sigma apart, which read 3.0% of the measurements wrong. The
design decodes soft windows with the host table of that readout, the
floating-point model decodes the same rounds with the exact readout LLRs,
and both models also decode the same rounds as hard windows. All 2,000
soft windows ran on the engine testbench and matched the model bit for bit
(1,095 s with two simulator jobs). On the same engine the nine soft engine
cases (`eng_soft`) and the run cut to 100 windows (`accuracy_soft_ci`, 66 s on the coverage build)
passed bit-exact, run one by one and not yet in a whole `make test`.

| Quantity | Target | Measured |
|---|---|---|
| logical failures of the design on soft input | within 20% of the floating-point count, or within 5, whichever is larger (13.4) | 56 |
| logical failures of the floating-point model on the exact readout LLRs | | 67 |
| logical failures on hard input from the same noise, bit-exact and floating-point models | | 147 and 153 |
| windows bit-exact against the model | all | 2,000 of 2,000 |
| unconverged windows, design and floating-point model | | 190 and 232 |

The figures below were measured by one `make synth` run on the release
RTL and constraints (`make synth SYN_WORK=<folder>` with `FLOW_HOME` and
`PDK_ROOT` set), which took 76 minutes on the shared 8-core machine beside
the layout runs. We do not synthesize `hb_top` flat. One engine is
synthesized on its own, and the shared part is synthesized with a flop stub
in place of each engine, whose 12,303 cells are left out of its figure. The
`hb_top` row adds four engine rows and the shared row for cells and areas,
and takes the worse of the two blocks for each slack. Blocks are timed with
an ideal clock after `repair_design` has built the fanout trees and before
placement, so there are no wire parasitics, and only data pins are timed
because resets are not buffered yet. Both checks are made at the slow
corner (1.08 V, 125 C) and at the fast corner (1.32 V, -55 C).

These figures were taken with the earlier port constraints, which timed
the ports against a virtual clock with the insertion delay of the block's
own clock tree, 1.2 ns early and 2.0 ns late. Before clock tree synthesis
the block's own flops see an ideal clock with no latency, so in these views
every input path was charged up to 2.0 ns that a real tree would give back.
`syn/constraint.sdc` now takes the port delays against the clock at one flop
of the block (see Layout), which before clock tree synthesis is the ideal
clock itself. `make synth` has not been run again with it.

| Block | Cells | Cell area (mm2) | SRAM macros | Macro area (mm2) | Setup slack, slow / fast (ns) | Hold slack, slow / fast (ns) |
|---|---|---|---|---|---|---|
| `hb_eng` (one engine) | 316,554 | 4.66 | 154 | 7.82 | +3.28 / +5.13 | -0.81 / -0.34 |
| shared part of `hb_top` | 245,115 | 4.69 | 19 | 4.39 | +2.92 / +5.71 | -0.81 / -0.34 |
| `hb_top` (4 engines and the shared part) | 1,511,331 | 23.32 | 635 | 35.65 | +2.92 / +5.13 | -0.81 / -0.34 |

Cells and cell areas are counted after buffering, so they include the
buffers that `repair_design` adds (the engine has 278,941 cells in 4.19 mm2
without its 37,613 buffers). No path has negative setup slack in this
view. The worst engine path runs from the schedule-cache copy port
(`eng_sc_wr_copy`) to the enables of the C2V banks, and the worst shared
path is the read of the 2048x64 code-table macro. The worst hold paths end
at SRAM data inputs (the V2C banks in the engine, the banks of the context
manager in the shared part), because the macros ask for a long hold time.
Hold is repaired only after clock tree synthesis, which these views do not
reach.

The shared part was synthesized again on the RTL with the deadline guard
(the scheduler's rank and stop modules, the context manager's load abort and
commit priority, the commit unit's late flag and the `MISSES` counter), with
the same scripts and the earlier port constraints (`FLOW_VARIANT=shared syn/run_syn.sh hb_top
<folder> synth`). The engine is unchanged by the guard and was not run again,
so the `hb_top` row below takes its figures from the release run.

| Block | Cells | Cell area (mm2) | SRAM macros | Macro area (mm2) | Setup slack, slow / fast (ns) | Hold slack, slow / fast (ns) |
|---|---|---|---|---|---|---|
| shared part of `hb_top`, with the guard | 274,012 | 5.03 | 19 | 4.39 | +2.915 / +5.755 | -0.809 / -0.337 |
| `hb_top` (4 release engines and the shared part with the guard) | 1,540,228 | 23.67 | 635 | 35.65 | +2.915 / +5.13 | -0.81 / -0.34 |

The guard adds 28,897 cells (0.34 mm2) to the shared part, 43,955 of its
cells being buffers from `repair_design`. Setup is met at both corners and
the worst setup path is still the read of the code-table macro, so every
path of the new rank and stop logic has at least 2.915 ns of slack at the
slow corner. Hold fails at 1,447 endpoints at the slow corner and 1,452 at
the fast one. The ten worst at each corner end at the data inputs of a
context bank's macro, as in the release run. The report lists only those
ten, so the other failing endpoints have not been read.

The scheduler's stop pick compares every ordered pair of stop candidates
in parallel and scans only the comparison bits. A scan that compared each
candidate with the best so far, products of balance and weight included,
missed 80 MHz by 2.17 ns at the slow corner.

With soft input, one engine was synthesized again (`syn/run_syn.sh hb_eng
<folder> synth`, the engine step of `make synth`) with the present port
constraints. It has 291,319 cells after buffering in 4.59 mm2 and the same
154 macros, and meets setup with +3.005 ns at the slow corner and +7.175 ns
at the fast one. Its worst path is still the decision-weight tree of the
variable nodes, and the soft select has at least +4.579 ns. Hold before
clock tree synthesis is -0.810 / -0.337 ns at the SRAM data inputs, as
before. The shared part with the soft input (the code ring's nine
256x64 banks, the code reads of the context manager and the soft tables of
the code tables), synthesized the same way (`FLOW_VARIANT=shared
syn/run_syn.sh hb_top <folder> synth`, on this tree before the top level's
SRAMs moved into `hb_top_mem`), has 323,789 cells after buffering (51,017
of them buffers) and 28 macros in 5.23 mm2. It meets setup with +2.915 ns
at the slow corner and +7.651 ns at the fast one, the worst path being
the read of the code-table macro as before, and misses hold before clock
tree synthesis by 0.809 / 0.337 ns on 2,127 / 2,174 endpoints at SRAM data
inputs. So no soft path of either block has negative setup slack at the
slow corner.

`hb_cnu` is also placed alone (global and detailed placement, the flow's
buffering, placement parasitics, ideal clock). It has 66,475 cells in 0.79
mm2, -0.84 ns of setup slack at the slow corner and +0.07 ns of hold slack
at the fast corner. Every failing path starts at a `cnu_in_v2c` port, which
the earlier constraints charged the virtual clock's 2.0 ns against a capture
clock with no latency.

### Coverage

`make coverage` is CI's test step. It fails when a unit is under 90% of its
lines or of its branch arms, which is the requirements' floor, and when a
cover point of the test plan is missing. It prints each unit against our
own goal of 95% of lines, which does not fail it. The cover points are the
covergroup bins that the test plan lists by name (Coverage, Covergroups).
Every one must have data, and a bin that no run hits must be in the test
plan's table of bins not hit with its reason. A bin in that table that a
run hits fails too, so the table stays exact.

The two coverage builds measure different units. The engine build counts
the lines and branches of `hb_eng`, `hb_cnu`, `hb_vnu`, `hb_emem` and
`hb_relay`, and the top-level build counts those of `hb_top` and the shared
units but leaves `rtl/eng` out (`dv/cov/hb_cov_top.vlt`). The library cells
are counted in both. Port toggle points and covergroups are bound as
before. Four engines full of counters made the top-level build and its
runs much slower (see CI time), and the engine testbench reaches the engine
units well above the floor on its own. On the engine coverage build of
release 1.0, the 74 engine cases and the short accuracy run all passed and
gave 100% of lines and branch arms in `hb_cnu`, `hb_vnu`, `hb_emem` and
`hb_eng`, and 345 of 349 lines (98.9%) and 144 of 146 arms (98.6%) in
`hb_relay`. The four lines that it misses there, a packed decision read and
the integrity flag, were reached only by top-level tests in the full run
below (the test plan lists them).

The figures below come from the coverage step of one `bash .ci/run` on a
clean clone of this tree's RTL and tests (see CI time). It merged 132
simulator runs, and 415 tests passed, none failed and three failed as
listed in `dv/tests/known_issues.txt` (`top_fairness_share`,
`top_fairness_whole` and `top_guard_lane_burst_159_guard`). Every unit
meets the floor of 90% of lines and branch arms and the goal of 95% of
lines, and the cover point check passed.

| Unit | Lines | Lines (%) | Branch arms | Branch arms (%) | Measured on |
|---|---|---|---|---|---|
| `hb_ing` | 304 of 304 | 100.0% | 133 of 134 | 99.3% | top level |
| `hb_ctab` | 446 of 449 | 99.3% | 173 of 175 | 98.9% | top level |
| `hb_sched` | 786 of 796 | 98.7% | 272 of 278 | 97.8% | top level |
| `hb_ctx` | 764 of 774 | 98.7% | 351 of 358 | 98.0% | top level |
| `hb_cmt` | 323 of 325 | 99.4% | 145 of 146 | 99.3% | top level |
| `hb_csr` | 311 of 311 | 100.0% | 163 of 164 | 99.4% | top level |
| `hb_cnu` | 76 of 76 | 100.0% | 52 of 52 | 100.0% | engine |
| `hb_vnu` | 177 of 177 | 100.0% | 106 of 106 | 100.0% | engine |
| `hb_emem` | 288 of 288 | 100.0% | 102 of 102 | 100.0% | engine |
| `hb_relay` | 345 of 349 | 98.9% | 144 of 146 | 98.6% | engine |
| `lib` | 35 of 35 | 100.0% | 25 of 25 | 100.0% | both |
| `hb_eng` | 41 of 41 | 100.0% | 16 of 16 | 100.0% | engine |
| `hb_top` | 7 of 7 | 100.0% | 4 of 4 | 100.0% | top level |

Port toggles reached 524 of 530 points of `hb_top` and 3,729 of 3,762 of
`hb_eng`, and 216 of the 232 covergroup bins were hit. The test plan lists
the lines, port bits and bins that no test reached, with the reasons.

### Layout

`make pnr` lays out three blocks with the OpenROAD flow for IHP SG13G2 at
80 MHz, from synthesis to GDS, all from `syn/config.mk` and
`syn/constraint.sdc`. They are `hb_cnu`, the syndrome ingest with its
1024x64 ring SRAM (`hb_ing_ram`, the wrapper in `syn/hb_ing_ram.v`) and the
scheduler with its sixteen stream slots (`hb_sched`, from `rtl/hb_top.f`
without a wrapper). The scheduler is over the 40,000 cells up to which the
specification lays a block out whole, but we lay it out whole at all
sixteen streams, because its port widths are written for sixteen streams.
The macro's power grid (`syn/pdn_sram.tcl`) joins its VDD!, VDDARRAY! and
VSS! bars on Metal4 to Metal5 stripes, which reach the core grid through
TopMetal1. The flow repairs hold with a margin of 0.2 ns after clock tree
synthesis and after global routing, and the ingest with 0.4 ns after global
routing, because detailed routing takes about 0.2 ns from the data inputs
of its ring macro. `syn/run_pnr.sh` reports timing and power at both
corners after clock tree synthesis, after global routing and after
routing: setup, hold, reset recovery and reset removal, each at the slow
corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for the cells,
-55 C for the SRAM). `python3 syn/summarize_pnr.py <work> <blocks>` prints
the routed figures and fails for a block with no routed view or GDS, a
missing or negative slack, a router DRC or antenna violation, an unrouted
net or an open power grid node. The netlists after clock tree synthesis
and after global routing are written as `4_cts.odb.v` and `5_1_grt.odb.v`
beside the flow's results, so `make gls` can run before routing ends
(`make gls GLS_NETLIST_hb_sched=<work>/hb_sched/results/ihp-sg13g2/hb_sched/base/5_1_grt.odb.v`,
and likewise for the other blocks).

The scheduler was laid out from synthesis on this tree (`NUM_CORES=4 bash
syn/run_pnr.sh hb_sched <work>` on the 8-core machine, beside another
layout). `hb_cnu` and the ingest were not laid out again,
because no file of their layout blocks has changed since their routed
layouts, so their rows are those layouts'. `python3 syn/summarize_pnr.py`
gives:

| Block | View | Cells | Cell area (mm2) | SRAM macros (mm2) | Utilization | Setup slack, slow / fast | Hold slack, slow / fast | Recovery slack, slow / fast | Removal slack, slow / fast | Router DRC | Antenna | Unrouted nets | Power, slow / fast (mW) |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `hb_cnu` | routed, extracted parasitics | 69,693 | 0.863 | none | 21.8% | +0.910 / +5.487 | +0.397 / +0.083 | +6.667 / +7.782 | +1.289 / +0.751 | 0 | 0 | 0 | 72.7 / 111.9 |
| `hb_ing_ram` | routed, extracted parasitics | 31,159 | 0.551 | 1 (0.264) | 29.1% | +0.539 / +4.489 | +0.249 / +0.131 | +4.515 / +6.918 | +1.700 / +0.958 | 0 | 0 | 0 | 32.0 / 49.7 |
| `hb_sched` | routed, extracted parasitics | 110,612 | 1.430 | none | 25.5% | +0.205 / +3.245 | +0.412 / +0.086 | +4.456 / +6.860 | +1.466 / +0.848 | 0 | 0 | 0 | 56.0 / 85.5 |

All three blocks pass sign-off at both corners with every check of the
summary. The flow steps of `hb_cnu` took 119 minutes from synthesis to
GDS, 87 of them in detailed routing, those of the ingest 88 minutes, 35 of
them in detailed routing, and those of the scheduler 147 minutes, 95 of
them in detailed routing and its antenna repair.

The scheduler's worst setup path at the slow corner runs inside an engine
view, from its owner register into its stop cut-off margin. Its setup
repair after clock tree synthesis and after global routing aims at 0.4 ns
of slack (`SETUP_SLACK_MARGIN` in `syn/config.mk`), and the layout had
+0.399 ns after clock tree synthesis and +0.298 ns after global routing,
which detailed routing turned into +0.205 ns. The stop rule takes the
weights and the backlog from registers, and the dispatch selection, the
stop cost, the deadline base, the offer's lone-arrival test and the
greatest owed weight are built so that the late ports pass few levels,
each restructuring proved sequentially equivalent by yosys (review entry
60). Two earlier layouts used no margin. One of the present
RTL reached -0.050 ns after global routing and +0.064 ns routed, and one
without the tree of owed weights reached -0.155 ns after global routing
and -0.573 ns routed, on paths from the save-done port into a stream
slot, so detailed routing moves this block's slack by several tenths of a
nanosecond either way.

Port delays are taken against the clock as it arrives at one flop of the
block (`-reference_pin` on the clock pin of the first register in sorted
order, for example `cnu_addr_s1[0]` in `hb_cnu`). Before clock tree
synthesis that is the ideal clock. After it each corner uses its own
propagated tree, so the port paths are timed as if the flops on the other
side of the port sat on the same tree. Every port has its own minimum and
maximum input or output delay. The ports are not otherwise excluded, and
the only timing exception is the reset port of `hb_top` (see Waivers),
which applies to no layout block. `hb_cnu` has 6,211 ports, which the pin
placer spreads over the die's edges two tracks apart.

`syn/grt_layers.tcl` halves the global routing capacity of Metal2 and
Metal3, so that the longer wires move up to Metal4 and Metal5, which keeps
the detailed router's Metal2 shorts and spacing violations few.
`syn/make_tracks.tcl` lays the routing tracks on the pitches of the
technology LEF, because the platform's track script puts the tracks off
the 0.48 um site and the 3.78 um row, where pin access took 43 to 58 CPU
minutes a block.

`make gls` simulates a block's netlist with the PDK's cell models in Icarus
beside its RTL, from an X start through reset, and compares every output
in every cycle.

| Block | Netlist | Seed and cycles | Activity checked | Result |
|---|---|---|---|---|
| `hb_cnu` | routed, this tree | 1729, 2,000 | 1,522 valid outputs, 67 of them with the integrity flag | passed |
| `hb_ing_ram` | routed, this tree | 1729, 30,000 | 3,516 packets, 720 windows (719 loads), 17,249 syndrome responses (889 tag errors), 935 error events of all seven kinds, 70 halt pulses | passed |
| `hb_sched` | routed, this tree | 1729, 40,000 | the counts in the table below, 76 disables (17 during a save) and 55 halts | passed |

The ingest's layout wrapper ties the input modes low, so the routed ingest
is the hard-input one, compared against the present RTL with soft input
off.

The scheduler's testbench (`hb_sched_gls_tb`) models the engines, the
context manager and the commit unit around both copies. An engine loads a
dispatched window, runs iterations of 8 to 31 cycles in legs of 8 or 16,
finishes after a few iterations or at the cap, stops at a leg boundary when
asked, is saved and goes idle. Most loads take 4 to 43 cycles and saves 20
to 99, but one load in five takes from 100 cycles up to the load bound of
206, and three saves in ten take up to the save bound of 356. A window
dispatched beside a save starts once the save has released the engine. The
context manager answers the scheduler's load abort within 8 cycles, aborts a
load whose stream is disabled, and now and then aborts one on a tag fault,
which halts the stream in the same cycle. The engine-less commit lane takes
one truncation at a time and stays busy for 36 to 59 cycles with it, so
heads wait on it as they do on the chip. The host enables streams with
random weights, caps and periods, and disables and halts them now and then.
It sends some windows in pairs, as ingest does after a gap of missing
rounds, and it picks a quarter of the saves for a disable of their stream
while they run, which the context manager mostly answers with a drop. The
run fails unless it reaches the minimums of `dv/tests/cases/gls_sched.args`
and at least one load beside a save, truncate request, abort request, save,
truncation of a saved window, context drop and load abort. A one-gate
fault in a scratch copy of its release netlist after clock tree synthesis
(a NAND in the fan-in of the preemption counter pulses turned into a NOR)
was reported as 559 mismatches, the first in cycle 892. In a copy of
the `hb_cnu` netlist after clock tree synthesis, a NOR in the fan-in of the
integrity flag turned into a NAND was reported from the second cycle after
reset on (1,484 mismatches). The ingest's testbench was checked the same way
on an earlier netlist (an AND on `syn_rsp_data[5]` or on `syn_rsp_tag_err`
turned into an OR).

On the scheduler with the deadline guard, the testbench also compares the
load abort request (`load_abort_req`) and answers it as the context manager
would, and its windows have longer deadlines, because the guard truncates
most windows of the earlier traffic (478 of 580). The run fails unless it reaches these minimums:

| Seed 1729, 40,000 cycles | Minimum | Reached on the routed netlist of this tree |
|---|---|---|
| dispatches | 334 | 341 (28 resumes, 53 beside a save) |
| resumes | 14 | 28 |
| stop requests | 27 | 92 |
| truncations | 267 | 469 (8 of saved windows) |
| commits | 600 | 724 |
| truncate and abort requests | 1 each | 34 and 15 |
| saves and context drops | 1 each | 45 and 15 |
| load aborts | 1 | 6 (5 on a tag fault, the rest after a disable) |

The load abort that the guard asks for (`load_abort_req`) is raised in
none of these runs with seed 1729, so it has no minimum. A new window is
offered an engine only while its loading point is at least 470 cycles
away, so the point passes during its load only when its rank and second
window together rise by four within a load at the load bound (206 cycles),
or by two within a load beside a save at the save bound. The port is still
compared in every cycle.

### Mutants

`make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of the
tree and runs the test the row names. Every row is a deliberate test bug, a
one-line fault drawn by `dv/mutants/draw.py`, except m60 to m63, which
were written by hand. The table has 53 rows. A row leaves the table only
when its line is gone from the RTL, and a later draw then adds rows, so the
ids run from m01 to m63 with gaps.

29 rows are killed by their tests. m07 survives and is proved equivalent by
eqy on `hb_emem_rdnet`. m02 and m42 survive and are waived as equivalent,
the two waivers the table allows (see Waivers). m42 sets the stop-sent flag
of an engine's scheduler slot when the engine is released. The flag counts
only while the engine runs, an engine runs only after a reservation, and
every reservation clears the flag, so the fault cannot be seen from outside
the scheduler. eqy cannot show this on `hb_sched_engine` alone, where the
engine state is a free input.

The release run of `bash .ci/run` (see CI time) gave these verdicts, with
no row left unrun and no problem.

The deadline guard moved the lines of m37, m38, m40 and m42 and removed
none. A fifth draw (`draw.py --add 8 --units sched,ctx,cmt,csr`) added m43
to m50 over the scheduler, context manager, commit unit and register file,
four of them in control logic. Several tests fail on the tree with the guard
before any fault is applied (see the test plan's Mutants section), so m40
and the new rows name tests that pass on it. m39 and m41 still name
`top_save_beside_restore`, which stops on the load-time assertion, so the
context manager's rows fail as not run in `make mutants` until it passes
again. The verdicts on the tree with the guard are:

| Row | Unit | Fault | Test | Verdict |
|---|---|---|---|---|
| m37 | sched | period of a new window tied to 1 | `top_one_stream_144` | killed, frames differ from the model |
| m38 | top | ready delay line fed with 0 | `top_one_stream_144` | killed by the AXI4-Lite read assertion |
| m40 | sched | waiting count of the stop pick subtracts | `top_stop_lands_first` | killed, one decision differs from the rules |
| m42 | sched | stop-sent flag set at release | `top_one_stream_144` | survived, waived as before |
| m43 | csr | enable request ignores the written bit | `top_registers` | survived the test as it was, killed once it writes a zero to the disabled stream |
| m44 | cmt | context lane takes a window not offered | `top_guard_waiting` | survived `top_one_stream_144`, killed by `top_guard_waiting` (two frames missing) |
| m45 | ctx | the syndrome port's first client (the ring reads of a commit without an engine) granted only beside a load's request | `top_guard_waiting` | survived `top_one_stream_144` and `top_four_loads`, killed by `top_guard_waiting` (engine-less commit bound) |
| m46 | sched | truncation offer leads to an unused head state | `top_guard_waiting` | killed, one frame missing |
| m47 | ctx | marginal rows of a restore taken as decision rows | `top_preempt_resume` | killed by the load-time assertion |
| m48 | ctx | a save ignores the disable pulse | `top_disable_in_save` | survived, proved equivalent on the mutant by `hb_ctx_save_miter_fv` |
| m49 | sched | over-share streams in the within-share class | `top_preempt_resume` | survived `top_stop_lands_first`, killed by `top_preempt_resume` (dispatch-order assertion) |
| m50 | sched | stop pick never finds a candidate | `top_stop_lands_first` | killed, one decision differs from the rules |

m45 and m48 were run again alone. m45 is killed once its row names
`top_guard_waiting`, whose commit of a never-dispatched window reads the
ring with no load beside it. m48 cannot be seen, because the register file
clears a stream's enable in the same edge that raises its disable pulse.
Its miter harness puts the tree's `hb_ctx_save` and the mutated one behind
one whole `hb_csr` and proves all 21 outputs equal (173 s).

A sixth draw (`draw.py --add 8 --cap 2 --since d77c558 --files ...`, the
command is in the test plan's Mutants section) added m51 to m58 over the
lines that the soft syndrome input added or changed, at most two a unit.
No line of the register file or the variable nodes was drawn. The rows name
soft tests and were run with `run_mutants.py --all --only` on the tree with
the soft test fixes, after a run of the soft tests alone (38 passed):

| Row | Unit | Fault | Test | Verdict |
|---|---|---|---|---|
| m51 | ctx | code ring slot of a load read one round off | `top_soft_mixed` | killed, three frames of stream 0 missing |
| m52 | ing | every data beat taken as a confidence beat | `top_soft_packets` | survived, proved equivalent on the mutant by `hb_ing_parse_miter_fv` |
| m53 | eng | code rows refused while the engine is stopped | `eng_soft` | survived the test as it was, killed once the testbench checks the result of the window run between the save and the restore (200 iterations, expected 8) |
| m54 | ing | confidence word past the check count unmasked | `top_soft_packets` | survived, proved equivalent on the mutant by `hb_ing_parse_miter_fv` |
| m55 | eng | last soft prior word of a load not taken | `eng_soft` | killed, marginals differ from the model, also after its row moved to the folded SOFT loop |
| m56 | ctx | code rows taken from the hold buffer when it is empty | `top_soft_preempt_resume` | killed by the load checker |
| m57 | ctab | soft prior write enable inverted | `top_soft_registers` | killed, a SOFT_PRIOR read differs from the model |
| m58 | ctab | class words of an engine load taken from the SRAM | `top_soft_mixed` | killed by the code-table checker |

The run printed 6 of 8 run mutants killed and 0 problems, and each row's
test ran in 3 to 44 s. m52 and m54 change only code words that the code
ring never passes on. Their miter harness pairs the tree's `hb_ing_parse`
and the mutated one, each with its own `hb_ing_code` and one tracked bit of
the code ring's banks, and proves the read responses equal (16 s and 14 s).
It assumes that a read that passes the owner check finds the check count
its slot was written with, which the register file, the code tables and
the ring's clear at an enable keep, but which no proof or checker shows.

A seventh draw (`draw.py --add 1 --files rtl/top/hb_cmt.v,rtl/lib/hb_ram_2p.v
--since 40d1f8a`) added m59 over the lines of the context lane's two-port
bank. It ties that bank's busy bit high, so the output reader waits for the
bank forever. Its row names `top_guard_waiting`, whose never-dispatched
window is committed through the context lane, and `run_mutants.py --all
--only m59` killed it there with two frames of stream 0 missing (build
243 s, run 57 s).

Two rows were written by hand on the terms that the scheduler's new rules
add. m60 drops the share test from the stop pick's group choice, so a
window within its share over its deadline is stopped for an eligible
window, and `top_share_burst_legs8` kills it through
`a_share_only_urgent_or_owed`. m61 leaves running heads out of the lane
ranks, and `top_guard_lane_burst_330` kills it with 130 decisions that
differ from the rules. A first m61 that dropped the lane hold of a pair
survived `top_guard_lane_gap_burst`, `top_guard_lane_gap_pairs`,
`top_guard_gap_pair`, `top_guard_overload_pair` and
`top_guard_fold_loads`, so no test shows a case in which the hold matters
(see Known issues). The new rules moved two rows: m40 survived
`top_stop_lands_first`, whose victims the share test now protects, and
names `top_stop_leg_start`, which kills it with 36 decisions that differ
from the rules, and m46 follows its line to 193. These verdicts came from
`run_mutants.py --only` on a clean clone of the tree before the next fixes.

Two more rows were written by hand on the scheduler's next fixes, and m60
follows its line's new text, in which the share test yields only to a
heavier stream owed a leg. m62 lets a reservation keep the incoming flag of
a load aborted in that cycle, and `top_disable_abort_at_save_end` kills it
through `a_incoming_beside_save`. m63 lets a stream of the same weight lift
the share protection, and `top_share_burst_equal4` kills it through
`a_share_only_urgent_or_owed`, as `top_share_burst_legs8` kills m60. Rows
m14, m33, m37, m38, m40, m42, m49, m50 and m60 name the present numbers of
their lines. The CI run of this tree (see CI time) killed m40, m50, m60,
m62 and m63 with the tests named, m42 survived as waived, and m39 and m41
were killed by `top_save_beside_restore` with its three windows a stream.

A row whose resolution names a miter harness (`sby <name>:` in the table)
is proved by `make mutants` on the mutant itself: the runner writes the
mutated file with its module renamed, reads it beside the tree's RTL and
proves the harness with k-induction. Registers without a reset start at
zero on both sides. A row that is neither killed nor proved counts toward
the two waivers, and the runner fails past them.

Mutant copies build with `-fno-dfg` from a base copy that `make mutants`
builds first, so that a fault rebuilds only its own unit's files (see CI
time).

### Formal proofs

`make formal` runs ten harnesses: `hb_fifo` at two depths, the commit
arbiter, one check node, the prior converter, the schedule check, the read
port of the code tables, the dispatch selection, the ingest's code port,
the parser with the code ring, and the enable and disable pulses of
`hb_csr`. Every property is proved unbounded, with abc pdr for the FIFO,
the commit arbiter and the enable pulses, and k-induction of depth 2 to 6
for the others (bitwuzla, or Yices 2 for the two ingest harnesses). The
cover runs of the commit arbiter and of the enable pulses reach their
derived bounds, and the schedule check is proved at full size. A Verilator
run of each harness with its properties as concurrent assertions under
random stimulus passed as well. `make formal JOBS=2` on this tree passed
all 23 steps in 151 s on the shared machine.

### CI time

CI must finish within 100 minutes on a machine with two cores. One `bash
.ci/run` on a clean clone of commit f47b390, whose RTL, tests and CI scripts
are those of this tree (later commits change documents and the layout
configuration only), took 89 minutes 37 seconds pinned to two cores of the
8-core machine (`taskset -c 6,7`), with an empty home and so an empty
compiler cache, while layouts of the scheduler ran on the other cores. It
passed every step: lint, the 415 tests of the coverage step with the three
known failures, elab, the 23 formal steps and the 53 mutant rows (47
killed, m02 and m42 waived, m07, m48, m52 and m54 proved).

Mutant copies are built with `-fno-dfg`. Verilator's DFG optimizer numbers
its temporaries (`__VdfgRegularize_*`) across the whole design, so a fault
that adds or removes one renumbers them in every unit, and the copy then
misses the compiler cache for the whole top-level model (700 to 812 s on two
cores for four such rows). Without the optimizer a fault rebuilds only its
own unit's files, but the top-level simulation is 41% slower (45.5 s against
32.3 s of CPU for `top_four_engines`). So `make test` keeps the optimizer,
and `make mutants` builds a base copy of the unchanged tree with `-fno-dfg`
first and the mutant copies with the same option.

## Waivers

Every check that is waived, excluded or allowed to fail is listed here.

| Check | Waiver | Reason |
|---|---|---|
| Verilator lint | `UNUSEDPARAM` on names with the `HB_` prefix (`dv/lint/hb_waivers.vlt`) | every module includes the shared localparam files whole and uses a few of their names |
| Verilator lint | inline `UNUSEDPARAM` pragmas around the include of `hb_defs.vh` in 14 engine files, and inline `UNUSEDSIGNAL` pragmas in 19 places | the same includes, and signals that only the bound checkers and the scheduler trace read |
| `make coverage` | six RTL lines, one branch arm and one port range in `dv/cov/exclusions.txt`, each keyed on the code text of its line | default arms of state machines whose named states fill or cover every value, a hold state that the pipeline never enters, and reserved result bits tied to zero. Each has its reason in the file, and the report fails if a run reaches an excluded line or if an exclusion's text is missing or not unique |
| `make coverage` | the covergroup bins listed as not hit in the test plan (Coverage, Results) | each with the reason that no test hits it. Any other bin that is not hit fails the run |
| `make mutants` | m02 and m42 waived as equivalent, the two allowed. m07 is proved equivalent by eqy, and m48, m52 and m54 by miter proofs on the mutated file | see Mutants |
| `make test` | the tests in `dv/tests/known_issues.txt` are reported as KNOWN, except a crash or a missing verdict of the sharing check (`<test>_share_check`), which always fails | the fairness, deadline and commit lane misses listed under Known issues |
| timing | `set_false_path -from rst_n` when `hb_top` is timed | the reset port only reaches the two-flop synchronizer, whose release is timed |

## Known issues

Each line is a feature not built yet, a target not measured or missed, or a
weakness that no committed test shows. The failing tests are listed with
their reasons in `dv/tests/known_issues.txt`.

- The fairness target (each stream within 3% of its own weighted share over
  every 80,000 cycles at weights 1:2:4:8) is missed. `make perf-fairness`
  gives worst per-interval deviations of -22.4%, -11.6%, +6.7% and -4.7% at
  weights 1, 2, 4 and 8. Every stream is within 0.2% of its weighted share
  over the whole run, no heavier weight got fewer iterations than a lighter
  one in any interval, and the rule replay agrees with the scheduler in
  every decision. Beyond the swing of one leg and one quantum (about 16%,
  9.7%, 6.5% and 4.9%), the trace on the scheduler model finds legs run
  over share at leg boundaries and credit gained around each burst of
  deadlines, and no rule change removes them yet (Shares under saturation
  in the microarchitecture, and `perf_fairness_share` in
  `dv/tests/known_issues.txt`). The short run `top_fairness` (three
  intervals) gives +17.5%, +5.4%, -6.2% and +6.2%, and over its whole run
  stream 12 (weight 1) was served one leg of 8 over its share (+4.7%
  against 3%). Both verdicts are listed with their figures.
- The deadline target (no nominal window truncated or late over 2,000
  windows while one stream runs at its cap) is missed. `make perf-overload`
  on this tree truncates 5 of the 1,875 nominal windows and commits none
  late: stream 4 window 88 at 199 of 200 iterations, 5/37 at 196, 7/71 at
  189, 13/102 at 170 and 14/56 at 164, each committed 38 to 88 cycles
  before its deadline. Each was first offered an engine 709 to 3,422 cycles
  after it was ready, behind the other windows of a burst of sixteen
  streams in one phase, which no scheduler rule protects (Isolation in the
  microarchitecture). On the scheduler's timing model the same run
  truncates four of them (not stream 4's) and truncates the same four when
  the overloaded stream's windows end at once, so the model shows the
  overloaded stream adding no miss. On the RTL, `make perf-overload-quiet`
  repeats the run with stream 0's windows ending in their initial pass and
  compares the nominal misses of the two runs window by window. It
  truncates the same four (5/37 at 196, 7/71 at 193, 13/102 at 176 and
  14/56 at 168 iterations) and also stream 4 window 41 at 163, which the
  deadline run finishes in time, as the model's comparison does. Stream 4
  window 88 is truncated only with stream 0 overloaded, so on the RTL the
  overloaded stream adds one miss. That window needs the cap, and it was
  first offered an engine 709 cycles after it was ready with stream 0
  overloaded and 194 cycles after with stream 0 quiet, when it finished all
  200 iterations 527 cycles before its deadline. The four misses of both
  runs are those that the one-phase bursts cause alone, and the three
  verdicts of the comparison run are listed as known issues.
- The isolation arithmetic of the deadline guard closes only for a
  victim's save of up to 156 cycles (Isolation in the microarchitecture).
  At the save's proven bound under contention it does not close, and a
  window that needs the cap of 200 is then truncated up to 3 iterations
  short. A save of 80 cycles alone and the longest measured in the tests
  leave it closed.
- Below a `PERIOD` of 546 cycles (282 with one window a stream) the commit
  lane's points can lie before the windows are ready, and windows committed
  from the lane can then be late with no backpressure. The specification
  allows this range, and `top_guard_lane_burst_159` shows it (5 of 16
  windows late at a `PERIOD` of 159, listed in
  `dv/tests/known_issues.txt`). The lane tests at 330, 547 and the rated
  `PERIOD`, gap bursts included, commit every window by its deadline.
- Two proven bounds of the context path exceed the 200-cycle load
  allowance that the testbench asserts on every load and restore: a new
  window takes up to 206 cycles when four loads, a saturated input and
  commits without an engine back to back meet, and a restore up to 247
  when the three other engines save or restore beside context commits
  (Cycle counts in the microarchitecture). Soft loads and restores have
  the same two bounds, because the code reads run beside the event and
  context traffic. No test reaches either corner, and a test that did would
  stop on the assertion.
- The scheduler dispatches at most one window every third cycle, so four
  loads cannot start in consecutive cycles. `top_four_loads` and
  `top_soft_four_loads` start theirs within 9 cycles.
- `rtl/top/hb_top.v` holds 689 lines of logic, past the split size of about
  600. Its SRAMs are in `hb_top_mem`, and the rest is wiring and port maps
  of the units, which no cut shortens much.
- The ingest's layout block (`syn/hb_ing_ram.v`) ties the input modes low
  and leaves out the nine code ring banks, so the laid-out ingest is the
  hard-input one.
- A class with legs longer than 8 that runs beside the nominal streams
  takes away their protection: a victim with legs of 64 makes a waiting
  window's wait about 4,600 cycles, and a window of theirs that needs the
  cap then misses its deadline. No test runs such a class beside a window
  at the cap.
- An urgent window that finds no other stop candidate stops a window that
  its stream's balance covers. That window has no credit left once it is
  saved, so it can miss a deadline that it would have met unstopped.
  `top_stop_covered_urgent` forces this stop, but its victim resumes on the
  engine that the urgent window frees at once, so no test shows the late
  victim.
- A dispatch to an engine that has just gone idle waits up to 5 cycles for
  windows and top-ups still on their way into the selection.

- The latest start charges ceil(N / 8) legs of 43 cycles. A leg that a
  solution ends early when more than one solution is asked for (S > 1) is
  followed by a dropped check phase of 28 cycles and one more leg, which
  that count does not charge, so such a window can need more than the
  latest start allows. Found by reading the cost model, no test runs it.
- The nominal streams of the sharing runs (0.5% error, S of 4, legs of 8)
  average about 12 iterations a window, so they load the engines less than
  the 25 iterations the deadline target assumes.
- The accuracy target is met with no logical failure on either side, so the
  run cannot tell the design from the floating-point model at 0.5%. The same
  run at 1% (`hb_accuracy.py --p 0.01`) also gave 0 and 0, and the models
  alone at 3% on 200 windows gave 15 bit-exact and 18 floating-point
  failures in 20 streams.
- The routed scheduler meets setup at the slow corner by 0.205 ns. Its
  detailed routing has moved the worst slack by up to 0.42 ns from the
  figure after global routing (see Layout), and the 0.4 ns margin of its
  setup repair covers what was seen in three layouts, not a bound, so
  another run of `make pnr` on the scheduler can still miss setup.
- Hold repair still pads paths that already meet hold, because the flow's
  margin is 0.2 ns (0.4 ns for the ingest after global routing). The placed
  `hb_cnu` of `make synth` (-0.84 ns of setup on its `cnu_in_v2c` paths)
  was taken with the earlier port constraints and has not been run again.
- The scheduler's gate-level traffic with seed 1729 never makes the guard
  ask for a load abort (see Layout).
- Hold fails before clock tree synthesis at SRAM data inputs (0.81 ns in the
  engine and in the shared part), because the macros ask for a long hold
  time. The flow's hold repair has been run only in the layout of the
  syndrome ingest, where every path, the macro's data inputs included, ends
  with at least +0.2 ns. The engine's macros have not been through it.
- The engine and the shared part are timed apart, so a path that crosses an
  engine port is not checked as a whole.
- No top-level test runs on a synthesized netlist of `hb_top` (about 1.5
  million cells). The gate-level tests run on the layout netlists of
  `hb_cnu`, `hb_ing_ram` and `hb_sched` only, and all three leave reset
  from an X start with every output known and equal to the RTL.
- `make synth` took 76 minutes on the shared 8-core machine beside the
  layout runs, longer than the hour aimed at. The engine's flat synthesis
  sets the pace.
- `bash .ci/run` took 89 minutes 37 seconds on two cores with an empty
  compiler cache, about 10 minutes inside the 100 allowed (see CI time).
  Verilator's hierarchical blocks would confine a mutant's rebuild
  further, but the top-level testbench reads engine signals and writes the
  V2C RAM through the hierarchy, and the unit checkers bind to internal
  signals.
- No test reaches a case in which the commit lane's hold for a pair's
  second window matters. The RTL with the hold removed passed
  `top_guard_lane_gap_burst`, `top_guard_lane_gap_pairs`,
  `top_guard_gap_pair`, `top_guard_overload_pair` and
  `top_guard_fold_loads`, so the hold and `a_engineless_pair` rest on the
  model's unit test alone.
- The miter proof of mutants m52 and m54 assumes that a code ring read
  that passes the owner check finds the check count its slot was written
  with. The register file and the code tables keep this, but no proof or
  checker shows it (see Mutants).
- The coverage bin of a code ring tag error is not hit. The three
  `top_soft_disable_*` tests disable a soft stream while its codes are
  read, but a disable neither clears the ring nor changes the epoch, so
  every read passes its tag, and only an injected fault could reach the bin.
- The proof of the schedule check leans on supporting invariants that name
  the check's registers, and it leaves out the graph comparison with the
  active copies.
- Mutants m02 and m42 are waived as equivalent, the most the table allows.
  eqy crashed on the flattened `hb_emem` for m02, and m42 is equivalent
  only in the block, not in its own module (see Mutants).
- `top_four_finish` fails when four engines reach DONE more than 4 cycles
  apart. It reaches DONE on all four in one cycle, but a load that moves by
  a cycle would keep it passing with fewer engines in that cycle.
- `top_context_tag` switches every assertion off from its deliberate flip of
  an owner record until the record is cleared, because Verilator cannot
  switch off one assertion alone.
- No test injects a tag fault into a save's copy or into a truncation, or
  a disable into the record read of a preempted window's truncation, so
  those lines of `hb_ctx` and the context lane's drop after its commit
  request in `hb_cmt` are not reached. The test plan's Coverage section
  lists them with the 17 covergroup bins that no test hits.
