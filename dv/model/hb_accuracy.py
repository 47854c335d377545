#!/usr/bin/env python3
"""Logical failures of the engine and the floating-point model on the same noise."""

import argparse
import concurrent.futures
import dataclasses
import re
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import hb_codes as hc  # noqa: E402
import hb_engine as he  # noqa: E402
import hb_float as hf  # noqa: E402
import hb_formats as fmt  # noqa: E402
import hb_gf2  # noqa: E402
import hb_stream as hs  # noqa: E402
from hb_noise import SoftNoise, SoftReadout  # noqa: E402

GAMMA_TABLE = [-8, -4, 0, 2, 4, 6, 8, 10, 12, 14, 16, -2, -6, 3, 5, 7]
HISTOGRAM_EDGES = [0, 1, 5, 9, 17, 33, 65, 129, 200]
SIM_CYCLES_PER_WINDOW = 20000
SIM_SECONDS_MIN = 600


class StreamRun:
    """One stream of windows closed by four noiseless rounds, decoded window by window.

    The last window commits all eight of its rounds, so the residual error
    has no syndrome when that window converges. With a separation the
    measurements come from the soft readout (q is then its flip
    probability), and with soft_input the windows carry its codes and
    exact |LLR|s, so that the same noise can be decoded both ways.
    """

    def __init__(self, code_class, p, q, windows, noise_seed, decoder, seed=0, cap=200,
                 separation=None, soft_input=False):
        self.code_class = code_class
        self.loads = []
        self.frames = []
        codes = []
        llrs = []
        m = code_class.m

        def recording(graph, cls, win):
            if soft_input:
                first = hs.COMMIT_ROUNDS * win.wseq
                window_codes = np.zeros((hc.MAX_CHECKS, he.ROUNDS), dtype=np.int32)
                window_llr = np.zeros((hc.MAX_CHECKS, he.ROUNDS))
                window_codes[:m] = np.stack(codes[first:first + he.ROUNDS], axis=1)
                window_llr[:m] = np.stack(llrs[first:first + he.ROUNDS], axis=1)
                win = dataclasses.replace(win, soft=True, codes=window_codes,
                                          readout_llr=window_llr)
            self.loads.append(win)
            return decoder(graph, cls, win)

        if separation is None:
            noise = hs.PhenomenologicalNoise(code_class.code.h(), p, q, noise_seed)
        else:
            noise = SoftNoise(code_class.code.h(), p, separation, noise_seed)
        model = hs.StreamModel(0, m)
        model.enable()
        for r in range(4 * windows + 4):
            if r >= 4 * windows:
                noise.p = noise.q = 0.0
            _, _, raw = noise.next_round()
            if separation is not None:
                codes.append(noise.codes)
                llrs.append(noise.llr)
            model.accept(hs.round_packet(0, r, raw, m))
            for window in model.ready_windows():
                self.frames.append(hs.decode_window(model, window, code_class, seed, 1, cap, 0,
                                                    recording))
        self.data_error = noise.data_error.copy()

    def failure(self, logicals, decisions=None):
        """Logical failure from the given committed decisions, the decoder's own by default.

        An unconverged final window leaves a syndrome and counts as a failure.
        """
        n, m = self.code_class.n, self.code_class.m
        correction = np.zeros(n, dtype=np.uint8)
        for index, frame in enumerate(self.frames):
            if decisions is None:
                data = frame.full_data
            else:
                data, _ = hs.split_decision(decisions[index], n, m)
            last = index == len(self.frames) - 1
            rounds = hs.ROUNDS if last else hs.COMMIT_ROUNDS
            correction ^= np.bitwise_xor.reduce(data[:, :rounds], axis=1)
        residual = self.data_error ^ correction
        h = self.code_class.code.h()
        if ((h.astype(np.int64) @ residual) & 1).any():
            return True
        return hb_gf2.logical_failure(h, logicals, residual)


def run_once(code_class, logicals, p, q, windows, noise_seed, decoder, seed=0, cap=200):
    """True on a logical failure of one stream of `windows` windows."""
    return StreamRun(code_class, p, q, windows, noise_seed, decoder, seed, cap).failure(logicals)


def accuracy_class(code_name, p, offset=1, gamma0=4, leglen=8, q=None, separation=None):
    """The class of the run. A soft run also gets the host table of its readout."""
    code = hc.make_code(code_name)
    q = p if q is None else q
    soft = None
    if separation is not None:
        soft = [fmt.prior_from_float(entry) for entry in SoftReadout(separation).table()]
    params = he.ClassParams([fmt.prior_from_float(p), fmt.prior_from_float(q)]
                            + [fmt.PRIOR_POS_INF] * 2, offset, gamma0, GAMMA_TABLE, leglen, soft)
    return hs.make_class(code, params)


def float_decoder_for(p, q=None):
    probabilities = [p, p if q is None else q, 0.0, 0.0]

    def float_decoder(graph, cls, win):
        return hf.decode(graph, cls, win, probabilities=probabilities)
    return float_decoder


@dataclasses.dataclass
class Setup:
    """The class, noise and decoders of one accuracy run."""
    code_class: hs.CodeClass
    logicals: object
    p: float
    q: float
    separation: float
    float_decoder: object

    def stream(self, run_seed, windows, decoder, soft_input=None):
        soft = self.separation is not None if soft_input is None else soft_input
        return StreamRun(self.code_class, self.p, self.q, windows, run_seed, decoder,
                         separation=self.separation, soft_input=soft)


def make_setup(code_name, p, offset=1, gamma0=4, leglen=8, separation=None):
    q = p if separation is None else SoftReadout(separation).flip_probability
    code_class = accuracy_class(code_name, p, offset, gamma0, leglen, q, separation)
    code = code_class.code
    logicals = hb_gf2.logical_operators(code.h(), code.other_h())
    return Setup(code_class, logicals, p, q, separation, float_decoder_for(p, q))


def compare(setup, windows, windows_per_run, seed):
    """Failure counts of the models alone: bit-exact and float, and for a soft
    run the same two on hard input from the same noise."""
    counts = {"exact": 0, "float": 0}
    if setup.separation is not None:
        counts.update(hard_exact=0, hard_float=0)
    runs = max(1, windows // windows_per_run)
    for run in range(runs):
        counts["exact"] += setup.stream(seed + run, windows_per_run,
                                        he.decode).failure(setup.logicals)
        counts["float"] += setup.stream(seed + run, windows_per_run,
                                        setup.float_decoder).failure(setup.logicals)
        if setup.separation is not None:
            counts["hard_exact"] += setup.stream(seed + run, windows_per_run, he.decode,
                                                 False).failure(setup.logicals)
            counts["hard_float"] += setup.stream(seed + run, windows_per_run,
                                                 setup.float_decoder,
                                                 False).failure(setup.logicals)
    return runs, counts


def describe(setup):
    """The noise of the run, as printed."""
    if setup.separation is None:
        return f"p = q = {setup.p}"
    return (f"soft input, data error p = {setup.p}, readout separation "
            f"{setup.separation} sigma (measurement flip probability {setup.q:.5f})")


# the run on the engine testbench

def case_name(run, index):
    return f"acc_r{run:04d}_w{index:02d}"


def case_lines(name, code_class, win, result):
    lines = [f"CASE {name}"]
    for addr, data in he.access_writes(code_class.schedule, code_class.params, win):
        lines.append(f"W {addr:03X} {data:016X}")
    if win.soft:
        lines += [f"WX {row:02X} {data:0144X}" for row, data in win.code_rows()]
    lines.append("START")
    lines.append(f"EXPECT_RESULT {result.iterations} {result.legs} {result.solutions} "
                 f"{int(result.unconverged)} {int(result.zero_exit)}")
    for index, word in enumerate(result.committed_words()):
        lines.append(f"EXPECT_COMMIT {index // 2} {index % 2} {word:012X}")
    lines.append("END")
    return lines


def words_to_decision(words):
    """Committed words (index 2b + h) back to decisions [b, j, t]."""
    decision = np.zeros((hc.VAR_CYCLES, hc.POSITIONS, he.ROUNDS), dtype=bool)
    for index, word in enumerate(words):
        b, h = divmod(index, 2)
        for j in range(6):
            for t in range(he.ROUNDS):
                decision[b, 6 * h + j, t] = (word >> (8 * j + t)) & 1
    return decision


def read_committed(path):
    """Result word and committed words per case, as the testbench read them from the engine."""
    seen = {}
    if not path.exists():
        return seen
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 + 2 * hc.VAR_CYCLES or fields[0] != "COMMITTED":
            raise ValueError(f"{path.name}: unparsed line {line[:60]}")
        seen[fields[1]] = (int(fields[2], 16), [int(word, 16) for word in fields[3:]])
    return seen


def simulate(binary, vector, commits, log, seed, windows):
    timeout = max(SIM_SECONDS_MIN, windows * 2)
    command = [str(binary), f"+vec={vector}", f"+commits={commits}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", f"+watchdog={SIM_CYCLES_PER_WINDOW}"]
    try:
        done = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, errors="replace", timeout=timeout)
        code, text = done.returncode, done.stdout
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        text = output if isinstance(output, str) else output.decode(errors="replace")
        code, text = None, text + f"\nTIMEOUT after {timeout} s\n"
    log.write_text(" ".join(command) + "\n" + text)
    verdicts = {}
    for match in re.finditer(r"^(PASS|FAIL) (\S+?):? (.*)$", text, re.M):
        verdicts.setdefault(match.group(2), (match.group(1) == "PASS", match.group(3)))
    return code, verdicts


def histogram(values):
    counts = []
    for low, high in zip(HISTOGRAM_EDGES, HISTOGRAM_EDGES[1:]):
        last = high if high == HISTOGRAM_EDGES[-1] else high - 1
        label = f"{low}" if last == low else f"{low}-{last}"
        counts.append((label, sum(1 for v in values if low <= v <= last)))
    return counts


def rtl_run(options):
    """Every window on the engine testbench, checked bit-exact, and scored from the words read."""
    start = time.time()
    build = options.build
    build.mkdir(parents=True, exist_ok=True)
    setup = make_setup(options.code, options.p, options.offset, options.gamma0, options.leglen,
                       options.separation)
    code_class = setup.code_class
    code = code_class.code
    logicals = setup.logicals
    runs = max(1, options.windows // options.windows_per_run)

    # model decodes and vectors, split over the simulator jobs by run
    streams = []
    float_failures = 0
    float_unconverged = 0
    hard_failures = {"exact": 0, "float": 0}
    jobs = max(1, min(options.jobs, runs))
    vectors = [[] for _ in range(jobs)]
    for run in range(runs):
        noise_seed = options.seed + run
        stream = setup.stream(noise_seed, options.windows_per_run, he.decode)
        streams.append(stream)
        for index, (win, frame) in enumerate(zip(stream.loads, stream.frames)):
            vectors[run % jobs] += case_lines(case_name(run, index), code_class, win, frame.result)
        floating = setup.stream(noise_seed, options.windows_per_run, setup.float_decoder)
        float_failures += floating.failure(logicals)
        float_unconverged += sum(int(f.result.unconverged) for f in floating.frames)
        if setup.separation is not None and not options.no_hard:
            for kind, decoder in (("exact", he.decode), ("float", setup.float_decoder)):
                hard = setup.stream(noise_seed, options.windows_per_run, decoder, False)
                hard_failures[kind] += hard.failure(logicals)
    model_seconds = time.time() - start

    def job(index):
        vector = build / f"accuracy_{index}.evec"
        vector.write_text(f"# accuracy run, part {index}\n" + "\n".join(vectors[index]) + "\n")
        commits = build / f"accuracy_{index}.committed"
        if commits.exists():
            commits.unlink()
        count = sum(1 for line in vectors[index] if line.startswith("CASE "))
        exit_code, verdicts = simulate(options.eng_bin, vector, commits,
                                  build / f"accuracy_{index}.sim.log", index + 1, count)
        return exit_code, verdicts, read_committed(commits)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        parts = list(pool.map(job, range(jobs)))

    verdicts = {}
    committed = {}
    problems = []
    for index, (exit_code, part_verdicts, part_committed) in enumerate(parts):
        if exit_code not in (0, 1):
            problems.append(f"simulation part {index} ended with exit {exit_code}")
        verdicts.update(part_verdicts)
        committed.update(part_committed)

    # score the decisions read from the engine
    design_failures = 0
    model_failures = 0
    iterations = []
    unconverged = 0
    windows = 0
    mismatched = []
    for run, stream in enumerate(streams):
        decisions = []
        for index, frame in enumerate(stream.frames):
            name = case_name(run, index)
            windows += 1
            passed, detail = verdicts.get(name, (False, "no verdict from the testbench"))
            if not passed:
                mismatched.append(f"{name}: {detail}")
            if name not in committed:
                problems.append(f"{name}: no committed words from the testbench")
                decisions = None
                break
            result_word, words = committed[name]
            if not np.array_equal(words_to_decision(frame.result.committed_words()),
                                  frame.result.committed.astype(bool)):
                problems.append(f"{name}: committed words do not unpack to the model's decision")
            iterations.append(result_word & 0xFF)
            unconverged += (result_word >> 16) & 1
            decisions.append(words_to_decision(words))
        model_failures += stream.failure(logicals)
        if decisions is not None:
            design_failures += stream.failure(logicals, decisions)

    limit = max(0.2 * float_failures, 5)
    met = abs(design_failures - float_failures) <= limit
    print(f"accuracy: code {code.name}, {describe(setup)}, {runs} runs of "
          f"{options.windows_per_run} windows ({windows} windows decoded), "
          f"offset {options.offset}, gamma0 {options.gamma0}, legs of {options.leglen}")
    print(f"accuracy: logical failures, engine {design_failures}, floating-point model "
          f"{float_failures}, bit-exact model {model_failures}, allowed difference {limit:.1f}")
    if setup.separation is not None and not options.no_hard:
        print(f"accuracy: logical failures on hard input from the same noise, bit-exact model "
              f"{hard_failures['exact']}, floating-point model {hard_failures['float']}")
    print(f"accuracy: unconverged windows, engine {unconverged}, floating-point model "
          f"{float_unconverged}")
    print("accuracy: engine iterations per window: "
          + ", ".join(f"{label}: {count}" for label, count in histogram(iterations)))
    print(f"accuracy: windows bit-exact against the model {windows - len(mismatched)} of "
          f"{windows}")
    for line in mismatched[:10]:
        print(f"accuracy: mismatch {line}")
    for line in problems[:10]:
        print(f"accuracy: {line}")
    print(f"accuracy: model {model_seconds:.0f} s, total {time.time() - start:.0f} s")

    ok = met and not mismatched and not problems and len(iterations) == windows
    name = options.name
    print(f"{'PASS' if ok else 'FAIL'} {name}: engine {design_failures} logical failures, "
          f"floating-point {float_failures}, {windows - len(mismatched)} of {windows} windows "
          "bit-exact")
    return 0 if ok else 1


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--code", default="144", choices=sorted(hc.CODES))
    parser.add_argument("--p", type=float, default=0.005)
    parser.add_argument("--windows", type=int, default=2000)
    parser.add_argument("--windows-per-run", type=int, default=10)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--eng-bin", type=Path,
                        help="engine testbench binary; without it only the models are compared")
    parser.add_argument("--build", type=Path, default=Path("build/perf"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--name", default="accuracy")
    parser.add_argument("--offset", type=int, default=1)
    parser.add_argument("--gamma0", type=int, default=4)
    parser.add_argument("--leglen", type=int, default=8)
    parser.add_argument("--separation", type=float,
                        help="soft input: readout Gaussians this many sigma apart")
    parser.add_argument("--no-hard", action="store_true",
                        help="soft input: leave out the hard-input decodes of the same noise")
    args = parser.parse_args(argv)
    if args.eng_bin is not None:
        if not args.eng_bin.exists():
            print(f"FAIL {args.name}: no engine testbench at {args.eng_bin}")
            return 1
        return rtl_run(args)

    start = time.time()
    setup = make_setup(args.code, args.p, args.offset, args.gamma0, args.leglen, args.separation)
    runs, counts = compare(setup, args.windows, args.windows_per_run, args.seed)
    exact, floating = counts["exact"], counts["float"]
    limit = max(0.2 * floating, 5)
    ok = abs(exact - floating) <= limit
    print(f"accuracy (models only): code {setup.code_class.code.name}, {describe(setup)}")
    if "hard_exact" in counts:
        print(f"accuracy (models only): hard input from the same noise, bit-exact "
              f"{counts['hard_exact']} failures, float {counts['hard_float']}")
    print(f"{runs} runs of {args.windows_per_run} windows: bit-exact {exact} failures, "
          f"float {floating}, allowed difference {limit:.1f}: {'PASS' if ok else 'FAIL'} "
          f"({time.time() - start:.1f} s)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
