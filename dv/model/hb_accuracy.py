#!/usr/bin/env python3
"""Logical failures of the bit-exact engine and the floating-point model on the same noise."""

import argparse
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

GAMMA_TABLE = [-8, -4, 0, 2, 4, 6, 8, 10, 12, 14, 16, -2, -6, 3, 5, 7]


def run_once(code_class, logicals, p, q, windows, noise_seed, decoder, seed=0, cap=200):
    """One stream of `windows` windows closed by four noiseless rounds.

    The last window commits all eight of its rounds, so the residual error
    has no syndrome when that window converges. Returns True on a logical
    failure, counting an unconverged final window as one.
    """
    h = code_class.code.h()
    noise = hs.PhenomenologicalNoise(h, p, q, noise_seed)
    model = hs.StreamModel(0, code_class.m)
    model.enable()
    rounds = 4 * windows + 4
    correction = np.zeros(code_class.n, dtype=np.uint8)
    last = None
    for r in range(rounds):
        if r >= 4 * windows:
            noise.p = noise.q = 0.0
        _, _, raw = noise.next_round()
        model.accept(hs.round_packet(0, r, raw, code_class.m))
        for window in model.ready_windows():
            frame = hs.decode_window(model, window, code_class, seed, 1, cap, 0, decoder)
            correction ^= np.bitwise_xor.reduce(frame.data_correction, axis=1)
            last = frame
    # the final window also commits its rounds 4 to 7
    correction ^= np.bitwise_xor.reduce(last.full_data[:, hs.COMMIT_ROUNDS:], axis=1)
    residual = noise.data_error ^ correction
    if ((h.astype(np.int64) @ residual) & 1).any():
        return True
    return hb_gf2.logical_failure(h, logicals, residual)


def compare(code_name, p, windows, windows_per_run, seed):
    code = hc.make_code(code_name)
    params = he.ClassParams([fmt.prior_from_float(p)] * 2 + [fmt.PRIOR_POS_INF] * 2, 1, 4,
                            GAMMA_TABLE, 8)
    code_class = hs.make_class(code, params)
    logicals = hb_gf2.logical_operators(code.h(), code.other_h())
    probabilities = [p, p, 0.0, 0.0]

    def float_decoder(graph, cls, win):
        return hf.decode(graph, cls, win, probabilities=probabilities)

    exact_failures = 0
    float_failures = 0
    runs = max(1, windows // windows_per_run)
    for run in range(runs):
        exact_failures += run_once(code_class, logicals, p, p, windows_per_run, seed + run,
                                   he.decode)
        float_failures += run_once(code_class, logicals, p, p, windows_per_run, seed + run,
                                   float_decoder)
    return runs, exact_failures, float_failures


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--code", default="144", choices=sorted(hc.CODES))
    parser.add_argument("--p", type=float, default=0.005)
    parser.add_argument("--windows", type=int, default=2000)
    parser.add_argument("--windows-per-run", type=int, default=10)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    start = time.time()
    runs, exact, floating = compare(args.code, args.p, args.windows, args.windows_per_run,
                                    args.seed)
    limit = max(0.2 * floating, 5)
    ok = abs(exact - floating) <= limit
    print(f"{runs} runs of {args.windows_per_run} windows: bit-exact {exact} failures, "
          f"float {floating}, allowed difference {limit:.1f}: {'PASS' if ok else 'FAIL'} "
          f"({time.time() - start:.1f} s)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
