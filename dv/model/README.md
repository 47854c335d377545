# Reference model

The model is written from the architecture and interface specifications only.
`hb_engine.py` is bit-exact for everything an engine writes (edge banks,
marginals, decisions, result fields). The stream and top-level parts
(`hb_stream.py`, `hb_top_vectors.py`, `hb_top_special.py`) predict frames and
error-log entries at transaction level, and `hb_sched_model.py` only estimates
timing so that scenarios keep every ring below 12 rounds.

| File | Contents |
|---|---|
| `hb_formats.py` | prior conversion (exact, high-precision logarithm), message codes, G(z) |
| `hb_codes.py` | test codes, schedule rows, the commit check |
| `hb_engine.py` | phases, gamma hash, relay stop rules, access-port words |
| `hb_float.py` | floating-point sum-product with the same legs and stop rules |
| `hb_gf2.py` | galois checks: events reproduced, logical operators, logical failure |
| `hb_noise.py` | phenomenological noise source |
| `hb_stream.py` | ingest, windows, carry, frames |
| `hb_sched_model.py` | earliest-deadline dispatch over four engines |
| `hb_top_special.py` | scripted top-level scenarios: packet errors, class rewrite, refused graphs, stale schedule |
| `hb_top_host.py` | host-only scenarios: every register, a write into a busy copy |
| `hb_vectors.py` | command line for `.evec` and `.tvec` files |
| `hb_accuracy.py` | logical failures of the bit-exact and float decoders on the same noise |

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
from the case's own that meets `expect`, which is how the seeds of
`eng_cap_solution.json`, `eng_budget_cap200.json` and `eng_erasure.json`
were found.

`erasure_changes_decode` decodes the same syndrome again without the
erasure flags and compares the iteration count and the committed decision,
so it tells whether the prior replacement matters for that window.

A case with `"cycle_budget": true` also gets an `EXPECT_MAX_CYCLES <n>`
record after `EXPECT_RESULT`. The engine must go from START to DONE in at
most n cycles, where n is the window budget less the load:
72 per iteration, 42 per leg initial pass and 64 for the final scan and
hand-over. At the cap of 200 with legs of 8 that is
200 x 72 + 25 x 42 + 64 = 15,514.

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

## Readings of the specification

Where the text allows more than one reading, the model takes the one below.

- The all-zero exit counts one solution.
- "Legs started" leaves out a leg whose initial pass was abandoned beside a
  scan that ended the window.
- The weight uses the prior after the erasure replacement.
- `BAD_LENGTH` reports the beats up to and including the one with TLAST,
  header included.
- A length or TDEST fault is reported before a full ring, and a length fault
  before a TDEST fault.
- Errors raised by host accesses to class registers (`COMMIT_REFUSED`,
  `PRIOR_INVALID`) are expected with stream 0.
- A refused `CLASS` or `ENABLE` write returns SLVERR.
- A lane above 5 reports result 2 even though it also leaves a word uncovered.
