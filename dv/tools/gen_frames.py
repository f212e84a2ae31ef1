#!/usr/bin/env python3
# ============================================================================
# gen_frames.py : seeded polar test frames over BPSK and AWGN
# ============================================================================

import argparse
import math
import pathlib
import subprocess
import sys

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
DEFAULT_CLI = REPO / "build" / "model" / "cfy_model_cli"

REPEAT, PUNCTURE, SHORTEN = 0, 1, 2

# ============================================================================
# Code construction
# ============================================================================


def bitrev_map():
    return [int(f"{j:05b}"[::-1], 2) for j in range(32)]


def cb_index(e, n, length, mode):
    if mode == REPEAT:
        return e % n
    if mode == PUNCTURE:
        return e + n - length
    return e


def cb_position(k, n, order):
    block = n // 32
    return order[k // block] * block + k % block


def code_positions(n, length, mode, order):
    return np.array([cb_position(cb_index(e, n, length, mode), n, order) for e in range(length)],
                    dtype=np.int64)


def design_frozen(n_log2, k, length, mode, order, design_esn0_db):
    """Bhattacharyya bound at the design Es/N0, the same rule as the model.

    Punctured positions are erased. Every u index that covers a shortened
    position (bitwise superset) is frozen first. Returns None when that alone
    exceeds N - K.
    """
    n = 1 << n_log2
    copies = np.bincount(code_positions(n, length, mode, order), minlength=n)
    z_channel = math.exp(-(10.0 ** (design_esn0_db / 10.0)))
    z = np.where(copies > 0, z_channel ** copies.astype(np.float64), 0.0)
    unreached = copies == 0
    erased = unreached & (mode != SHORTEN)
    shortened = unreached & (mode == SHORTEN)
    z[erased] = 1.0

    # bit channels, natural order
    size = n
    while size > 1:
        half = size // 2
        z = z.reshape(-1, size)
        erased = erased.reshape(-1, size)
        za, zb = z[:, :half].copy(), z[:, half:].copy()
        ea, eb = erased[:, :half].copy(), erased[:, half:].copy()
        z[:, :half] = np.where(ea | eb, 1.0, za + zb - za * zb)
        z[:, half:] = za * zb
        erased[:, :half] = ea | eb
        erased[:, half:] = ea & eb
        size = half
    z = z.reshape(n)
    erased = erased.reshape(n)

    frozen = shortened.copy()
    for b in range(n_log2):
        idx = np.arange(n)
        with_bit = idx[(idx >> b) & 1 == 1]
        frozen[with_bit] |= frozen[with_bit ^ (1 << b)]
    count = int(frozen.sum())
    if count > n - k:
        return None

    # erased first, then larger z, ties to the lower index
    order_idx = sorted(range(n), key=lambda i: (not erased[i], -z[i], i))
    for i in order_idx:
        if count >= n - k:
            break
        if not frozen[i]:
            frozen[i] = True
            count += 1
    return frozen.astype(np.uint8)


# ============================================================================
# Encoder
# ============================================================================


def crc_register(length, poly, init, bits):
    if length == 0:
        return 0
    mask = (1 << length) - 1
    reg = init & mask
    for b in bits:
        top = (reg >> (length - 1)) & 1
        reg = (reg << 1) & mask
        if top ^ int(b):
            reg ^= poly & mask
    return reg


def polar_transform(u):
    x = np.array(u, dtype=np.uint8)
    n = len(x)
    half = 1
    while half < n:
        x = x.reshape(-1, 2 * half)
        x[:, :half] ^= x[:, half:]
        half *= 2
    return x.reshape(n)


def encode(cfg, payload):
    n = 1 << cfg["n_log2"]
    c = cfg["crc_len"]
    reg = crc_register(c, cfg["poly"], cfg["init"], payload)
    crc_bits = []
    for j in range(c):
        t = c - 1 - j
        ident = (cfg["id"] >> t) & 1 if t < 16 else 0
        crc_bits.append(((reg >> t) & 1) ^ ident)
    info = np.concatenate([np.asarray(payload, dtype=np.uint8), np.asarray(crc_bits, dtype=np.uint8)])
    u = np.zeros(n, dtype=np.uint8)
    u[np.flatnonzero(cfg["frozen"] == 0)] = info
    x = polar_transform(u)
    return x[code_positions(n, cfg["e"], cfg["mode"], cfg["map"])]


# ============================================================================
# Channel
# ============================================================================


def channel_llr8(rng, code, rate, ebn0_db, scale):
    """BPSK (bit 0 as +1) over AWGN, LLR = 2y/sigma^2 scaled and rounded to 8 bits."""
    symbols = 1.0 - 2.0 * code.astype(np.float64)
    if ebn0_db is None:
        return np.where(code == 0, 127, -128).astype(np.int64)
    esn0 = rate * 10.0 ** (ebn0_db / 10.0)
    sigma = math.sqrt(1.0 / (2.0 * esn0))
    y = symbols + sigma * rng.standard_normal(len(code))
    llr = 2.0 * y / sigma**2
    return np.clip(np.rint(llr * scale), -128, 127).astype(np.int64)


# ============================================================================
# Frame drawing
# ============================================================================


def draw_sweep(rng):
    """Random legal parameters, with K no larger than E so every frame decodes noiselessly."""
    while True:
        n_log2 = int(rng.integers(5, 11))
        n = 1 << n_log2
        mode = int(rng.integers(0, 3))
        if mode == REPEAT:
            length = int(rng.integers(n, min(8 * n, 8192) + 1))
        else:
            length = int(rng.integers(n // 2, n + 1))
        order = bitrev_map()
        if mode != SHORTEN and rng.integers(0, 2):
            order = [int(v) for v in rng.permutation(32)]
        crc_len = int(rng.integers(0, min(32, n // 2) + 1))
        k_max = min(n, length)
        if k_max <= crc_len:
            continue
        k = int(rng.integers(crc_len + 1, k_max + 1))
        frozen = design_frozen(n_log2, k, length, mode, order, 1.0)
        if frozen is None:
            continue
        m = int(2 ** rng.integers(0, 3))
        return {
            "n_log2": n_log2, "k": k, "e": length, "mode": mode, "shift": int(rng.integers(0, 4)),
            "crc_len": crc_len, "poly": int(rng.integers(0, 2**32)), "init": int(rng.integers(0, 2**32)),
            "id": int(rng.integers(0, 2**16)), "l": int(2 ** rng.integers(0, 4)), "m": m,
            "q": int(rng.integers(1, 2**m + 1)), "et": 0, "map": order, "frozen": frozen,
        }


def fixed_config(args, rng):
    n = 1 << args.n_log2
    length = args.e if args.e else n
    order = bitrev_map() if args.map == "bitrev" else [int(v) for v in rng.permutation(32)]
    frozen = design_frozen(args.n_log2, args.k, length, args.mode, order, args.design_esn0)
    if frozen is None:
        sys.exit("gen_frames: shortening needs more than N - K frozen bits")
    return {
        "n_log2": args.n_log2, "k": args.k, "e": length, "mode": args.mode, "shift": args.shift,
        "crc_len": args.crc_len, "poly": args.crc_poly, "init": args.crc_init, "id": args.id,
        "l": args.l, "m": args.m, "q": args.q, "et": args.et, "map": order, "frozen": frozen,
    }


def write_frame(out, index, cfg, payload, llr8):
    out.write(f"frame {index} {cfg['n_log2']} {cfg['k']} {cfg['e']} {cfg['mode']} {cfg['shift']} "
              f"{cfg['crc_len']} {cfg['poly']} {cfg['init']} {cfg['id']} {cfg['l']} {cfg['m']} "
              f"{cfg['q']} {cfg['et']}\n")
    out.write("map " + " ".join(str(v) for v in cfg["map"]) + "\n")
    out.write("frozen " + "".join(str(int(v)) for v in cfg["frozen"]) + "\n")
    out.write("payload " + "".join(str(int(v)) for v in payload) + "\n")
    out.write("llr " + " ".join(str(int(v)) for v in llr8) + "\n")


def generate(args, out):
    rng = np.random.default_rng(args.seed)
    base = None if args.sweep else fixed_config(args, rng)
    for index in range(args.count):
        cfg = draw_sweep(rng) if args.sweep else base
        if not args.sweep and args.random_id:
            cfg = dict(cfg, id=int(rng.integers(0, 2**16)))
        payload = rng.integers(0, 2, cfg["k"] - cfg["crc_len"]).astype(np.uint8)
        code = encode(cfg, payload)
        rate = (cfg["k"] - cfg["crc_len"]) / cfg["e"]
        llr8 = channel_llr8(rng, code, rate, args.ebn0, args.scale)
        write_frame(out, index, cfg, payload, llr8)


# ============================================================================
# Self-check against the model CLI
# ============================================================================


def selfcheck(args):
    failures = 0
    cli = str(args.cli)
    if not pathlib.Path(cli).is_file():
        print(f"FAIL: model CLI {cli} not built")
        return 1

    # frozen sets agree with the model's own construction
    rng = np.random.default_rng(args.seed)
    compared = 0
    for _ in range(40):
        n_log2 = int(rng.integers(5, 11))
        n = 1 << n_log2
        mode = int(rng.integers(0, 3))
        length = int(rng.integers(n, 4 * n + 1)) if mode == REPEAT else int(rng.integers(n // 2, n + 1))
        k = int(rng.integers(1, min(n, length) + 1))
        snr = float(rng.uniform(-5.0, 3.0))
        mine = design_frozen(n_log2, k, length, mode, bitrev_map(), snr)
        run = subprocess.run([cli, "frozen", str(n_log2), str(k), str(length), str(mode), repr(snr)],
                             capture_output=True, text=True)
        if mine is None:
            if run.returncode == 0:
                print(f"FAIL: frozen N={n} K={k} E={length} mode {mode}: model built a set")
                failures += 1
            continue
        theirs = run.stdout.strip()
        compared += 1
        if run.returncode != 0 or theirs != "".join(str(int(v)) for v in mine):
            print(f"FAIL: frozen N={n} K={k} E={length} mode {mode} snr {snr:.3f} differs")
            failures += 1

    # noiseless sweep frames decode through the CLI
    args.sweep = True
    args.ebn0 = None
    with open(args.out, "w") as out:
        generate(args, out)
    run = subprocess.run([cli, "frames", str(args.out)], capture_output=True, text=True)
    if run.returncode != 0:
        print(f"FAIL: CLI frames exited {run.returncode}: {run.stderr.strip()}")
        return 1
    lines = run.stdout.splitlines()
    if len(lines) != args.count:
        print(f"FAIL: {len(lines)} results for {args.count} frames")
        failures += 1
    for line in lines:
        fields = line.split()
        if len(fields) != 9 or fields[1] != "crc_pass" or fields[7] != "1":
            print(f"FAIL: {line}")
            failures += 1
    print(f"gen_frames selfcheck: {compared} frozen sets compared, {len(lines)} frames decoded, "
          f"{failures} failures, seed {args.seed}")
    return 1 if failures else 0


# ============================================================================
# Command line
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Write seeded polar test frames.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=100)
    parser.add_argument("--out", type=pathlib.Path, default=None)
    parser.add_argument("--sweep", action="store_true", help="random legal parameters per frame")
    parser.add_argument("--n-log2", type=int, default=10)
    parser.add_argument("--k", type=int, default=480)
    parser.add_argument("--e", type=int, default=0, help="received length, default N")
    parser.add_argument("--mode", type=int, default=REPEAT, choices=[REPEAT, PUNCTURE, SHORTEN])
    parser.add_argument("--shift", type=int, default=0)
    parser.add_argument("--crc-len", type=int, default=32)
    parser.add_argument("--crc-poly", type=lambda v: int(v, 0), default=0x1EDC6F41)
    parser.add_argument("--crc-init", type=lambda v: int(v, 0), default=0)
    parser.add_argument("--id", type=lambda v: int(v, 0), default=0)
    parser.add_argument("--random-id", action="store_true")
    parser.add_argument("--l", type=int, default=4)
    parser.add_argument("--m", type=int, default=4)
    parser.add_argument("--q", type=int, default=4)
    parser.add_argument("--et", type=int, default=0)
    parser.add_argument("--map", choices=["bitrev", "random"], default="bitrev")
    parser.add_argument("--design-esn0", type=float, default=-1.5, help="frozen-set design Es/N0 in dB")
    parser.add_argument("--ebn0", type=float, default=None, help="Eb/N0 in dB per payload bit, none = noiseless")
    parser.add_argument("--scale", type=float, default=4.0, help="8-bit LLR steps per unit LLR")
    parser.add_argument("--selfcheck", action="store_true")
    parser.add_argument("--cli", type=pathlib.Path, default=DEFAULT_CLI)
    args = parser.parse_args()

    if args.selfcheck:
        if args.out is None:
            args.out = REPO / "build" / "model" / "selfcheck_frames.txt"
        return selfcheck(args)
    if args.out is None:
        generate(args, sys.stdout)
    else:
        with open(args.out, "w") as out:
            generate(args, out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
