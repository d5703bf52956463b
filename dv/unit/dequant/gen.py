#!/usr/bin/env python3
"""Dequant lane vectors with softfloat expected results.

Writes <build_dir>/dequant_vectors.hex for $readmemh and its row count in
dequant_count.txt. A row is one 32-lane vector, from the top: kind (0
dequant, 1 pass-through), scale, bias, 32 inputs and 32 expected results,
lane 31 first. Every (scale, bias) pair of a dequant row set runs every q in
-128..127 over eight rows, in a shuffled lane order.
"""

import os
import struct
import sys

import numpy as np
import softfloatpy as sf

SEED = 7131
QNAN = 0x7FC00000
LANES = 32
Q_VALUES = list(range(-128, 128))
RANDOM_PAIRS = 1500
PASS_ROWS = 400

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x80000001,  # smallest subnormal
    0x007FFFFF, 0x807FFFFF,  # largest subnormal
    0x00400000, 0x00012345,  # subnormals
    0x00800000, 0x80800000,  # smallest normal
    0x00800001, 0x01000000,
    0x3F800000, 0xBF800000,  # one
    0x3F800001, 0x3F7FFFFF,  # one plus and minus an ulp
    0x33800000, 0xB4000000,  # 2^-24 and -2^-23
    0x40400000, 0x3DCCCCCD,  # 3 and 0.1
    0x7F7FFFFF, 0xFF7FFFFF,  # largest normal
    0x7B810204, 0x7C000000,  # near the largest normal over 127 and 128
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000,  # quiet NaNs
    0x7F800001, 0xFFBFFFFF,  # signaling NaNs
]


def fp(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


Q_FLOATS = {q: sf.i32_to_f32(sf.Int32.from_bytes((q & 0xFFFFFFFF).to_bytes(4, "big")))
            for q in Q_VALUES}


def dequant(scale, q, bias):
    result = bits_of(sf.f32_mul_add(fp(scale), Q_FLOATS[q], fp(bias)))
    return QNAN if is_nan(result) else result


def make(sign, exponent, fraction):
    return ((sign & 1) << 31) | ((exponent & 0xFF) << 23) | (fraction & 0x7FFFFF)


def as_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def random_pairs(rng):
    """Scale and bias pairs aimed at alignment, cancellation and the range ends."""
    pairs = []
    for _ in range(RANDOM_PAIRS):
        pick = int(rng.integers(8))
        sign_s, sign_b = int(rng.integers(2)), int(rng.integers(2))
        frac_s, frac_b = int(rng.integers(1 << 23)), int(rng.integers(1 << 23))
        if pick == 0:
            # Any bits at all
            scale, bias = int(rng.integers(1 << 32)), int(rng.integers(1 << 32))
        elif pick == 1:
            # Bias within the alignment range of the product, and past it
            exp_s = int(rng.integers(1, 255))
            exp_b = int(np.clip(exp_s + int(rng.integers(-40, 45)), 0, 254))
            scale, bias = make(sign_s, exp_s, frac_s), make(sign_b, exp_b, frac_b)
        elif pick == 2:
            # Exact or near cancellation for one q, with few significant bits
            exp_s = int(rng.integers(20, 230))
            frac_s &= ~((1 << int(rng.integers(0, 23))) - 1)
            scale = make(sign_s, exp_s, frac_s)
            k = int(rng.choice([q for q in Q_VALUES if q != 0]))
            product = bits_of(sf.f32_mul(fp(scale), Q_FLOATS[k]))
            bias = product ^ 0x80000000
            if rng.random() < 0.3:
                bias += int(rng.integers(-2, 3))
        elif pick == 3:
            # Results near the largest normal
            exp_s = int(rng.integers(245, 255))
            scale = make(sign_s, exp_s, frac_s)
            bias = make(sign_b, int(rng.integers(230, 255)), frac_b)
        elif pick == 4:
            # Subnormal and tiny operands around the normal boundary
            exp_s = int(rng.integers(0, 4))
            scale = make(sign_s, exp_s, frac_s)
            bias = make(sign_b, int(rng.integers(0, 12)), frac_b)
        elif pick == 5:
            # Ties: the product lands half an ulp of the bias away
            exp_b = int(rng.integers(30, 220))
            bias = make(sign_b, exp_b, frac_b & ~0xFF)
            scale = make(sign_s, max(1, exp_b - 24 - int(rng.integers(0, 8))), 0)
        elif pick == 6:
            # Bias far below the product, as a sticky term
            exp_s = int(rng.integers(40, 254))
            scale = make(sign_s, exp_s, frac_s)
            bias = make(sign_b, max(0, exp_s - int(rng.integers(25, 80))), frac_b)
        else:
            # Typical row headers
            scale = as_bits(float(np.float32(rng.uniform(-0.1, 0.1))))
            bias = as_bits(float(np.float32(rng.uniform(-4, 4))))
        pairs.append((scale & 0xFFFFFFFF, bias & 0xFFFFFFFF))
    return pairs


def row_text(kind, scale, bias, inputs, expected):
    words = [f"{kind:01x}", f"{scale:08x}", f"{bias:08x}"]
    words += [f"{value:08x}" for value in reversed(inputs)]
    words += [f"{value:08x}" for value in reversed(expected)]
    return "".join(words)


def dequant_rows(rng, scale, bias):
    order = rng.permutation(Q_VALUES)
    rows = []
    for start in range(0, len(order), LANES):
        qs = [int(q) for q in order[start:start + LANES]]
        expected = [dequant(scale, q, bias) for q in qs]
        rows.append(row_text(0, scale, bias, [q & 0xFF for q in qs], expected))
    return rows


def pass_row(rng):
    values = []
    for _ in range(LANES):
        value = int(rng.integers(1 << 32))
        if rng.random() < 0.2:
            value &= 0x807FFFFF
        values.append(QNAN if is_nan(value) else value)
    scale, bias = (int(v) for v in rng.integers(0, 1 << 32, 2))
    return row_text(1, scale, bias, values, values)


def main():
    build_dir = sys.argv[1]
    os.makedirs(build_dir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)

    pairs = [(scale, bias) for scale in SPECIALS for bias in SPECIALS]
    print(f"dequant gen: {len(pairs)} special pairs", flush=True)
    pairs += random_pairs(rng)
    print(f"dequant gen: {len(pairs)} pairs with the random ones", flush=True)

    groups = [dequant_rows(rng, scale, bias) for scale, bias in pairs]
    groups += [[pass_row(rng)] for _ in range(PASS_ROWS)]
    order = rng.permutation(len(groups))
    rows = [row for index in order for row in groups[index]]

    with open(os.path.join(build_dir, "dequant_vectors.hex"), "w") as out:
        out.write("\n".join(rows) + "\n")
    with open(os.path.join(build_dir, "dequant_count.txt"), "w") as out:
        out.write(f"{len(rows)}\n")
    print(f"dequant gen: {len(rows)} rows, {len(pairs) * len(Q_VALUES)} dequant results, "
          f"{PASS_ROWS} pass-through rows", flush=True)


if __name__ == "__main__":
    main()
