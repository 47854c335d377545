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
what the case is meant to show (for example `iterations_at_cap`), and the
generator fails when the model disagrees. With `--search N` it prints the
first noise seed from the case's own that meets `expect`, which is how the
seeds of `eng_cap_solution.json` were found.

Top-level cases name a `scenario`. `streams` programs the listed classes and
streams, feeds each stream from the noise source with the listed drops, and
picks the round period from the scheduler model. `packet_errors`,
`class_rewrite` and `refused_graph` script their host accesses and packets in
`hb_top_special.py`.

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
