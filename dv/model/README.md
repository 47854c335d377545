# Reference model

The model is written from *Humpback-BP microarchitecture* and *Humpback-BP
interface* alone, without reading the RTL.
`hb_engine.py` is bit-exact for everything an engine writes (edge banks,
marginals, decisions, result fields). The stream and top-level parts
(`hb_stream.py`, `hb_top_vectors.py`, `hb_top_special.py`) predict frames and
error-log entries at transaction level. `hb_sched_model.py` holds the
scheduler's rules (deficit, latest start, dispatch classes, preemption and
truncation) and a timing model around them that plans the sharing scenarios.

| File | Contents |
|---|---|
| `hb_formats.py` | prior conversion (exact, high-precision logarithm), message codes, G(z) |
| `hb_codes.py` | test codes, schedule rows, the commit check |
| `hb_engine.py` | phases, gamma hash, relay stop rules, access-port words |
| `hb_float.py` | floating-point sum-product with the same legs and stop rules |
| `hb_gf2.py` | galois checks: events reproduced, logical operators, logical failure |
| `hb_noise.py` | phenomenological noise source, and the soft readout with its code bins and host table |
| `hb_stream.py` | ingest, windows, carry, frames |
| `hb_sched_model.py` | scheduler rules, their timing model with the ingest's input port, and the earliest-deadline estimate that picks round periods |
| `hb_sched_trace.py` | replay of the `hb_sched` port trace through the rules |
| `hb_fair_trace.py` | the fairness run on the timing model, with each stream's iterations and waits per interval sorted by cause |
| `hb_top_share.py` | sharing scenarios: latest start, weight change, saturation, overload |
| `hb_share_check.py` | checks after a sharing run: decisions, timing-dependent frames, counters, shares, rings |
| `hb_top_special.py` | scripted top-level scenarios: packet errors, class rewrite, refused graphs, stale schedule |
| `hb_top_host.py` | host-only scenarios: every register, a write into a busy copy |
| `hb_top_faults.py` | directed scenarios: disables mid-packet and mid-commit, an integrity abort, late windows, refused strobes |
| `hb_top_axil.py` | overlapping host writes and reads on independent channels |
| `hb_top_random.py` | all sixteen streams with their own periods, jitter, dropped rounds and consumer backpressure, and streams drawn for short deadlines |
| `hb_top_context.py` | the context path: four loads together, saves beside restores, owner checks after the hand-over, disables in a save or a restore, epochs behind a full output bank, class switches, truncations next to a window's end |
| `hb_top_guard.py` | deadline guard scenarios on the stop-rule machinery, their timeline in the timing model, and the checks of their runs |
| `hb_top_offer.py` | trains of window announcements two cycles apart beside idle engines, optionally after a phase of windows committed without an engine |
| `hb_top_csr.py` | counter reads and clears against their increments, errors raised in one cycle, late windows under output backpressure, windows due too soon for an iteration |
| `hb_vectors.py` | command line for `.evec` and `.tvec` files |
| `hb_accuracy.py` | logical failures of the engine (or the bit-exact model) and the float decoder on the same noise, on hard or soft input |

## Running it

```sh
python3 dv/model/hb_vectors.py dv/tests/cases/eng_288_basic.json -o build/vec/eng_288_basic.evec
python3 dv/model/hb_vectors.py dv/tests/cases/top_four_engines.json -o build/vec/top_four_engines.tvec
python3 -m unittest discover -s dv/model
```

Any failure (a case whose expectation does not hold, a converged frame that
does not reproduce its events, a scenario whose timing assumptions cannot be
met) exits non-zero. The scenario's JSON `format` field selects `.evec` or
`.tvec`.

Frames received by the top-level testbench can be checked over GF(2) against
the scenario's own events, with each frame's carry taken from the previous
received frame of its stream. The file holds `FRAME` records in the vector
format.

```sh
python3 dv/model/hb_vectors.py dv/tests/cases/top_four_engines.json --check-frames received.txt
```

## Case files

Engine cases give the code (`288`, `144`, `small`, `deg2`) and basis, the
class (`priors` as probabilities or binary32 hex strings, `offset`, `gamma0`,
`gamma_table`, `leglen`), the window fields of WIN0 and WIN1, and either
`noise` (`p`, `q`, `seed`) or explicit `events`. `snapshots` lists the
iterations whose C2V, V2C and marginal words are written out. `expect` states
what the case is meant to show (`iterations`, `legs`, `min_legs`,
`solutions`, `unconverged`, `zero_exit`, `iterations_at_cap`,
`solution_at_leg_end`, `erasure_changes_decode`), and the generator fails
when the model disagrees. With `--search N` it prints the first noise seed
from the case's own that meets `expect`. The seeds of
`eng_cap_solution.json`, `eng_budget_cap200.json` and `eng_erasure.json`
come from such a search.

`erasure_changes_decode` decodes the same syndrome again without the
erasure flags and compares the iteration count and the committed decision,
so it tells whether the prior replacement matters for that window.

A soft case sets `"soft": true` in its window, gives the class a
`soft_priors` table (16 probabilities, or `{"separation": s}` for the host
table of that readout) and gives `codes`. The codes of the real checks come
from the soft readout of the case's noise (`"source": "readout"`, with
`separation` in place of `q` in `noise`), from a sweep with code
(c + 5t) mod 16 (`sweep`) or from a seed (`random`). `padding` sets the
codes of checks m to 143: a fixed code, `same` (the source runs on through
them) or `random` from `padding_seed`. Soft cases may expect `codes_cover`
(every code 0 to 15 gives some measurement variable its prior),
`soft_changes_decode` (the same window decoded as a hard window differs),
`padding_codes_ignored` (padding codes of 0 and of 15 decode the same) and
`infinite_entry_erased` (an infinite table entry is looked up in an erased
round). In a stop case `scrub` may give `codes_seed` for the codes of the
window that runs between the save and the restore.

A case with `"cycle_budget": true` also gets an `EXPECT_MAX_CYCLES <n>`
record after `EXPECT_RESULT`. The engine must go from START to DONE in at
most n cycles, where n is the window budget less the load:
72 per iteration, 43 per leg initial pass and 64 for the final scan and
hand-over. At the cap of 200 with legs of 8 that is
200 x 72 + 25 x 43 + 64 = 15,539.

Top-level cases name a `scenario`. `streams` programs the listed classes and
streams, feeds each stream from the noise source with the listed drops, and
picks the round period from the scheduler model. `packet_errors`,
`class_rewrite`, `refused_graph` and `stale_schedule` script their host
accesses and packets in `hb_top_special.py`, and `registers` and
`copy_busy` in `hb_top_host.py`.

Where packets are given at fixed cycles after host records, the model
takes at most 40 cycles per host access (`HOST_ACCESS_MAX`) and places the
packets after that bound. Host waits that must end after some traffic count
only the waits themselves, so a faster host never gets ahead of the
packets.

`stale_schedule` decodes one window of a stream on copy A of class 0,
disables the stream, commits another graph into copy B and then a third one
into copy A, and enables the stream again. Every later window must be
decoded on the third graph. The generator decodes the same rounds on the
first graph too and fails if the first frame would come out the same, so the
scenario can tell a skipped schedule load. The GF(2) check of received
frames starts each stream's carry again at window 0.

## Vector files

The generator writes text files into the build folder, one record per line,
with `#` starting a comment line. Numbers are hex without `0x` unless marked
dec.

Engine vectors (`.evec`) hold one or more cases:

| Record | Meaning |
|---|---|
| `CASE <name>` | starts a case |
| `W <addr hex3> <data hex16>` | access-port write before start, in file order |
| `START` | start pulse |
| `EXPECT_RESULT <iterations dec> <legs dec> <solutions dec> <unconverged 0/1> <zero exit 0/1>` | result fields at DONE |
| `EXPECT_MAX_CYCLES <n dec>` | cycles from START to DONE, at most n |
| `EXPECT_COMMIT <b dec> <h dec> <data hex12>` | committed decision word b, half h (read at 0x500 + 2b + h) |
| `EXPECT_C2V <iteration dec> <lane dec> <slot dec> <addr dec> <data hex16>` | C2V bank word after the check phase of that iteration |
| `EXPECT_V2C <iteration dec> <lane dec> <slot dec> <addr dec> <data hex16>` | V2C bank word after the variable phase of that iteration (0 is the first initial pass) |
| `EXPECT_MARG <iteration dec> <lane dec> <b dec> <data hex16>` | marginal written by the variable phase of that iteration |
| `WX <row hex2> <data hex>` | wide-port write before start, beside the access-port writes (the code rows 0xC0 to 0xC7 of a soft window, check c's code in bits 4c+3 to 4c) |
| `END` | ends a case |

Top-level vectors (`.tvec`) hold one scenario:

| Record | Meaning |
|---|---|
| `REG_W <addr hex4> <data hex8> <resp dec>` | host write, waits for B, response 0 OKAY or 2 SLVERR |
| `REG_R <addr hex4> <data hex8> <mask hex8> <resp dec>` | host read, compares the masked data |
| `WAIT <cycles dec>` | the host waits |
| `TIMING <stream dec> <period dec> <jitter dec>` | round period and uniform jitter of a stream in the readout controller |
| `ROUND <stream dec> <round dec> <drop 0/1> <beats dec> <tlast beat dec> <tdest hex>:<data hex16> ...` | one round, sent in stream order at the stream's period, skipped when dropped |
| `PKT <cycle dec> <beats dec> <tlast beat dec> <tdest hex>:<data hex16> ...` | one packet offered no earlier than that cycle after reset |
| `FRAME <stream dec> <beats dec> <beat hex16> ...` | expected frame, in order per stream, with the late and truncated bits (header bits 50 and 51) masked unless `CHECK_LATE` or `CHECK_TRUNC` is given |
| `ERR <code dec> <stream dec> <detail hex4 or *>` | expected error-log entry, compared as a multiset at the end |
| `DONE_AFTER <cycles dec>` | the scenario ends when every frame has arrived and at least this many cycles have passed |

Host records run in order in one thread and packets in another. The model
picks round periods long enough that no ring overflows, and scenarios that
need ring-full or other timing-dependent behaviour use `PKT` records at fixed
cycles.

## Directed fault scenarios

`hb_top_faults.py` holds scenarios that aim at one corner of the interface
each. They place packets at fixed cycles (`PKT`) and let the host wait for
an event in the testbench instead of a cycle count, so the disable or the
corruption lands at the same point of the traffic on every run.

| Scenario | What happens | Expected by the model |
|---|---|---|
| `disable_midpacket` | a round stalls 1,000 cycles after its header and first data beat, the host disables and enables the stream in the gap | that round is logged `DISABLED`, the next round starts a new sequence at epoch 2 |
| `integrity_abort` | window 0 of a pinned class runs to its cap while windows 1 and 2 queue, then a V2C word of window 1 gets the invalid tag | no frame for windows 1 and 2, `INTEGRITY` with detail 1, the stream halted until it is enabled again, the other stream unchanged |
| `disable_at_announce` | the last beat of a stream's eighth round waits `stall` cycles, and the host's write of 0 to `ENABLE` is aimed `write_offset` cycles after the beat before it, so that the stream reads disabled from the cycle in which window 0 is announced | window 0 never dispatched, no frame, `WINDOWS` 0, nothing logged |
| `disable_commit` | the host disables a stream 30 cycles after a window reaches DONE, or (with `side` given per stream) a few cycles before or after the commit cycle of that window | no frame for that window when the disable comes first, its frame when the commit comes first, no later frame, `WINDOWS` counting the frames that leave |
| `late` | `PERIOD` is 16, so every deadline passes before the window can finish, and the stream is loose | every frame late and truncated and equal to the model cut where it ended, `WINDOWS`, `MISSES` and the `DEADLINE` entries equal to the window count |
| `axil_strobes` | writes with every strobe other than `4'hF`, reads and writes of unmapped addresses | SLVERR, register unchanged, unmapped reads return 0, nothing logged |

These scenarios use records on top of the ones the model always writes:

| Record | Meaning |
|---|---|
| `STALL <cycles dec>` | inside the beat list of `PKT` or `ROUND`, before a beat, holds `s_axis_tvalid` low for that many cycles first |
| `REG_WSTRB <addr hex4> <data hex8> <wstrb hex1> <resp dec>` | host write with the given strobes |
| `WAIT_BEATS <stream dec> <beats dec>` | the host waits until the testbench has sent that many beats of packets whose header beat has `s_axis_tdest` = stream |
| `WAIT_ENGINE <RUN or DONE> <stream dec> <wseq dec> <cycles dec>` | the host waits until an engine enters RUNNING (or DONE) with that window in its WIN0, then waits the given cycles |
| `CORRUPT_V2C <stream dec> <wseq dec> <lane dec> <slot dec> <addr dec> <round dec>` | the host waits as for `WAIT_ENGINE RUN`, then the testbench writes exn `2'b11` into byte `round` of that V2C word in every cycle while the engine still runs the window |
| `CHECK_LATE` | header bit 50 is compared too, for every frame of the scenario |
| `CHECK_TRUNC` | header bit 51 is compared too, for every frame of the scenario |
| `WRITE_AT_BEAT <stream dec> <beats dec> <offset dec> <addr hex4> <data hex8>` | host write whose address and data handshake is aimed at the given cycles after the cycle in which `s_axis` took that beat (counted from 1) with `s_axis_tdest` = stream, both channels in one cycle and every ready taken at once |
| `ANNOUNCED_AT_DISABLE <stream dec> <wseq dec>` | the window's `win_valid` at the scheduler must show in the first cycle in which its stream reads disabled |
| `DISABLE_EDGE <stream dec> <wseq dec> <FRAME or NONE>` | the side of the commit edge the disable must reach. With `FRAME` the window's commit comes before the cycle in which the commit unit sees the stream disabled, and with `NONE` the window leaves no frame and the disable came at most 64 cycles after its engine reported done. |

The `CORRUPT_V2C` write is repeated because the variable phase rewrites
every V2C word of a used edge in each iteration. It stops as soon as the
engine leaves RUNNING, and the next window on that engine overwrites the
word in its first initial pass.

The sharing scenarios add three more:

| Record | Meaning |
|---|---|
| `LOOSE <stream dec> <first wseq dec> <count dec> <beats dec>` | the stream's frames depend on timing, so the scoreboard compares only the window sequence and the length, and `hb_share_check.py` checks the content after the run |
| `ERR_OPTIONAL <code dec> <stream dec>` | log entries of that code and stream may appear any number of times |
| `DUMP_R <addr hex4>` | host read whose value the testbench prints as `DUMP <addr> <data> <resp>` for the checks after the run |

## Sharing runs

A case with `"share_check": true` runs with `+sched_trace=<file>`, and the
monitor `dv/tb/hb_sched_trace.sv`, bound into `hb_sched`, writes every
scheduler input and decision with its cycle. `hb_sched_trace.py` replays
the inputs through the rules and compares each dispatch (stream, engine,
resume), each stop request (engine), each truncation request and each commit
without an engine. The specification fixes the order but not the latency,
so a decision is accepted when the rules made it in any of the 8 cycles
before it (`SELECT_LATENCY`), and a decision still missing after 8 cycles
fails. A commit without an engine counts its 8 cycles from the point at
which the lane is free, and the count starts again when the head's point
moves later (its rank fell) before it is offered.

A frame of a loose stream is decoded again by the model, stopped after the
iteration count in its header when its truncated bit is set. A truncated
frame with 0 legs must be the zero frame of a window that never reached an
engine, and the next window's carry then takes the fold of its round 0 to 3
events. Counters are read with `DUMP_R` and compared with the trace
(`ITERATIONS`, `PREEMPTIONS`), the received frames (`WINDOWS`,
`UNCONVERGED`, the late flags) and the replayed deadlines (`MISSES`).

The saturation scenario prints, for every 80,000-cycle interval from the
cycle the last stream has its first window ready, each stream's share of
the iterations, its weighted share and both deviations. It fails when a
stream is more than 3% of its own weighted share away.

## Deadline edges

`deadline_edges` (`hb_top_edges.py`) runs its windows one at a time on
engine 0 while the consumer holds its frames, first those of one all-zero
stream and then the pairs of a gap stream (packets with a gap of four, so
two windows are ready at once with one deadline). The deadlines lie beyond
the dispatch limit, so every window gets an engine. The first `fill`
windows fill engine 0's four frame slots, and each later window waits in
DONE until its `RELEASE_FRAME` lets one frame out. `releases` gives for each
later window (for each pair, first and second) `NOW` or the offset of its
commit from its deadline, and `null` for the second of a pair in
`second_never_dispatched`, whose first window is held past the shared
deadline. The first gap pair carries one data error (`data_errors`, as
packet and qubit), so its first window runs an iteration. A second phase,
after the consumer goes on, first runs three streams
for 40 iterations beside a weight-8 stream that keeps its credit, so they
end in the same debt. Blockers then hold the engines, the next windows of
the three streams wait in the third class, and other windows are made ready
just before a blocker's engine goes idle. The ready times of this phase
were placed from the idle times that an earlier RTL run traced, because the
scheduler model is not cycle-exact here.

| Record | Meaning |
|---|---|
| `EXPECT_DEADLINE_EDGES <offset dec> ...` | fail unless a window was committed at each of these offsets from its traced deadline, and unless every late window has its own `DEADLINE` entry |
| `EDGE_WINDOWS <label> <stream dec>:<wseq dec> ...` | fail unless one of these windows was committed within two cycles of its deadline |

With `"edf_edge": true`, `hb_share_check.py` fails unless some dispatch
found a window ready in the two cycles before its engine went idle, beside
an older window of the same class with a later deadline (and, in the third
class, which orders by debt first, the same debt). The replay decides which
of them had to go first.

## Overlapping host accesses

`axil_overlap` writes groups of host accesses that the testbench issues on
independent AXI4-Lite channels. Within a group the writes keep their order
among themselves and so do the reads, but a read may overtake a write. The
model therefore gives a read of a register written in the same group two
accepted values, the old and the new one. The schedule window is SRAM, so
the model never reads a schedule word before its first write.

| Record | Meaning |
|---|---|
| `AXIL_GROUP` | starts a group |
| `AXIL_W <addr hex4> <data hex8> <wstrb hex1> <resp dec> <order>` | a write in the group. Order `A` offers the data after the address handshake, `D` the address after the data handshake, `S` both in one cycle and `R` each channel at its own random time. |
| `AXIL_R <addr hex4> <data hex8> <alt hex8> <mask hex8> <resp dec>` | a read in the group, whose masked data must equal data or alt |
| `AXIL_POP` | an `ERRLOG` read in the group, whose entry joins the final error-log comparison when it is valid |
| `AXIL_END` | ends the group, and the host waits for every response of it |
| `EXPECT_OVERLAP` | fail unless every kind of meeting request was seen at least once |

## Random streams

`random_streams` enables all sixteen streams over the four classes. The
scenario seed draws each stream's rate, cap, S, seed, weight, first sequence
number, round count, period and jitter, and places one run of dropped rounds
on each stream named by the `gaps` list. The model widens the period of any
stream whose ring would pass 12 rounds or whose window would end after its
deadline, and programs `PERIOD` with the period it keeps.

| Record | Meaning |
|---|---|
| `CONSUMER <percent dec>` | the correction consumer is ready in that share of cycles (the `+ready` plusarg overrides it) |
| `CONSUMER_NO_STALL` | the consumer leaves out its long random stalls, and the run fails if `m_axis_tready` is low while `m_axis_tvalid` is high |
| `EXPECT_ENGINES` | fail unless every engine entered RUNNING during the pass |

`random_stops` draws its streams from the seed and runs them as a stop-rule
scenario (`hb_top_stops.py`), so the sharing checks read the same drawn
streams. `draw` gives the number of streams, how many have weight 8
(`heavy`, the others take `weight` from a range), how many are fed at
`random_rate` (the others at `rate`), the range of round periods, each of
which is also the stream's `PERIOD`, the spread of the first rounds and the
sizes of the gaps, each placed on one stream after its first window. Every
stream sends its first seven rounds in one burst (`burst`) and the rest one
period apart. With the short deadlines most windows are truncated or
committed without an engine, so every stream is loose. The deadline entries
can fill the log before a gap is logged, so gap entries are optional there.
`period_writes` lists writes of a stream's `PERIOD` that land after the
rounds before `round` were sent and before that round, in the order given.

With `resume_first` the sharing check asks for a `_resume` verdict. It needs
at least one resume offered two cycles after the end of its stream's save on
the port, which is the first cycle in which the head shows preempted, with
the window at least its resume cut-off and less than the new-window cut-off
of its rank from its deadline, so that the run shows the two cut-offs apart. The cut-offs use
the rank that the replay logs for the cycle in which the offer was made, and
with a second window the running and loading guards of such a pair. Each
such resume is printed with its distance to the deadline, its rank and both
cut-offs.

## Accuracy run

`hb_accuracy.py` without `--eng-bin` compares the bit-exact and float models
alone. With it, every window is written as an engine case, run on the engine
testbench in `--jobs` parts and checked bit-exact, and the logical failures
are scored from the committed words that the testbench read from the engine
(`+commits=<file>`, one `COMMITTED <case> <result hex6> <word hex12> x72`
line per case).

```sh
python3 dv/model/hb_accuracy.py --eng-bin build/eng_tb/Vhb_eng_tb --build build/perf --windows 2000
```

With `--separation s` the run is on soft input. Every window carries its
codes and is loaded as a soft window, the float model takes the exact
readout LLRs, and the bit-exact and float models also decode the same
rounds as hard windows, whose failure counts are printed beside the others.
The class's measurement prior is then the readout's flip probability.
`make perf-accuracy-soft` runs it at 3% data error and s = 3.76.

## Soft readout

`hb_noise.SoftNoise` draws the data errors as the hard source does and
reads every check bit from one of two unit-variance Gaussians whose means
are s apart: a 0 reads as x from N(+s/2, 1), a 1 from N(-s/2, 1), and
the hard outcome is 1 when x < 0. A measurement is therefore read wrong
with probability Phi(-s/2), for example 3.0% at s = 3.76 and 2.3% at s = 4.
The readout LLR is ln(P(x | 0) / P(x | 1)) = s x, and the probability that
the hard outcome is wrong given x is 1 / (1 + e^|s x|), so |s x| is the
exact prior of that measurement variable, which the float model uses.

The code of a readout is floor(|LLR|) for |LLR| below 15 and 15 above, so
each of codes 0 to 14 covers an LLR interval of width 1 (4 prior LSBs).
Entry k of the host table is the probability that a measurement with code
k is wrong, averaged over the bin as readouts fill it:

    p_k = P(wrong and code k) / P(code k),

computed in closed form from the normal distribution (conditioned on a 0,
a readout with |x| in [a/s, b/s) is wrong when x < 0). The entries come out
close to 1 / (1 + e^(k + 1/2)), nearly independent of s, and code 15 gets
the tail above 15, which the converter saturates at 63 (15.75). Entries
are written as binary32 and converted like every prior. In the last four
rounds of an accuracy stream the readout is perfect, with every |LLR| at
40 (code 15).

## Context path

`hb_top_context.py` places packets at fixed cycles as `hb_top_preempt.py`
does and leaves the timing of saves, restores and loads to the design. The
testbench traces every load (dispatch to start or resume), save (stop to
release) and commit from a context or of a never-dispatched window, and the
scenarios ask for what must have happened with the records below. The load
checker `dv/tb/hb_load_chk.sv` asserts the 200-cycle load allowance on every
load of every test.

| Scenario | What happens | Expected by the model |
|---|---|---|
| `four_loads` | Four classes of four graphs get new priors in their shadow copies. Once seven rounds of each stream are in, the host commits the four classes and the last rounds follow right after. | every frame on the new copies, and at least one first frame that the old copy would decode otherwise |
| `context_overlap` | Over-share windows are stopped for eligible ones, optionally with a class commit once a window of it is saved (`class_commit`) and targets saved past their deadline (`truncated`). | frames of the uninterrupted decode, windows of `new_streams` on the new copy, targets committed from the state at a leg boundary in `stop_range` |
| `tag_after_handover` | the owner record of a saved window is flipped right after the commit unit takes it at its deadline | no frame for the window, `TAG_MISMATCH` with its sequence, the stream halted |
| `disable_in` | a disable while the target's context is saved (`during` = `SAVE`) or restored (`RESTORE`), while its window runs (`RUN`), loads beside another window's save (`LOAD`) or is committed without an engine (`CTXC`, `FOLD`), then an enable and a new sequence | no frame and no entry for the old window (a `DEADLINE` entry is optional after a commit without an engine), the new epoch from a zero carry |
| `halt_in` | a round `HALT_GAP` (100) ahead of the expected number arrives `halt_after` cycles after the target's only window is ready, while the window runs (`during` = `RUN`) or waits behind four long windows that hold the engines (`WAIT`) | `SYNC_LOST` with detail 100, no frame and no `WINDOWS` count for the window, the stream halted with its window retired in `SSTATUS`, `ITERATIONS` as traced for a run and 0 for a wait |
| `epoch_full_buffer` | the consumer holds every frame until the target's finished window waits in its engine, then a disable, an enable and a new sequence | the old frames before the held window, none from it on, the new epoch from a zero carry |
| `class_switch` | the target's weight and class (same graph, other priors) are written while its window `after` runs | windows up to `after` on the old class, later ones on the new class, and at least one frame that the new class changes |
| `trunc_meets_end` | pinned windows run to their cap with deadlines placed across the last iteration | the cap's frame with the truncated flag clear, or a cut with it set |
| `disable_beside_load` | The `disabled` stream's pinned window starts on one engine, and the `loading` stream's window becomes ready just after. The host disables the first stream `disable_delay` cycles after the second one's dispatch. | no frame for the disabled window, the other window's frame as usual |

A `disable_in` case gives the cycles of its `DISABLE_IN` record as
`disable_cycles`, `aborted_in_load` adds `ABORTED` to it and `abort_at_save_end` adds
`AT_SAVE_END`. With `carry_check` the generator fails unless every carry
the old window could leave (its uninterrupted decision, the decision kept at
each leg boundary of `stop_range`, or the fold of its events for `FOLD`)
would change the new epoch's first frame, so the test can tell a carry that
leaked into the new epoch. For `RUN` the window must need its cap and run
at least 2,000 cycles past the disable. `relax_period` writes the largest
`PERIOD` before the enable, so the new sequence has no deadline.

A frame that may or may not leave (an old epoch's window from the earliest
possible hold on) is marked optional, and the GF(2) check of received
frames skips it where the received window sequence shows that it never
left.

| Record | Meaning |
|---|---|
| `EXPECT_BESIDE <kind>:<stream or *> <kind>:<stream or *> [OTHER_COPY or WITHIN_TWICE]` | Two activities of different streams overlap in time. A kind is `LOAD`, `RESTORE`, `SAVE`, `CTXC` (commit from a context) or `FOLD` (commit of a never-dispatched window). `OTHER_COPY` asks for the two copies of one class, and `WITHIN_TWICE` for each of the pair in at most twice the cycles of the shortest activity of its kind. |
| `CORRUPT_CTX_TAG_HANDOVER <stream>` | as `CORRUPT_CTX_TAG`, with the flip in the cycle after the commit unit takes the stream's window |
| `DISABLE_IN <kind> <stream> [<cycles>] [ABORTED]` | the host disables the stream as soon as its window's save, restore, run (`RUN`, once it has run more than the cycles), load beside a save (`LOAD`) or commit without an engine (`CTXC`, `FOLD`) is seen, waiting the cycles first for any kind but `RUN`, and the disable must land inside it. With `ABORTED` (a `LOAD` only) the load must end without a start pulse, and no engine may run the stream until it is enabled again. With `AT_SAVE_END` as well, the load must end in the first idle cycle of its engine after the save beside it. |
| `WAIT_LOAD <stream> <wseq> <cycles>` | the host waits until the window is dispatched as a new window, then the cycles |
| `DISABLE_BESIDE_LOAD <disabled stream> <loading stream>` | The disable of the first stream lands in a load of the second stream's new window, at least two cycles before its start pulse, and the load starts. The first stream's window last started, before the disable, on another engine. |
| `HALT_IN RUN <stream>`, `HALT_IN WAIT <stream> <wseq>` | The rise of the stream's halted flag must land in a run of its window, which must then end as a run does after `DISABLE_IN RUN`. For `WAIT` the window must be announced before the halt and never dispatched. |
| `READ_ITERATIONS <stream>` | the host reads `ITERATIONS` and compares it with the iteration ticks traced while engines ran the stream |
| `CONSUMER_HOLD`, `CONSUMER_GO` | the consumer takes no beat until the host lets it go |
| `RELEASE_FRAME <stream> <wseq> <offset or NOW>` | once an engine holds the window in DONE, the held consumer takes exactly one frame, at once or timed with the release-to-commit cycles of the release before so that the window is committed at its deadline plus the offset |
| `WAIT_HELD <stream> <cycles>` | the host waits until an engine has held the stream's finished window in DONE that long |
| `EPOCH_CUT <stream> <frames>` | the first frames of the stream are its old epoch's, and from the held window on they must not leave |
| `TRUNC_MEETS_END <stream> <wseq> <iterations>:<legs> ...` | the window's own end (first pair, truncated flag clear) or a cut (other pairs, flag set) |
| `EXPECT_MEETS_END <n>` | at least n of those windows end on their own after a truncation request reached their engine |

Engine cases with `"truncate": {"meets_end": true}` place the request in
the last iteration or in the final scan of the window, and expect the
uninterrupted result with the truncated bit clear. A stop case may expect
`saves_solution` (whether a solution is kept at the stop) and
`commits_saved` (the window commits the decision it saved), and
`stop_lands` may also be `solution_before_stop`. `EXPECT_SAVE` records name
only the kept decision that a save keeps: the best solution once one is
kept, else the best unconverged decision.

## Deadline guard

`hb_top_guard.py` builds its scenarios (`"scenario": "guard"`) with the
stop-rule scenario of `hb_top_stops.py`, so rounds go out at each stream's
`first` cycle and `spacing`, with an optional `pause` before a round, and a
stream may drop rounds (`drops`, which makes a packet with a gap complete
two windows). On top of that a case may give:

| Field | Meaning |
|---|---|
| `place` | `stream`, `phase` (`check`, `variable` or `scan`) and `iteration`: the generator sets that stream's period register so that the truncation request of its window 0 falls at the start of the check phase after that iteration, in the middle of its variable phase, or in the final scan after the window's cap |
| `beside` | pairs of activities for `EXPECT_BESIDE` |
| `guard_check` | the watched window (`stream`, `wseq`), what must have happened to it (`kind`) and the figures of that kind |
| `consumer_no_stall` | the consumer takes a beat in every cycle (`CONSUMER 100` and `CONSUMER_NO_STALL`), so no window is held by output backpressure |

The placement aims with the running guard of `hb_sched_model.py` and with
the cycles from a window's ready time to its start on an idle engine that a
run traced. The run checks where the request really fell. The other cases
give their period registers and packet cycles directly, placed from the
guard's rules and the leg ends, saves and loads that a run traced.

The generator also plays the rounds through `ShareSim`, with each window's
own period register, and prints the timeline of the watched streams and the
result of the same checks on the model's trace. It does not fail on them,
because the timing model is not cycle-exact.

The check kinds are `run_check`, `run_variable`, `run_scan` (a window that
ran once, truncated where the kind says), `waiting` and `fold_loads` (never
dispatched and folded, the latter with `loads` loads under way at the
fold's offer), `preempted`, `saving` and `commit_restore` (saved once and
committed from the context, after at least 100 cycles preempted, within the
decision latency of the save's end, or beside a restore), `stop_cutoff` (a
stop request followed by a truncation request within the leg, never
stopped), `overload_pair` (the `overloaded` stream's preempted window and
the watched window committed without an engine, deadlines at most
`deadline_gap_max` apart), `gap_pair` (two windows made ready by one packet,
committed in order) and `idle_cap` (a window after an idle spell of at least
`idle_min` cycles, every engine starting a leg within `aligned` cycles of
its ready time, a stop request within `stop_within` cycles, the cap reached
untruncated). Every kind also needs the window committed by its deadline
with the late flag clear, and `on_time` lists further streams whose windows
must all be. With `carry` the check also fails when the next window decodes
the same after a fold and after a cut on an engine.

`lane_burst` watches no single window. It needs every window of the run
committed by its deadline with the late flag clear, and at least `lane_min`
of them offered to the lane. It prints each lane commit with its rank, lane
point and cycles from offer to commit, and for each late window the lane
commits that went ahead of it after its point, from the rank and point that
the replay logs at every lane offer.

`cap_burst` watches no single window either. Every window of the run must
run to its stream's cap and be committed by its deadline, neither truncated
nor late. The generator decodes every window first and fails unless each
one reaches its cap unconverged, so that a window cut short shows in its
iteration count.

## Announcement trains

`hb_top_offer.py` (`"scenario": "offer_train"`) sends one round of every
stream in each sweep, back to back in stream order, with sweeps 40 cycles
apart. A sweep that completes a window of every stream comes 3,000 cycles
after the one before, so the engines are idle again when it starts, and with
the 72-qubit code (two beats a round) its windows are announced two cycles
apart. A stream may give its own `period_register`. With `fold_windows` set
to k, every period register is 1 for the first k windows of each stream, so
they are committed without an engine, and the host writes the period
registers back 300 cycles after the last of those rounds is sent. Every
stream is then loose.

Any sharing case may give `offer_check`:

| Field | Meaning |
|---|---|
| `trains` | window indices, counted per stream from 0, whose announcements form a train. All four engines must be free at the first announcement, the first dispatch offer must come within `SELECT_LATENCY` cycles of the cycle in which that window can be dispatched (`HEAD_LAG` after its announcement), and every window of the train must be dispatched. |
| `folded` | window indices that every stream must commit without an engine and never dispatch |

The check also fails when the replay counts any engine cycle idle beside a
dispatchable window past the decision latency, anywhere in the run.

## Soft syndrome input

A stream spec with `"soft": true` takes soft round packets: `setup` in
`hb_top_preempt.py` writes its `INPUT_MODE` bit before the enables, and its
rounds carry one code per check drawn uniformly from `code_seed`, so every
entry of the class's table is used. A class spec may give `soft_priors`,
sixteen probabilities written to `SOFT_PRIOR` and read back converted.
`hs.engine_window` hands a window's codes to the engine model, so every
scenario built on `hb_top_preempt.Stream` decodes soft windows bit-exact.

`hb_top_soft.py` holds the soft scenarios. The generator fails when the
codes change no window of a soft stream against the same rounds decoded
hard, so a design that ignored the codes could not pass.

| Scenario | What happens | Expected by the model |
|---|---|---|
| `soft_streams` | soft and hard streams side by side, optionally with dropped rounds (`drops`), packets whose length disagrees with the mode (`bad_packets`: `hard`, `soft` or `short` before a round, with that round's number), streams that must run to their cap (`at_cap`) and a reset inside a soft packet with a packet offered right after it (`reset_probe`) | every frame, `GAP` and `BAD_LENGTH` entries, `INPUT_MODE` read back, and after a reset a single `BAD_LENGTH` entry for the probe |
| `soft_mode_switch` | `INPUT_MODE` writes while the target's hard rounds come in, one taken for a disabled stream, then a disable, the target's bit set and an enable | two refused writes (SLVERR, `MODE_REFUSED`), the target's hard frame, then its new sequence decoded soft |
| `soft_four_loads` | four pinned blockers end together, four waiting soft windows are dispatched as they end, eight other soft streams send rounds back to back | every frame, and `EXPECT_LOAD_RUN` for the four |
| `soft_disable_in` | the soft target's only window is disabled (`DISABLE_IN`) in its load beside another window's save (`LOAD`) or in its restore (`RESTORE`, after `disable_cycles`, with `aborted` when the restore must leave with a load abort), then the stream is enabled again and sends a new soft sequence | no frame, log entry or count for the old window, the stream retired in `SSTATUS`, `EXPECT_CODES_AT_DISABLE`, and the new sequence from a zero carry, which the old window's decision would change |

`context_overlap` takes `load_in_save` pairs (stream, cycles) for
`EXPECT_LOAD_IN_SAVE`, and its `class_commit` may change only
`soft_priors`.

| Record | Meaning |
|---|---|
| `EXPECT_LOAD_IN_SAVE <stream dec> <cycles dec>` | a new window of the stream dispatched while the save on its engine runs, nothing else on the context path from the stop to the start, and the start exactly that many cycles after the release |
| `EXPECT_CODES_AT_DISABLE <stream dec>` | the disable of the stream lands in a load or restore of it after its first code read was taken and before its eighth code answer |
| `EXPECT_LOAD_RUN <span dec> <cycles dec> <beats dec> <stream dec> ...` | new windows of every listed stream dispatched within the span, each load at most that many cycles, and at least that many input beats taken while they load |
| `RESET_PROBE_PKT <beats dec> <tlast beat dec> <tdest hex>:<data hex16> ...` | the packet offered from the first cycle after the mid-traffic reset of a `_reset` run, in place of the one-beat probe |
| `RESET_AT_BEAT <beats dec>` | the mid-traffic reset of a `_reset` run comes right after that many input beats (two confidence beats into a soft packet past the middle of the traffic) |
| `RESET_PROBE_ERR <code dec> <stream dec> <detail hex4>` | an entry the error log must hold after the probe, compared as a multiset with nothing else allowed |

## Readings of the specification

Where the text allows more than one reading, the model takes the one below.

- The all-zero exit counts one solution.
- "Legs started" leaves out a leg whose initial pass was abandoned beside a
  scan that ended the window.
- The weight uses the prior after the erasure replacement.
- In a soft window the erasure applies to the prior after the table
  lookup, so a table entry of plus or minus infinity stays pinned in an
  erased round, as an infinite type prior does.
- `BAD_LENGTH` reports the beats up to and including the one with TLAST,
  header included.
- A length or TDEST fault is reported before a full ring, and a length fault
  before a TDEST fault.
- Errors raised by host accesses to class registers (`COMMIT_REFUSED`,
  `PRIOR_INVALID`) are expected with stream 0.
- A refused `CLASS` or `ENABLE` write returns SLVERR.
- A lane above 5 reports result 2 even though it also leaves a word uncovered.
- A write refused for its strobes and an access to an unmapped address are
  not errors in the sense of the log, so they leave no entry and do not set
  `IRQ_STATUS.ERROR`.
- Every window committed late gives its own `DEADLINE` entry.
- The halted bit of a disabled stream is left unchecked, because the
  interface only says that the next enable ends the halt.
- Replenishment adds Q x w once per cycle for as long as streams are
  active and none of them has credit.
- The replay applies the events of a trace cycle at once, so a deficit it
  holds in cycle t is the one the scheduler holds from cycle t + 1. The latest
  start in cycle t takes the deficit of the replay's cycle t - 3, and a window
  is urgent only when that deficit is positive, which gives a stream that
  turns eligible in cycle t its first urgent cycle at t + 3.
- "The best waiting window" of the stop rule is the best dispatch candidate,
  so a stop is asked under the urgent candidate rule whenever any waiting
  window is urgent.
- A stream that is not backlogged holds no credit, so of several windows
  made ready a cycle apart only the first finds its stream eligible at its
  ready time, and one replenishment credits only Q x w = 2 w iterations.
  `latest_start` scenarios therefore hold every window to one leg of 8 for
  each unit of weight, min(cap, 8 w) iterations, with its latest start at
  or after its ready time.
- A window truncated at a leg boundary may count the next leg as started
  when that leg's initial pass completed before the engine ended. The pass
  writes no decision, so the frame check accepts either legs count.

## Counters, errors and the late flag

`hb_top_csr.py` places host accesses and packets against events inside the
design. Every window that these scenarios cut at its deadline is of a pinned
class, so every cut leaves the same all-zero decision and the frame is known
for each iteration count the cut can land on (`TRUNC_WINDOW`). The range is
widened below the release's truncation point by `cut_margin`, because the
deadline guard cuts earlier.

| Scenario | What happens | Expected by the model |
|---|---|---|
| `counter_edges` | A pinned window runs to its cap of 200, and in one leg per offset the host clears the stream between two ticks, reads `ITERATIONS` at the third tick after that and clears the stream at the fifth, each at the offset from the tick. A second stream has 29 windows cut at their deadline, so `WINDOWS`, `MISSES` and `UNCONVERGED` count in one commit cycle. The host reads each counter at every offset from a commit, then clears the stream at every offset and reads all its counters. | each read the count before or after the increment, each clear followed by all counters with or all without the increment (`ITERATIONS` 0), the final counts after a clear placed between commits |
| `errors_same_cycle` | Twelve one-beat packets of a disabled stream (each a length fault) start a fixed delay after the engine of a cut window reports done, so they run through the commit that logs `DEADLINE`. Twelve more run while the host writes weight 0. | every `BAD_LENGTH`, `DEADLINE` and `BAD_VALUE` entry, `IRQ_STATUS` with `ERROR`, `DEADLINE` and `UNCONV` after the first pair and `ERROR` alone after the second |
| `late_backpressure` | A pinned window of one stream is cut by its deadline. Then the consumer takes nothing while another stream's windows fill their lane's output bank, and its last window waits in its engine for `hold_cycles`, past its deadline. | the held window late and not truncated, the cut window truncated and not late, both in `MISSES` and with a `DEADLINE` entry |
| `guard_too_late` | A window whose deadline is closer to its ready time than the dispatch limit (the loading truncation point less `DISPATCH_CUT`), then a window without a deadline | the first committed without an engine by its deadline (zero correction, unconverged, events folded into the next carry), never dispatched, `ITERATIONS` counting the second window only |

`guard_too_late` takes the guard constants from the scheduler model, which
reads them from the RTL defines, and stops with an error if one is missing.

| Record | Meaning |
|---|---|
| `EDGE <READ or CLEAR> <counter> <stream dec> <TICK or COMMIT> <index dec> <offset dec> <first hex> <second hex> [<counter> <first hex> <second hex> ...]` | The host reads the counter, or writes the stream's bit to `COUNTER_CLEAR` with address and data in one cycle and then reads the counter, so that the handshake lands the offset away from the increment of that iteration tick (counted from 1 in the pass) or of that window's commit. The tick is aimed by the spacing of the two ticks before it, and a commit by the engine's done plus 43 cycles, or the latency the last access traced. The value must be the first (before the increment, or kept after a clear) or the second. After a clear, each further counter is read and must show the same side. |
| `WAIT_TICK <stream dec> <index dec> <cycles dec>` | the host waits until that many iteration ticks of the stream have been traced, then the cycles |
| `PKT_AFTER_DONE <stream dec> <wseq dec> <delay dec> <beats dec> <tlast beat dec> <beats>` | a packet offered once an engine entered DONE with that window, and the delay has passed, in file order with the `PKT` records |
| `EXPECT_ERRORS_MEET <n dec>` | fail unless at least n cycles had two or more error sources pushing into their queues |
| `NEVER_STARTED <stream dec> <wseq dec>` | fail if that window was ever dispatched to an engine |

The testbench traces each counter's increment pulse at the ports of the
commit unit and the scheduler. After the run, it orders the accesses of each
kind and counter by their offset from the traced increment and fails unless
the side changes exactly once, between two accesses one cycle apart. The
ports cannot tell which internal cycle an access took effect in, so this
shows that some access met the increment and that the value on either side
of it was right, not that the design applied the access in the cycle the
interface names.
