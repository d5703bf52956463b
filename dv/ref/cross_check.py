#!/usr/bin/env python3
# Model cross-check against independent references

import argparse
import json
import random
import struct
import subprocess
import sys
from pathlib import Path

try:
    import ml_dtypes
    import numpy as np
    import softfloatpy as sf
except ImportError as error:
    print(f"FAIL: cross_check missing Python package ({error.name})")
    sys.exit(1)

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen_cases  # noqa: E402

FP32_ONE = 0x3F800000
FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
UNIT_ROUNDOFF = 2.0 ** -24
SMALLEST_SUBNORMAL = 2.0 ** -149
FORMAT_CODES = {"fp32": 0, "bf16": 1, "fp16": 2, "int8": 3}
MODE_CODES = {"sum": 0, "mean": 1, "max": 2}
LENGTH_BUCKETS = [(1, 1), (2, 4), (5, 16), (17, 64), (65, 1 << 32)]


# Binary32 references

def to_soft(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_soft(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def is_finite(bits):
    return (bits & 0x7F800000) != 0x7F800000


def canonical(bits):
    return FP32_QNAN if is_nan(bits) else bits


def as_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def float_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def reference_fma(a, b, c):
    return canonical(from_soft(sf.f32_mul_add(to_soft(a), to_soft(b), to_soft(c))))


def reference_mul(a, b):
    return canonical(from_soft(sf.f32_mul(to_soft(a), to_soft(b))))


def reference_max(a, b):
    if is_nan(a) or is_nan(b):
        return FP32_QNAN
    fa, fb = as_float(a), as_float(b)
    if fa == 0.0 and fb == 0.0:
        return 0 if 0 in (a, b) else 0x80000000
    return a if fa > fb else b


def reference_recip(count):
    # Round 1/count to nearest even binary32 with exact integer arithmetic
    power_of_two = count & (count - 1) == 0
    exponent = -(count.bit_length() - 1) if power_of_two else -count.bit_length()
    significand, remainder = divmod(1 << (23 - exponent), count)
    if 2 * remainder > count or (2 * remainder == count and significand & 1):
        significand += 1
    if significand == 1 << 24:
        significand >>= 1
        exponent += 1
    return ((exponent + 127) << 23) | (significand & 0x7FFFFF)


def softfloat_recip(count):
    return from_soft(sf.f32_div(to_soft(FP32_ONE), sf.ui32_to_f32(sf.UInt32.from_bytes(count.to_bytes(4, "big")))))


def widen_bf16(values):
    array = np.asarray(values, dtype=np.uint16).view(ml_dtypes.bfloat16)
    return [int(x) for x in array.astype(np.float32).view(np.uint32)]


def widen_fp16(values):
    # ml-dtypes has no binary16 type, so NumPy's IEEE float16 is used
    array = np.asarray(values, dtype=np.uint16).view(np.float16)
    return [int(x) for x in array.astype(np.float32).view(np.uint32)]


def narrow_bf16(values):
    array = np.asarray(values, dtype=np.uint32)
    with np.errstate(invalid="ignore"):
        narrowed = array.view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
    return [BF16_QNAN if is_nan(int(v)) else int(h) for v, h in zip(values, narrowed)]


# Chains of one job

def element_values(job):
    fmt = job["fmt"]
    if fmt == "fp32":
        return [[int(x, 16) for x in row] for row in job["table"]]
    if fmt in ("bf16", "fp16"):
        widen = widen_bf16 if fmt == "bf16" else widen_fp16
        return [widen([int(x, 16) for x in row]) for row in job["table"]]
    rows = []
    for row in job["table"]:
        scale, bias = int(row["scale"], 16), int(row["bias"], 16)
        rows.append([reference_fma(scale, float_bits(float(q)), bias) for q in row["q"]])
    return rows


def reference_job(job, bound_stats):
    dim = job["dim"]
    mode = job["mode"]
    table = element_values(job)
    soft_table = [[to_soft(x) for x in row] for row in table]
    soft_zero = to_soft(0)
    outputs = []
    for csr_row in job["rows"]:
        count = len(csr_row)
        terms = [(int(weight, 16) if job["weighted"] and mode != "max" else FP32_ONE, column)
                 for column, weight in csr_row]
        soft_weights = [to_soft(weight) for weight, _ in terms]
        recip = reference_recip(count) if count else 0
        results = []
        for element in range(dim):
            if count == 0:
                results.append(0)
            elif mode == "max":
                accumulator = canonical(table[terms[0][1]][element])
                for _, column in terms[1:]:
                    accumulator = reference_max(accumulator, table[column][element])
                results.append(accumulator)
            else:
                accumulator = soft_zero
                for soft_weight, (_, column) in zip(soft_weights, terms):
                    accumulator = sf.f32_mul_add(soft_weight, soft_table[column][element], accumulator)
                result = canonical(from_soft(accumulator))
                if mode == "mean":
                    result = reference_mul(result, recip)
                results.append(result)
        if count:
            record_bound(bound_stats, mode, terms, table, results)
        if job["out_fmt"] == "bf16":
            results = narrow_bf16(results)
        outputs.append(results)
    return outputs, table


def record_bound(stats, mode, terms, table, results):
    # Compare the binary32 chains of one row with the same chains in float64
    count = len(terms)
    weight_bits = np.array([w for w, _ in terms], dtype=np.uint32)
    element_bits = np.array([table[column] for _, column in terms], dtype=np.uint32)
    result_bits = np.array(results, dtype=np.uint32)
    finite = lambda bits: (bits & 0x7F800000) != 0x7F800000
    usable = finite(element_bits).all(axis=0) & finite(result_bits) & bool(finite(weight_bits).all())
    if not usable.any():
        return
    weights = weight_bits.view(np.float32).astype(np.float64)
    elements = element_bits.view(np.float32).astype(np.float64)[:, usable]
    results64 = result_bits.view(np.float32).astype(np.float64)[usable]

    if mode == "max":
        stats["max_checked"] += int(usable.sum())
        if not np.array_equal(np.max(elements, axis=0), results64):
            stats["max_failures"].append(count)
        return

    products = weights[:, None] * elements
    exact = np.sum(products, axis=0)
    magnitude = np.sum(np.abs(products), axis=0)
    roundings = count
    if mode == "mean":
        exact = exact / count
        magnitude = magnitude / count
        roundings += 2
    error = np.abs(results64 - exact)
    gamma = roundings * UNIT_ROUNDOFF / (1 - roundings * UNIT_ROUNDOFF)
    slack = magnitude * count * 2.0 ** -52 + roundings * SMALLEST_SUBNORMAL
    bound = gamma * magnitude + slack

    key = next((low, high) for low, high in LENGTH_BUCKETS if low <= count <= high)
    bucket = stats["buckets"].setdefault(key, {"chains": 0, "worst": 0.0, "worst_relative": 0.0,
                                               "allowed": 0})
    bucket["chains"] += int(usable.sum())
    bucket["allowed"] = max(bucket["allowed"], roundings)
    positive = magnitude > 0
    if positive.any():
        used = (error[positive] - slack[positive]) / (UNIT_ROUNDOFF * magnitude[positive])
        bucket["worst"] = max(bucket["worst"], float(np.max(used)))
    normal = np.abs(exact) >= 2.0 ** -126
    if normal.any():
        bucket["worst_relative"] = max(bucket["worst_relative"],
                                       float(np.max(error[normal] / np.abs(exact[normal]))))
    if (error > bound).any():
        index = int(np.argmax(error - bound))
        stats["bound_failures"].append((count, float(error[index]), float(bound[index])))


# Model driver

def run_cli(cli, text):
    done = subprocess.run([cli], input=text, capture_output=True, text=True, check=False)
    if done.returncode != 0:
        raise RuntimeError(f"model_cli exited {done.returncode}: {done.stdout[-300:]} {done.stderr[-300:]}")
    return done.stdout.splitlines()


def row_bytes_hex(job, row):
    if job["fmt"] == "int8":
        data = struct.pack("<II", int(row["scale"], 16), int(row["bias"], 16))
        data += bytes(q & 0xFF for q in row["q"])
        return data.hex()
    size = 4 if job["fmt"] == "fp32" else 2
    return b"".join(int(x, 16).to_bytes(size, "little") for x in row).hex()


def job_text(job):
    header = [FORMAT_CODES[job["fmt"]], job["dim"], MODE_CODES[job["mode"]], int(job["weighted"]),
              int(job["out_fmt"] == "bf16"), job["table_offset"], job["table_stride"],
              job["rowptr_start"], len(job["table"]), len(job["rows"])]
    lines = ["job " + " ".join(str(x) for x in header)]
    lines += ["table " + row_bytes_hex(job, row) for row in job["table"]]
    for csr_row in job["rows"]:
        lines.append(" ".join(["row", str(len(csr_row))] + [f"{c} {w}" for c, w in csr_row]))
    return "\n".join(lines) + "\n"


def parse_jobs(lines, job_count):
    results = []
    current = None
    for line in lines:
        words = line.split()
        if words[0] == "job":
            current = {"status": words[2:], "rows": {}}
            results.append(current)
        elif words[0] == "out":
            current["rows"][int(words[1])] = None if words[2] == "missing" else [int(x, 16) for x in words[2:]]
        else:
            raise RuntimeError(f"unexpected model_cli output: {line}")
    if len(results) != job_count:
        raise RuntimeError(f"model_cli answered {len(results)} of {job_count} jobs")
    return results


# Primitive sweeps

def primitive_sweeps(cli, seed):
    rng = random.Random(seed)
    queries = []

    # Collect the operands of each sweep
    for h in range(1 << 16):
        queries.append(("bf16", (h,)))
        queries.append(("fp16", (h,)))
    for q in range(-128, 128):
        queries.append(("int8", (q,)))
    counts = list(range(1, 1 << 16)) + [(1 << 24) - 1, 1 << 24, (1 << 24) + 1, (1 << 24) + 3,
                                        (3 << 23) + 1, (1 << 31) - 1, 1 << 31, (1 << 32) - 1]
    counts += [rng.randint(1 << 16, (1 << 32) - 1) for _ in range(2000)]
    for count in counts:
        queries.append(("recip", (count,)))
    specials = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF,
                0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC12345, 0x3F800000, 0xBF800000]

    def operand():
        pick = rng.random()
        if pick < 0.1:
            return rng.choice(specials)
        if pick < 0.25:
            return (rng.getrandbits(1) << 31) | rng.randint(1, 0x7FFFFF)
        if pick < 0.6:
            return (rng.getrandbits(1) << 31) | ((rng.randint(-30, 30) + 127) << 23) | rng.getrandbits(23)
        return rng.getrandbits(32)

    for _ in range(60000):
        a, b = operand(), operand()
        c = operand()
        if rng.random() < 0.3 and is_finite(a) and is_finite(b):
            # Aim the addend at the product to force cancellation
            product = reference_mul(a, b)
            c = product ^ 0x80000000 ^ rng.choice([0, 1, 2, 0x10])
        queries.append(("fma", (a, b, c)))
    for _ in range(30000):
        queries.append(("mul", (operand(), operand())))
        queries.append(("max", (operand(), operand())))
    tobf16 = [operand() for _ in range(60000)]
    tobf16 += [(rng.getrandbits(16) << 16) | tail for tail in (0x8000, 0x7FFF, 0x8001) for _ in range(500)]
    for value in tobf16:
        queries.append(("tobf16", (value,)))

    # Ask the model
    text = "".join(f"prim {op} " + " ".join(str(x) if op in ("recip", "int8") else f"{x:x}" for x in args) + "\n"
                   for op, args in queries)
    answers = run_cli(cli, text)
    if len(answers) != len(queries):
        raise RuntimeError(f"model_cli answered {len(answers)} of {len(queries)} primitive queries")

    # Compute the references in bulk where a library converts
    bf16_ref = widen_bf16(list(range(1 << 16)))
    fp16_ref = widen_fp16(list(range(1 << 16)))
    fp16_soft = [from_soft(sf.f16_to_f32(sf.Float16.from_bytes(h.to_bytes(2, "big")))) for h in range(1 << 16)]
    tobf16_ref = dict(zip(tobf16, narrow_bf16(tobf16)))

    disagreements = {}
    reference_problems = []
    for h in range(1 << 16):
        if not is_nan(fp16_ref[h]) and fp16_ref[h] != fp16_soft[h]:
            reference_problems.append(f"fp16 {h:04x}: numpy {fp16_ref[h]:08x} softfloat {fp16_soft[h]:08x}")
    for (op, args), answer in zip(queries, answers):
        if not answer.startswith("= "):
            raise RuntimeError(f"model_cli: {answer}")
        model = int(answer[2:], 16)
        if op == "bf16":
            reference = bf16_ref[args[0]]
        elif op == "fp16":
            reference = fp16_ref[args[0]]
        elif op == "int8":
            reference = float_bits(float(args[0]))
        elif op == "recip":
            reference = reference_recip(args[0])
            if args[0] < (1 << 24) and softfloat_recip(args[0]) != reference:
                reference_problems.append(f"recip {args[0]}: fraction {reference:08x} softfloat "
                                          f"{softfloat_recip(args[0]):08x}")
        elif op == "fma":
            reference = reference_fma(*args)
        elif op == "mul":
            reference = reference_mul(*args)
        elif op == "max":
            reference = reference_max(*args)
        else:
            reference = tobf16_ref[args[0]]

        # Widening keeps a NaN a NaN; its payload never reaches an output
        if op in ("bf16", "fp16") and is_nan(reference) and is_nan(model):
            continue
        if model != reference:
            disagreements.setdefault(op, []).append((args, reference, model))
    return len(queries), disagreements, reference_problems


# Gather geometry

def range_beats(start, length):
    beats = 0
    while length > 0:
        piece = min(length, 4096 - start % 4096)
        beats += (start % 64 + piece + 63) // 64
        start += piece
        length -= piece
    return beats


def reference_geometry(fmt, dim, base, stride, column):
    row = base + column * stride
    size = {0: 4, 1: 2, 2: 2, 3: 1}[fmt]
    slice_beats = []
    for first in range(0, dim, 256):
        elems = min(256, dim - first)
        if fmt != 3:
            slice_beats.append(range_beats(row + first * size, elems * size))
        elif first == 0:
            slice_beats.append(range_beats(row, 8 + elems))
        else:
            slice_beats.append(range_beats(row, 8) + range_beats(row + 8 + first, elems))
    widest = min(dim, 256)
    if fmt != 3:
        max_beats = (60 + widest * size + 63) // 64
    elif dim <= 256:
        max_beats = (68 + dim + 63) // 64
    else:
        max_beats = 7
    vectors = 1
    while vectors * 32 < widest:
        vectors *= 2
    return slice_beats, max_beats, vectors


def geometry_sweep(cli, seed):
    rng = random.Random(seed)
    queries = []
    for _ in range(20000):
        fmt = rng.randrange(4)
        dim = rng.choice([4, 5, 16, 31, 32, 33, 64, 128, 255, 256, 257, 300, 508, 509, 512, 1000, 1024,
                          rng.randint(4, 1024)])
        base = rng.randrange(1 << 40) & ~3
        stride = 4 * rng.randint(1, (1 << 22) - 1)
        column = rng.randrange(1 << 20)
        queries.append((fmt, dim, base, stride, column))
    answers = run_cli(cli, "".join("geom " + " ".join(str(x) for x in q) + "\n" for q in queries))
    if len(answers) != len(queries):
        raise RuntimeError(f"model_cli answered {len(answers)} of {len(queries)} geometry queries")
    disagreements = []
    bound_violations = []
    for query, answer in zip(queries, answers):
        slice_beats, max_beats, vectors = reference_geometry(*query)
        if max(slice_beats) > max_beats:
            bound_violations.append((query, slice_beats, max_beats))
        reference = (sum(slice_beats), max_beats, vectors)
        model = tuple(int(x) for x in answer[2:].split())
        if model != reference:
            disagreements.append((query, reference, model))
    return len(queries), disagreements, bound_violations


# Main flow

def main():
    parser = argparse.ArgumentParser(description="Cross-check the transaction-level model")
    parser.add_argument("--cli", required=True, help="model_cli executable")
    parser.add_argument("--cases", required=True, type=Path, help="folder of case sets")
    parser.add_argument("--references-only", action="store_true",
                        help="check the case files and the references without the model")
    args = parser.parse_args()
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    problems = []

    # Check that the committed sets match the generator
    print("cross_check: checking case sets against the generator")
    for name, seed, builder in gen_cases.CASE_SETS:
        path = args.cases / f"{name}.json"
        if not path.exists() or path.read_text() != gen_cases.render(gen_cases.generate(name, seed, builder)):
            problems.append(f"{name}.json is missing or stale")
    if problems:
        print(f"FAIL: cross_check {problems[0]}")
        return 1

    # Primitive sweeps
    mismatches = []
    if not args.references_only:
        print("cross_check: primitive sweeps (conversions exhaustive, fma, mul, max, recip, bf16 rounding)")
        count, disagreements, reference_problems = primitive_sweeps(args.cli, 7)
        for problem in reference_problems[:10]:
            print(f"  reference disagreement: {problem}")
        if reference_problems:
            problems.append("references disagree with each other")
        for op, items in sorted(disagreements.items()):
            print(f"  {op}: {len(items)} disagreements")
            for operands, reference, model in items[:5]:
                text = " ".join(f"{x:x}" if op not in ("recip", "int8") else str(x) for x in operands)
                print(f"    {op}({text}): reference {reference:08x} model {model:08x}")
            mismatches.append(f"{op} primitive")
        print(f"cross_check: {count} primitive queries, {sum(len(v) for v in disagreements.values())} "
              "disagreements")

    # Geometry sweep
    if not args.references_only:
        print("cross_check: gather geometry sweep (beats per row, largest request, block size)")
        count, disagreements, violations = geometry_sweep(args.cli, 9)
        for query, reference, model in disagreements[:5]:
            print(f"  geometry fmt {query[0]} dim {query[1]} base {query[2]:x} stride {query[3]} column "
                  f"{query[4]}: reference {reference} model {model}")
        if violations:
            problems.append("a reference request exceeds max_beats")
        if disagreements:
            mismatches.append("geometry")
        print(f"cross_check: {count} geometry queries, {len(disagreements)} disagreements")

    # Case sets
    bound_stats = {"buckets": {}, "bound_failures": [], "max_checked": 0, "max_failures": []}
    total_chains = 0
    for name, _, _ in gen_cases.CASE_SETS:
        case = json.loads((args.cases / f"{name}.json").read_text())
        jobs = case["jobs"]
        references = [reference_job(job, bound_stats) for job in jobs]
        chains = sum(len(job["rows"]) * job["dim"] for job in jobs)
        total_chains += chains
        if args.references_only:
            print(f"cross_check: {name}: {chains} chains computed")
            continue

        answers = parse_jobs(run_cli(args.cli, "".join(job_text(job) for job in jobs)), len(jobs))
        case_mismatches = 0
        for job, (expected_rows, table), answer in zip(jobs, references, answers):
            if answer["status"] != ["ok"]:
                print(f"  {name}/{job['label']}: model reports {' '.join(answer['status'])}")
                case_mismatches += 1
                continue
            for row_index, expected in enumerate(expected_rows):
                got = answer["rows"].get(row_index)
                if got is None:
                    print(f"  {name}/{job['label']} row {row_index}: model wrote no row")
                    case_mismatches += 1
                    continue
                for element, (want, have) in enumerate(zip(expected, got)):
                    if want == have:
                        continue
                    case_mismatches += 1
                    if case_mismatches <= 8:
                        csr_row = job["rows"][row_index]
                        inputs = " ".join(f"({w},{table[c][element]:08x})" for c, w in csr_row[:6])
                        more = f" +{len(csr_row) - 6} more" if len(csr_row) > 6 else ""
                        print(f"  {name}/{job['label']} row {row_index} element {element}: "
                              f"{job['mode']} {job['fmt']}->{job['out_fmt']} n={len(csr_row)} "
                              f"(weight,element) {inputs}{more}: reference {want:x} model {have:x}")
        print(f"cross_check: {name}: {chains} chains, {case_mismatches} mismatches")
        if case_mismatches:
            mismatches.append(name)

    # Error bound report
    print("cross_check: binary32 chains against float64 (error in units of u * sum|w*x|)")
    print("  length      chains  worst  allowed  worst relative error")
    for (low, high), bucket in sorted(bound_stats["buckets"].items()):
        label = f"{low}" if low == high else (f"{low}-{high}" if high < (1 << 32) else f"{low}+")
        print(f"  {label:<10} {bucket['chains']:>7}  {bucket['worst']:>5.2f}  {bucket['allowed']:>7}"
              f"  {bucket['worst_relative']:.3e}")
    print(f"  max chains checked exactly: {bound_stats['max_checked']}")
    if bound_stats["bound_failures"]:
        count, error, bound = bound_stats["bound_failures"][0]
        print(f"  chain of {count} exceeds its bound: error {error:.3e} bound {bound:.3e}")
        problems.append("reference chain outside its float64 bound")
    if bound_stats["max_failures"]:
        problems.append("reference max differs from float64 max")

    print(f"cross_check: {total_chains} chains in {len(gen_cases.CASE_SETS)} sets")
    if args.references_only and not problems:
        print("cross_check: references only, the model was not run")
        return 0
    if problems:
        print(f"FAIL: cross_check {problems[0]}")
        return 1
    if mismatches:
        print(f"FAIL: cross_check model disagrees with references in {', '.join(mismatches)}")
        return 1
    print("PASS: cross_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
