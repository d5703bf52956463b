#!/usr/bin/env python3
"""Interleaved accumulation chains for the reduction unit test.

Writes two independent phases (the testbench resets between them):
  reduce_in_<phase>.hex   one input vector per line
  reduce_out_<phase>.hex  the expected final vectors in input order
Expected values apply softfloat's binary32 fused multiply-add, or max, to
each accumulator element in chain order.
"""

import os
import sys

import numpy as np
import softfloatpy as sf

SEED = 7177
ACC_VECTORS = 64
LANES = 32
QNAN = 0x7FC00000
MODE_SUM, MODE_MEAN, MODE_MAX = 0, 1, 2
ABORT_QID, ABORT_JOB = 2, 1
PHASES = {"a": 1500, "b": 2500}

SPECIAL_VALUES = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
                  0x7F800001, 0x00000001, 0x807FFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000]


def fp(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def fma(a, b, c):
    result = bits_of(sf.f32_mul_add(fp(a), fp(b), fp(c)))
    return QNAN if is_nan(result) else result


def order_key(bits):
    # Total order on non-NaN encodings with -0 below +0
    return (~bits & 0x7FFFFFFF) if bits >> 31 else (0x80000000 | bits)


def fmax(acc, x):
    if is_nan(acc) or is_nan(x):
        return QNAN
    return x if order_key(x) > order_key(acc) else acc


def random_vector(rng, mode):
    pick = rng.random(LANES)
    sign = rng.integers(0, 2, LANES)
    exponent = np.where(pick < 0.06, 0, rng.integers(100, 150, LANES))
    values = (sign << 31) | (exponent << 23) | rng.integers(0, 1 << 23, LANES)
    specials = np.array(SPECIAL_VALUES)[rng.integers(0, len(SPECIAL_VALUES), LANES)]
    values = np.where(pick < (0.04 if mode == MODE_MAX else 0.01), specials, values)
    return [int(v) for v in values]


def random_weight(rng, mode):
    if mode == MODE_MAX:
        return 0x3F800000
    pick = rng.random()
    if pick < 0.03:
        return [0x7F800000, 0x7FC00000, 0x00000003, 0x80400000, 0x00000000][int(rng.integers(5))]
    if pick < 0.2:
        return 0x3F800000
    return (int(rng.integers(2)) << 31) | (int(rng.integers(110, 140)) << 23) | int(rng.integers(1 << 23))


class Allocator:
    def __init__(self, size):
        self.used = [False] * size

    def take(self, vectors):
        for base in range(len(self.used) - vectors, -1, -vectors):
            if not any(self.used[base:base + vectors]):
                for i in range(base, base + vectors):
                    self.used[i] = True
                return base
        return None

    def give(self, base, vectors):
        for i in range(base, base + vectors):
            self.used[i] = False


def make_phase(rng, requests_wanted, with_abort):
    """Return input lines and expected output lines for one phase."""
    alloc = Allocator(ACC_VECTORS)
    active = []
    inputs, outputs = [], []
    row_id = 0
    requests = 0
    abort_open = False
    last = None
    while requests < requests_wanted or active:
        # Start a new row now and then, while space allows
        if requests < requests_wanted and (len(active) < 2 or (len(active) < 10 and rng.random() < 0.25)):
            acc_class = int(rng.choice([0, 0, 0, 1, 2, 3]))
            vectors = 1 << acc_class
            base = alloc.take(vectors)
            if base is not None:
                mode = int(rng.choice([MODE_SUM, MODE_SUM, MODE_MEAN, MODE_MAX]))
                qid, job = int(rng.integers(4)), int(rng.integers(2))
                if with_abort and 0.3 * requests_wanted < requests < 0.5 * requests_wanted:
                    qid, job = ABORT_QID, ABORT_JOB
                    abort_open = True
                elif (qid, job) == (ABORT_QID, ABORT_JOB):
                    job = 0
                nnz = int(rng.integers(1, 12))
                active.append(dict(row=row_id, qid=qid, job=job, mode=mode, acc_class=acc_class,
                                   vectors=vectors, base=base, nnz=nnz, done=0, acc=None))
                row_id += 1
        if not active:
            continue

        # Repeat the last row often so that hits on one address come close
        if last is not None and last in active and rng.random() < 0.4:
            row = last
        else:
            row = active[int(rng.integers(len(active)))]
        last = row
        first = row["done"] == 0
        final = row["done"] == row["nnz"] - 1
        weight = random_weight(rng, row["mode"])
        if first:
            row["acc"] = [[0] * LANES for _ in range(row["vectors"])]
        for index in range(row["vectors"]):
            data = random_vector(rng, row["mode"])
            acc = row["acc"][index]
            for lane in range(LANES):
                if row["mode"] == MODE_MAX:
                    if first:
                        acc[lane] = QNAN if is_nan(data[lane]) else data[lane]
                    else:
                        acc[lane] = fmax(acc[lane], data[lane])
                else:
                    acc[lane] = fma(weight, data[lane], 0 if first else acc[lane])
            fields = [row["qid"], row["job"], row["row"], int(first), int(final), row["mode"], weight,
                      row["base"], row["acc_class"], index, int(index == row["vectors"] - 1)]
            inputs.append(" ".join(f"{v:x}" for v in fields) + " " +
                          " ".join(f"{v:08x}" for v in data))
            if final:
                outputs.append(" ".join(f"{v:x}" for v in (row["qid"], row["job"], row["row"], index)) +
                               " " + " ".join(f"{v:08x}" for v in acc))
        row["done"] += 1
        requests += 1
        if final:
            alloc.give(row["base"], row["vectors"])
            active.remove(row)
    return inputs, outputs, abort_open


def main():
    build_dir = sys.argv[1]
    os.makedirs(build_dir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    for phase, requests in PHASES.items():
        inputs, outputs, aborted = make_phase(rng, requests, with_abort=(phase == "b"))
        with open(os.path.join(build_dir, f"reduce_in_{phase}.hex"), "w") as out:
            out.write("\n".join(inputs) + "\n")
        with open(os.path.join(build_dir, f"reduce_out_{phase}.hex"), "w") as out:
            out.write("\n".join(outputs) + "\n")
        print(f"reduce gen: phase {phase}: {len(inputs)} vectors in, {len(outputs)} final, "
              f"abort {'yes' if aborted else 'no'}", flush=True)


if __name__ == "__main__":
    main()
