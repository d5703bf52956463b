#!/usr/bin/env python3
"""Table-row beats and expected vectors for the aligner and converter test.

Writes two independent phases (the testbench resets between them):
  align_in_<phase>.hex   per request a header line, then one line per beat
  align_out_<phase>.hex  the expected vectors in order
Widening uses ml-dtypes and NumPy, INT8 dequantization softfloat's fused
multiply-add, so no value comes from the design.
"""

import os
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

SEED = 4242
QNAN = 0x7FC00000
FP32, BF16, FP16, INT8 = 0, 1, 2, 3
ELEM_BYTES = {FP32: 4, BF16: 2, FP16: 2, INT8: 1}
ABORT_QID, ABORT_JOB = 2, 1
PHASES = {"a": 300, "b": 700}
BEAT = 64
LANES = 32


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def canonical(bits):
    return QNAN if is_nan(bits) else bits


def fp(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def dequant(scale, q, bias):
    q_float = sf.i32_to_f32(sf.Int32.from_bytes((q & 0xFFFFFFFF).to_bytes(4, "big")))
    value = sf.f32_mul_add(fp(scale), q_float, fp(bias))
    return canonical(int.from_bytes(value.to_bytes(), "big"))


def random_fp32(rng, count):
    pick = rng.random(count)
    words = rng.integers(0, 1 << 32, count, dtype=np.uint64)
    exponent = np.where(pick < 0.1, 0, np.where(pick < 0.15, 255, rng.integers(90, 165, count)))
    mixed = (words & 0x807FFFFF) | (exponent.astype(np.uint64) << 23)
    return np.where(pick < 0.2, words, mixed).astype(np.uint32)


def random_half(rng, count):
    pick = rng.random(count)
    words = rng.integers(0, 1 << 16, count).astype(np.uint16)
    subnormal = words & 0x83FF
    return np.where(pick < 0.15, subnormal, words).astype(np.uint16)


def widen(fmt, raw):
    """Expected binary32 bits of the element bytes of one slice."""
    if fmt == FP32:
        values = np.frombuffer(raw, dtype="<u4")
    elif fmt == BF16:
        halves = np.frombuffer(raw, dtype="<u2").view(ml_dtypes.bfloat16)
        values = halves.astype(np.float32).view(np.uint32)
    else:
        halves = np.frombuffer(raw, dtype="<u2").view(np.float16)
        values = halves.astype(np.float32).view(np.uint32)
    return [canonical(int(v)) for v in values]


def make_request(rng, qid, job, row):
    fmt = int(rng.integers(4))
    esize = ELEM_BYTES[fmt]
    slice_index = int(rng.choice([0, 0, 1, 2, 3]))
    pick = rng.random()
    if pick < 0.3:
        elems = 256
    elif pick < 0.5:
        elems = int(rng.choice([32, 64, 96, 128, 33, 31, 65]))
    else:
        elems = int(rng.integers(1, 257))
    start = int(rng.integers(0, 1024)) * 4

    # Memory image of the row from its start address
    size = 8 + 256 * 4 * 4 + 2 * BEAT
    memory = bytearray(rng.integers(0, 256, size + start % BEAT, dtype=np.uint8).tobytes())
    base = start % BEAT
    scale = bias = 0
    if fmt == INT8:
        header = random_fp32(rng, 2)
        if rng.random() < 0.7:
            header[0] = np.float32(rng.uniform(-0.1, 0.1)).view(np.uint32)
            header[1] = np.float32(rng.uniform(-4, 4)).view(np.uint32)
        scale, bias = int(header[0]), int(header[1])
        memory[base:base + 8] = header.astype("<u4").tobytes()
        elem_start = base + 8 + 256 * slice_index
        raw = rng.integers(0, 256, elems, dtype=np.uint8).tobytes()
    else:
        elem_start = base + 256 * slice_index * esize
        if fmt == FP32:
            raw = random_fp32(rng, elems).astype("<u4").tobytes()
        else:
            raw = random_half(rng, elems).astype("<u2").tobytes()
    memory[elem_start:elem_start + len(raw)] = raw

    # Beats in the order the return buffer releases them
    if fmt == INT8 and slice_index > 0:
        hdr_beats = (base + 8 + BEAT - 1) // BEAT
        header_lines = [0] if hdr_beats == 1 else [0, BEAT]
        first_line = elem_start // BEAT * BEAT
        element_lines = list(range(first_line, elem_start + elems, BEAT))
        lines = header_lines + element_lines
    else:
        hdr_beats = 0
        first_line = 0 if fmt == INT8 else elem_start // BEAT * BEAT
        lines = list(range(first_line, elem_start + elems * esize, BEAT))
    beats = [bytes(memory[line:line + BEAT]) for line in lines]
    meta = dict(qid=qid, job=job, row=row, fmt=fmt, elems=elems, hdr_off=base if fmt == INT8 else 0,
                hdr_beats=hdr_beats, elem_off=elem_start % BEAT, beats=len(beats))

    # Expected vectors of 32 lanes, zero past the slice end
    if fmt == INT8:
        values = [dequant(scale, int(q), bias) for q in np.frombuffer(raw, dtype=np.int8)]
    else:
        values = widen(fmt, raw)
    vectors = []
    count = (elems + LANES - 1) // LANES
    for index in range(count):
        lanes = values[index * LANES:(index + 1) * LANES]
        vectors.append(lanes + [0] * (LANES - len(lanes)))
    return meta, beats, vectors


def make_phase(rng, count, with_abort):
    inputs, outputs = [], []
    for row in range(count):
        qid, job = int(rng.integers(4)), int(rng.integers(2))
        if (qid, job) == (ABORT_QID, ABORT_JOB):
            job = 0
        if with_abort and 0.3 * count <= row < 0.45 * count:
            qid, job = ABORT_QID, ABORT_JOB
        meta, beats, vectors = make_request(rng, qid, job, row)
        inputs.append("R " + " ".join(f"{meta[k]:x}" for k in
                                      ("qid", "job", "row", "fmt", "elems", "hdr_off", "hdr_beats",
                                       "elem_off", "beats")))
        for data in beats:
            inputs.append("B " + data[::-1].hex())
        for index, lanes in enumerate(vectors):
            outputs.append(f"{qid:x} {job:x} {row:x} {index:x} {int(index == len(vectors) - 1):x} " +
                           " ".join(f"{v:08x}" for v in lanes))
    return inputs, outputs


def main():
    build_dir = sys.argv[1]
    os.makedirs(build_dir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    for phase, count in PHASES.items():
        inputs, outputs = make_phase(rng, count, with_abort=(phase == "b"))
        with open(os.path.join(build_dir, f"align_in_{phase}.hex"), "w") as out:
            out.write("\n".join(inputs) + "\nE\n")
        with open(os.path.join(build_dir, f"align_out_{phase}.hex"), "w") as out:
            out.write("\n".join(outputs) + "\n")
        print(f"align_conv gen: phase {phase}: {count} requests, {len(outputs)} vectors", flush=True)


if __name__ == "__main__":
    main()
