#!/usr/bin/env python3
"""Stimulus and expected results for the output writer testbench."""

import os
import random
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

QUEUES = 4
FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
MODE_SUM, MODE_MEAN, MODE_MAX = 0, 1, 2
OUT_FP32, OUT_BF16 = 0, 1
FAIL_NONE, FAIL_BRESP = 0, 1
DIMS = [4, 5, 8, 16, 17, 31, 32, 33, 64, 100, 128, 255, 256, 257, 300, 512, 700, 1000, 1024]
MEAN_COUNTS = [1, 2, 3, 5, 7, 9, 10, 11, 13, 25, 49, 100, 127, 255, 1000, 65535, 65536,
               0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFE, 0xFFFFFFFF]

ONE_F128 = sf.f32_to_f128(sf.Float32.from_bytes((0x3F800000).to_bytes(4, "big")))


def f32(value):
    return sf.Float32.from_bytes(value.to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(value):
    return (value & 0x7F800000) == 0x7F800000 and (value & 0x7FFFFF) != 0


def recip32(count):
    """Binary32 reciprocal of an unsigned count, from a binary128 quotient."""
    quotient = sf.f128_div(ONE_F128, sf.ui32_to_f128(sf.UInt32.from_int(count)))
    return bits32(sf.f128_to_f32(quotient))


def mul32(a, b):
    product = bits32(sf.f32_mul(f32(a), f32(b)))
    return FP32_QNAN if is_nan32(product) else product


def to_bf16(value):
    if is_nan32(value):
        return BF16_QNAN
    array = np.array([value], dtype=np.uint32).view(np.float32)
    return int(array.astype(ml_dtypes.bfloat16).view(np.uint16)[0])


def random_value(rng):
    kind = rng.random()
    if kind < 0.55:
        sign = rng.getrandbits(1) << 31
        return sign | (rng.randint(100, 154) << 23) | rng.getrandbits(23)
    if kind < 0.65:
        return rng.getrandbits(1) << 31 | rng.getrandbits(23)
    if kind < 0.72:
        return rng.getrandbits(1) << 31 | (rng.randint(1, 30) << 23) | rng.getrandbits(23)
    if kind < 0.77:
        return rng.getrandbits(1) << 31 | (rng.randint(230, 254) << 23) | rng.getrandbits(23)
    if kind < 0.82:
        return rng.choice([0x00000000, 0x80000000])
    if kind < 0.86:
        return rng.choice([0x7F800000, 0xFF800000])
    if kind < 0.89:
        return FP32_QNAN
    # Values that round to a BF16 tie
    return rng.getrandbits(1) << 31 | (rng.randint(100, 154) << 23) | (rng.getrandbits(7) << 16) | 0x8000


def make_job(rng, queue, desc_index, region, *, rows=None, dim=None, fail=FAIL_NONE, small=False):
    out_fmt = rng.choice([OUT_FP32, OUT_BF16])
    mode = rng.choice([MODE_SUM, MODE_MEAN, MODE_MAX, MODE_MEAN])
    if dim is None:
        dim = rng.choice(DIMS[:6] if small else DIMS)
    if rows is None:
        rows = rng.choice([0, 1, 1, 2, 3, 4, 5, 6])
    osize = 2 if out_fmt == OUT_BF16 else 4
    row_bytes = dim * osize
    stride = (row_bytes + 3) // 4 * 4 + 4 * rng.choice([0, 0, 1, 3, 17])
    # Start near the end of a 4 KB page so that rows straddle it
    page_offset = rng.choice([4 * rng.randint(0, 1023), 4096 - 4 * rng.randint(1, 64)])
    out_addr = region + page_offset
    last_slice = (dim + 255) // 256 - 1
    slices = []
    for row in range(rows):
        empty = rng.random() < 0.15
        if mode == MODE_MEAN:
            nnz = rng.choice(MEAN_COUNTS + [rng.getrandbits(32) | 1, rng.randint(1, 4000)])
            if rng.random() < 0.2:
                nnz = 1 << rng.randint(0, 31)
        else:
            nnz = rng.randint(1, 80)
        for s in range(last_slice + 1):
            elems = min(256, dim - 256 * s)
            nvec = (elems + 31) // 32
            data = []
            expect = []
            if not empty:
                values = [random_value(rng) for _ in range(elems)]
                data = values + [0] * (nvec * 32 - elems)
                scale = recip32(nnz) if mode == MODE_MEAN else 0x3F800000
                for value in values:
                    result = mul32(value, scale)
                    expect.append(to_bf16(result) if out_fmt == OUT_BF16 else result)
            else:
                expect = [0] * elems
            slices.append((row, s, int(empty), nnz, elems, data, expect))
    rng.shuffle(slices)
    return {
        "queue": queue, "desc_index": desc_index, "job_tag": rng.getrandbits(16), "rows": rows,
        "last_slice": last_slice, "out_fmt": out_fmt, "mode": mode, "out_addr": out_addr,
        "stride": stride, "fail": fail, "slices": slices,
    }


def write_set(path, jobs):
    with open(path, "w") as handle:
        handle.write(f"{len(jobs):x}\n")
        for job in jobs:
            handle.write(" ".join(f"{job[key]:x}" for key in (
                "queue", "desc_index", "job_tag", "rows", "last_slice", "out_fmt", "mode",
                "out_addr", "stride", "fail")) + f" {len(job['slices']):x}\n")
            for row, s, empty, nnz, elems, data, expect in job["slices"]:
                handle.write(f"{row:x} {s:x} {empty:x} {nnz:x} {elems:x}\n")
                if data:
                    handle.write(" ".join(f"{word:x}" for word in data) + "\n")
                handle.write(" ".join(f"{word:x}" for word in expect) + "\n")


def main():
    build_dir = sys.argv[1]
    os.makedirs(build_dir, exist_ok=True)
    rng = random.Random(20240611)

    # Queue rings
    ring_logs = [3, 2, 4, 1]
    with open(os.path.join(build_dir, "queues.txt"), "w") as handle:
        for queue in range(QUEUES):
            handle.write(f"{0x08000000 + queue * 0x10000:x} {ring_logs[queue]:x}\n")

    region = [0x10000000]

    def next_region():
        region[0] += 0x100000
        return region[0]

    # Main set: every queue, every format and mode, two write-response faults
    desc = [rng.randint(0, 40) for _ in range(QUEUES)]
    jobs = []
    for index in range(44):
        queue = index % QUEUES
        fail = FAIL_BRESP if index in (9, 30) else FAIL_NONE
        rows = rng.randint(2, 5) if fail else None
        jobs.append(make_job(rng, queue, desc[queue], next_region(), rows=rows, fail=fail))
        desc[queue] = (desc[queue] + 1) & 0xFFFF
    write_set(os.path.join(build_dir, "set_main.txt"), jobs)

    # Set that a reset interrupts, and the set after it
    jobs = [make_job(rng, i % QUEUES, i // QUEUES, next_region(), rows=rng.randint(2, 6)) for i in range(8)]
    write_set(os.path.join(build_dir, "set_reset.txt"), jobs)
    jobs = [make_job(rng, i % QUEUES, 100 + i // QUEUES, next_region()) for i in range(12)]
    write_set(os.path.join(build_dir, "set_after.txt"), jobs)

    # Record priority: many small slices on queues 1 to 3, one idle job on queue 0
    jobs = [make_job(rng, 0, 7, next_region(), rows=3, dim=8)]
    for i in range(9):
        jobs.append(make_job(rng, 1 + i % 3, 20 + i // 3, next_region(), rows=6, small=True))
    write_set(os.path.join(build_dir, "set_priority.txt"), jobs)

    # Reciprocal sweep
    counts = list(range(1, 1 << 16))
    for shift in range(32):
        for delta in (-1, 0, 1):
            value = (1 << shift) + delta
            if 0 < value < (1 << 32):
                counts.append(value)
    counts += [0xFFFFFFFF, 0xFFFFFFFE, 0xAAAAAAAB, 0xC0000000, 0x80000001]
    counts += [rng.getrandbits(32) | 1 for _ in range(20000)]
    counts += [rng.randint(1 << 24, 1 << 26) for _ in range(5000)]
    with open(os.path.join(build_dir, "recip.txt"), "w") as handle:
        handle.write(f"{len(counts):x}\n")
        for count in counts:
            handle.write(f"{count:x} {recip32(count):x}\n")

    # Multiplier sweep: one scale per word, with NaN and signalling NaN lanes and scales
    words = 20000
    with open(os.path.join(build_dir, "fmul.txt"), "w") as handle:
        handle.write(f"{words:x}\n")
        for index in range(words):
            out_fmt = OUT_BF16 if index % 2 else OUT_FP32
            if index % 4 < 2:
                scale = recip32(rng.choice([rng.randint(1, 300), rng.getrandbits(32) | 1]))
            else:
                scale = rng.choice([random_value(rng), rng.getrandbits(32), 0x7F800001])
            lanes = [random_value(rng) if rng.random() < 0.8 else rng.getrandbits(32) for _ in range(16)]
            word = 0
            if out_fmt == OUT_FP32:
                for lane in range(8):
                    word |= mul32(lanes[lane], scale) << (32 * lane)
            else:
                for lane in range(16):
                    word |= to_bf16(mul32(lanes[lane], scale)) << (16 * lane)
            fields = " ".join(f"{value:x}" for value in lanes)
            handle.write(f"{out_fmt} {scale:x} {fields} {word:064x}\n")
    # Abort while the item queue is full: wide rows on every queue
    jobs = [make_job(rng, i % QUEUES, 60 + i // QUEUES, next_region(), rows=4, dim=1024) for i in range(8)]
    write_set(os.path.join(build_dir, "set_full.txt"), jobs)

    print(f"gen: wrote stimulus to {build_dir}, {len(counts)} reciprocal counts, {words} multiplier words")


if __name__ == "__main__":
    main()
