#!/usr/bin/env python3
# ============================================================================
# crc_check.py : CRC register cross-check by GF(2) polynomial division
# ============================================================================

# The register r after bits b_0 .. b_{L-1}, started at the initial value r0,
# is the remainder
#
#     r(x) = ( r0(x) * x^L  +  b(x) * x^c )  mod  g(x)
#
# with g(x) = x^c + poly(x), r0(x) = sum r0[t] x^t over the low c bits of the
# initial value, and b(x) = sum b_i x^(L-1-i), so the first bit has the
# highest degree. Register bit t is the coefficient of x^t.

import argparse
import pathlib
import subprocess
import sys

import numpy as np

try:
    import galois
except ImportError:
    print("FAIL: galois is not installed (pip install galois)")
    sys.exit(1)

REPO = pathlib.Path(__file__).resolve().parents[2]
GF2 = galois.GF(2)


def to_poly(value, width):
    """Polynomial of the low width bits of value, bit t as the x^t coefficient."""
    coeffs = [(value >> t) & 1 for t in range(width - 1, -1, -1)] or [0]
    return galois.Poly(coeffs, field=GF2)


def expected_register(length, poly, init, bits):
    generator = to_poly((1 << length) | (poly & ((1 << length) - 1)), length + 1)
    start = to_poly(init & ((1 << length) - 1), length)
    message = galois.Poly(list(bits) or [0], field=GF2)
    shift_l = galois.Poly.Degrees([len(bits)], field=GF2)
    shift_c = galois.Poly.Degrees([length], field=GF2)
    remainder = (start * shift_l + message * shift_c) % generator
    value = 0
    for degree, coeff in zip(remainder.degrees, remainder.coeffs):
        value |= int(coeff) << int(degree)
    return value


def model_register(cli, length, poly, init, bits):
    text = "".join(str(b) for b in bits) or "-"
    run = subprocess.run([cli, "crc", str(length), hex(poly), hex(init), text],
                         capture_output=True, text=True)
    if run.returncode != 0:
        raise RuntimeError(f"model CLI exited {run.returncode}: {run.stderr.strip()}")
    return int(run.stdout.strip(), 16)


def main():
    parser = argparse.ArgumentParser(description="Cross-check the model CRC against galois.")
    parser.add_argument("--cli", type=pathlib.Path, default=REPO / "build" / "model" / "cfy_model_cli")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=400)
    args = parser.parse_args()

    if not args.cli.is_file():
        print(f"FAIL: model CLI {args.cli} not built")
        return 1

    rng = np.random.default_rng(args.seed)
    cases = []

    # edge cases: shortest and longest registers, empty input, zero and full values
    for length in (1, 2, 16, 24, 31, 32):
        for poly, init in ((0, 0), ((1 << length) - 1, (1 << length) - 1), (0x1EDC6F41, 0x864CFB)):
            for count in (0, 1, length, 3 * length + 5):
                cases.append((length, poly & ((1 << length) - 1), init, rng.integers(0, 2, count)))

    # random lengths, polynomials, initial values and messages
    for _ in range(args.trials):
        length = int(rng.integers(1, 33))
        poly = int(rng.integers(0, 1 << length))
        init = int(rng.integers(0, 1 << 32))
        bits = rng.integers(0, 2, int(rng.integers(0, 300)))
        cases.append((length, poly, init, bits))

    failures = 0
    for length, poly, init, bits in cases:
        bits = [int(b) for b in bits]
        want = expected_register(length, poly, init, bits)
        got = model_register(str(args.cli), length, poly, init, bits)
        if got != want:
            failures += 1
            if failures <= 10:
                print(f"FAIL: c={length} poly=0x{poly:X} init=0x{init:X} bits={len(bits)}: "
                      f"model 0x{got:X}, galois 0x{want:X}")
    print(f"crc_check: {len(cases)} cases, {failures} mismatches, seed {args.seed}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
