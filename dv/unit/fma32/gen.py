#!/usr/bin/env python3
"""Binary32 FMA and max vectors with softfloat expected results.

Writes <build_dir>/fma32_vectors.hex for $readmemh, one 132-bit word per
vector: op, a, b, c, expected from the top (op 0 is fma(a, b, c), op 1 is
max(b, c)).
"""

import multiprocessing
import os
import struct
import sys

import numpy as np
import softfloatpy as sf

QNAN = 0x7FC00000
SEED = 20240611
RANDOM_VECTORS = 1_000_000
CHUNK = 50_000


def init_worker():
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)


def fp(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def make(sign, exponent, fraction):
    return ((sign & 1) << 31) | ((exponent & 0xFF) << 23) | (fraction & 0x7FFFFF)


def fma_expected(a, b, c):
    result = bits_of(sf.f32_mul_add(fp(a), fp(b), fp(c)))
    return QNAN if is_nan(result) else result


def as_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def max_expected(b, c):
    if is_nan(b) or is_nan(c):
        return QNAN
    fb, fc = as_float(b), as_float(c)
    if fb > fc:
        return b
    if fc > fb:
        return c
    if fb == 0.0:
        return c if (b >> 31) else b
    return b


SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x80000001,  # smallest subnormal
    0x007FFFFF, 0x807FFFFF,  # largest subnormal
    0x00400000, 0x00000003,  # subnormals
    0x00800000, 0x80800000,  # smallest normal
    0x00800001, 0x01000000,
    0x3F800000, 0xBF800000,  # one
    0x3F800001, 0x3F7FFFFF,  # one plus and minus an ulp
    0x40000000, 0x3F000000,
    0x7F7FFFFF, 0xFF7FFFFF,  # largest normal
    0x7F000000, 0x1F800000,  # 2^127 and 2^-64
    0x20000000, 0x5F000000,
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000,  # quiet NaNs
    0x7F800001, 0x7FA00000,  # signaling NaNs
    0x7FC12345,
]


def directed(rng):
    vectors = []

    # Every combination of special operands
    for a in SPECIALS:
        for b in SPECIALS:
            for c in SPECIALS:
                vectors.append((0, a, b, c))

    # Ties: a power of two times b plus or minus half an ulp of the product
    count = 10000
    draws = rng.integers(0, 1 << 30, size=(5, count)).tolist()
    for sign_a, exp_a, sign_b, exp_b, fraction in zip(*draws):
        a = make(sign_a, 100 + exp_a % 55, 0)
        b = make(sign_b, 30 + exp_b % 195, fraction)
        product = bits_of(sf.f32_mul(fp(a), fp(b)))
        exp_p = (product >> 23) & 0xFF
        if 25 <= exp_p <= 250:
            vectors.append((0, a, b, make(fraction >> 29, exp_p - 24, 0)))

    # Overflow at the rounding boundary
    largest = 0x7F7FFFFF
    for c in (make(0, 103, 0), make(0, 102, 0), make(0, 103, 1), make(1, 103, 0),
              make(0, 104, 0), make(0, 80, 0), 0x00000000):
        for sign in (0, 1):
            vectors.append((0, largest ^ (sign << 31), 0x3F800000, c ^ (sign << 31)))
            vectors.append((0, 0x3F800000, largest ^ (sign << 31), c ^ (sign << 31)))
    vectors.append((0, 0x7F000000, 0x40000000, 0x00000000))
    vectors.append((0, 0x7F000000, 0x40000000, 0xFF7FFFFF))
    vectors.append((0, 0x5F800000, 0x5F800000, 0xFF7FFFFF))

    # Underflow at the rounding boundary: products near 2^-150 and 2^-149
    draws = rng.integers(0, 1 << 30, size=(7, count)).tolist()
    small_c = [0, 0x80000000, 1, 0x80000001]
    for exp_a, exp_b, frac_a, frac_b, mask, c_pick, c_frac in zip(*draws):
        exp_a = 1 + exp_a % 126
        exp_b = max(1, 101 - exp_a) + exp_b % 30
        a = make(frac_a >> 29, exp_a, frac_a & mask)
        b = make(frac_b >> 29, exp_b, frac_b & (mask >> 3))
        c = small_c[c_pick % 4] if c_pick & 4 else make(c_pick >> 29, 0, c_frac)
        vectors.append((0, a, b, c))
    for exp_a in range(1, 127):
        exp_b = 104 - exp_a
        for fraction in (0, 1, 0x400000, 0x7FFFFF):
            for offset in (-1, 0, 1):
                if 0 < exp_b + offset < 255:
                    vectors.append((0, make(0, exp_a, fraction), make(0, exp_b + offset, 0), 0))
                    vectors.append((0, make(0, exp_a, fraction), make(1, exp_b + offset, 0), 0x80000000))

    # Exact cancellation of short significands gives +0, and -0 stays -0
    draws = rng.integers(0, 1 << 30, size=(4, count)).tolist()
    for exp_a, exp_b, frac_a, frac_b in zip(*draws):
        a = make(frac_a >> 29, 1 + exp_a % 254, (frac_a & 0x7FF) << 12)
        b = make(frac_b >> 29, 1 + exp_b % 254, (frac_b & 0x7FF) << 12)
        product = bits_of(sf.f32_mul(fp(a), fp(b)))
        vectors.append((0, a, b, product ^ 0x80000000))
    for sign_a in (0, 1):
        for sign_c in (0, 1):
            vectors.append((0, make(sign_a, 0, 0), 0x3F800000, make(sign_c, 0, 0)))
            vectors.append((0, make(sign_a, 0, 1), 0x00000001, make(sign_c, 0, 0)))

    # Max of specials against each other
    for b in SPECIALS:
        for c in SPECIALS:
            vectors.append((1, 0x3F800000, b, c))
    return vectors


def pack(sign, exponent, fraction):
    return (((sign & 1) << 31) | ((exponent & 0xFF) << 23) | (fraction & 0x7FFFFF)).astype(np.uint32)


def random_vectors(rng, count):
    kind = rng.integers(0, 8, size=count)
    words = rng.integers(0, 1 << 32, size=(3, count), dtype=np.uint64).astype(np.int64)
    delta = rng.integers(-80, 81, size=count)
    exp_a = rng.integers(64, 191, size=count)
    exp_b = rng.integers(64, 191, size=count)
    sign = words >> 31
    a = words[0].astype(np.uint32)
    b = words[1].astype(np.uint32)
    c = words[2].astype(np.uint32)
    op = np.zeros(count, dtype=np.uint32)

    # Addend exponent within 80 binades of the product
    pick = (kind == 1) | (kind == 2)
    exp_c = np.clip(exp_a + exp_b - 127 + delta, 0, 254)
    a = np.where(pick, pack(sign[0], exp_a, words[0]), a)
    b = np.where(pick, pack(sign[1], exp_b, words[1]), b)
    c = np.where(pick, pack(sign[2], exp_c, words[2]), c)

    # Near cancellation: c is minus the rounded product moved a few ulps
    pick = (kind == 3) | (kind == 4)
    near_a = pack(sign[0], exp_a, words[0])
    near_b = pack(sign[1], exp_b, words[1])
    with np.errstate(over="ignore", under="ignore"):
        product = (near_a.view(np.float32) * near_b.view(np.float32)).view(np.uint32).astype(np.int64)
    magnitude = np.clip((product & 0x7FFFFFFF) + delta % 9 - 4, 0, 0x7F7FFFFF)
    near_c = ((product & 0x80000000) ^ 0x80000000) | magnitude
    a = np.where(pick, near_a, a)
    b = np.where(pick, near_b, b)
    c = np.where(pick, near_c.astype(np.uint32), c)

    # Subnormal inputs
    pick = kind == 5
    exp_any = (words >> 23) & 0xFF
    a = np.where(pick, pack(sign[0], np.where(words[0] & 1, 0, exp_any[0]), words[0]), a)
    b = np.where(pick, pack(sign[1], np.where(words[1] & 2, 0, exp_any[1]), words[1]), b)
    c = np.where(pick, pack(sign[2], np.where(words[2] & 4, 0, exp_any[2]), words[2]), c)

    # Results in and near the subnormal range
    pick = kind == 6
    low_a = exp_a - 63
    low_b = np.clip(128 - low_a + delta % 40 - 30, 1, 254)
    a = np.where(pick, pack(sign[0], low_a, words[0]), a)
    b = np.where(pick, pack(sign[1], low_b, words[1]), b)
    c = np.where(pick, pack(sign[2], exp_any[2] & 0x03, words[2]), c)

    # Max of random values, with equal magnitudes now and then
    pick = kind == 7
    op = np.where(pick, 1, op)
    c = np.where(pick & ((b & 1) == 1), b ^ (c & 0x80000000), c)

    return list(zip(op.tolist(), a.tolist(), b.tolist(), c.tolist()))


def expected_lines(vectors):
    lines = []
    for op, a, b, c in vectors:
        expected = max_expected(b, c) if op else fma_expected(a, b, c)
        word = (op << 128) | (a << 96) | (b << 64) | (c << 32) | expected
        lines.append(f"{word:033x}\n")
    return "".join(lines)


def main():
    build_dir = sys.argv[1]
    os.makedirs(build_dir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    init_worker()

    print("fma32 gen: directed vectors", flush=True)
    vectors = directed(rng)
    directed_count = len(vectors)
    print(f"fma32 gen: {directed_count} directed, now {RANDOM_VECTORS} random", flush=True)
    vectors += random_vectors(rng, RANDOM_VECTORS)

    # Softfloat runs in worker processes, in chunks kept in order
    chunks = [vectors[i:i + CHUNK] for i in range(0, len(vectors), CHUNK)]
    with multiprocessing.Pool(initializer=init_worker) as pool:
        texts = pool.map(expected_lines, chunks)
    path = os.path.join(build_dir, "fma32_vectors.hex")
    with open(path, "w") as out:
        out.writelines(texts)
    with open(os.path.join(build_dir, "fma32_count.txt"), "w") as out:
        out.write(f"{len(vectors)}\n")
    print(f"fma32 gen: wrote {len(vectors)} vectors", flush=True)


if __name__ == "__main__":
    main()
