#!/usr/bin/env python3
# Cross-check case generator

import argparse
import json
import random
import struct
import sys
from pathlib import Path

import softfloatpy as sf

FP32_ONE = 0x3F800000
ELEMENT_HEX_DIGITS = {"fp32": 8, "bf16": 4, "fp16": 4}


def float_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def hex32(bits):
    return f"{bits & 0xFFFFFFFF:08x}"


def random_fp32(rng, low_exponent=-8, high_exponent=8):
    sign = rng.getrandbits(1) << 31
    exponent = rng.randint(low_exponent, high_exponent) + 127
    return sign | (exponent << 23) | rng.getrandbits(23)


def random_bf16(rng, low_exponent=-8, high_exponent=8):
    return random_fp32(rng, low_exponent, high_exponent) >> 16


def random_fp16(rng, low_exponent=-6, high_exponent=6):
    sign = rng.getrandbits(1) << 15
    exponent = rng.randint(low_exponent, high_exponent) + 15
    return sign | (exponent << 10) | rng.getrandbits(10)


def random_element(rng, fmt):
    if fmt == "fp32":
        return random_fp32(rng)
    if fmt == "bf16":
        return random_bf16(rng)
    return random_fp16(rng)


def element_text(fmt, bits):
    return f"{bits:0{ELEMENT_HEX_DIGITS[fmt]}x}"


def int8_row(rng, dim, scale=None, bias=None):
    return {
        "scale": hex32(scale if scale is not None else random_fp32(rng, -10, -4)),
        "bias": hex32(bias if bias is not None else random_fp32(rng, -4, 2)),
        "q": [rng.randint(-128, 127) for _ in range(dim)],
    }


def random_table(rng, fmt, dim, count):
    if fmt == "int8":
        return [int8_row(rng, dim) for _ in range(count)]
    return [[element_text(fmt, random_element(rng, fmt)) for _ in range(dim)] for _ in range(count)]


def random_rows(rng, table_rows, count, longest, weight=None, empty_share=0.0):
    rows = []
    for _ in range(count):
        length = 0 if rng.random() < empty_share else rng.randint(1, longest)
        row = []
        for _ in range(length):
            bits = weight(rng) if weight else random_fp32(rng, -4, 4)
            row.append([rng.randrange(table_rows), hex32(bits)])
        rows.append(row)
    return rows


def job(label, fmt, dim, mode, weighted, out_fmt, table, rows, rng):
    # Vary the placement so that the model walks unaligned rows, 4 KB straddles and slices
    element_size = {"fp32": 4, "bf16": 2, "fp16": 2, "int8": 1}[fmt]
    row_bytes = dim * element_size + (8 if fmt == "int8" else 0)
    stride = ((row_bytes + 3) // 4) * 4 + 4 * rng.randint(0, 20)
    return {
        "label": label,
        "fmt": fmt,
        "dim": dim,
        "mode": mode,
        "weighted": weighted,
        "out_fmt": out_fmt,
        "table_offset": 4 * rng.randint(0, 1023),
        "table_stride": stride,
        "rowptr_start": rng.randint(0, 40),
        "table": table,
        "rows": rows,
    }


# Case sets

def fp32_sum_random(rng):
    jobs = []
    for dim in (4, 17, 32, 64, 257, 1024):
        count = 4 if dim > 256 else 16
        table = random_table(rng, "fp32", dim, count)
        rows = random_rows(rng, count, 4 if dim > 256 else 8, 40)
        jobs.append(job(f"dim{dim}", "fp32", dim, "sum", True, "fp32", table, rows, rng))
    return jobs


def fp32_sum_unweighted(rng):
    jobs = []
    for dim, out_fmt in ((8, "fp32"), (100, "bf16"), (300, "fp32")):
        table = random_table(rng, "fp32", dim, 12)
        rows = random_rows(rng, 12, 6, 30)
        jobs.append(job(f"dim{dim}_{out_fmt}", "fp32", dim, "sum", False, out_fmt, table, rows, rng))
    return jobs


def bf16_mean(rng):
    jobs = []
    for dim, weighted, out_fmt in ((128, True, "fp32"), (128, False, "bf16"), (33, True, "bf16"),
                                   (512, False, "fp32")):
        table = random_table(rng, "bf16", dim, 16)
        rows = random_rows(rng, 16, 6, 80, empty_share=0.1)
        label = f"dim{dim}_{'weighted' if weighted else 'unweighted'}_{out_fmt}"
        jobs.append(job(label, "bf16", dim, "mean", weighted, out_fmt, table, rows, rng))
    return jobs


def fp16_specials(rng, dim):
    specials = [0x7E00, 0x7C01, 0xFE00, 0x7C00, 0xFC00, 0x0000, 0x8000, 0x0001, 0x83FF, 0x03FF,
                0x7BFF, 0xFBFF, 0x0400]
    row = []
    for _ in range(dim):
        if rng.random() < 0.3:
            row.append(element_text("fp16", rng.choice(specials)))
        else:
            row.append(element_text("fp16", random_fp16(rng)))
    return row


def fp16_max_nan(rng):
    jobs = []
    for dim, out_fmt in ((16, "fp32"), (40, "bf16"), (260, "fp32")):
        table = [fp16_specials(rng, dim) for _ in range(12)]
        rows = random_rows(rng, 12, 8, 12, empty_share=0.1)
        jobs.append(job(f"dim{dim}_{out_fmt}", "fp16", dim, "max", True, out_fmt, table, rows, rng))
    return jobs


def fp16_sum_subnormal(rng):
    jobs = []
    for dim in (8, 64):
        table = [[element_text("fp16", (rng.getrandbits(1) << 15) | rng.randint(1, 0x3FF))
                  for _ in range(dim)] for _ in range(8)]
        rows = random_rows(rng, 8, 6, 20)
        jobs.append(job(f"dim{dim}", "fp16", dim, "sum", True, "fp32", table, rows, rng))
    return jobs


def int8_dequant(rng):
    jobs = []
    for dim, mode, weighted, out_fmt in ((8, "sum", True, "fp32"), (64, "mean", False, "fp32"),
                                         (256, "sum", True, "bf16"), (300, "max", False, "fp32"),
                                         (1000, "sum", True, "fp32")):
        count = 4 if dim > 256 else 12
        table = random_table(rng, "int8", dim, count)

        # Choose scale and bias so that the fused dequantization rounds differently from two roundings
        table[0] = int8_row(rng, dim, scale=float_bits(1.0 + 2.0 ** -23), bias=float_bits(-1.0))
        table[1] = int8_row(rng, dim, scale=float_bits(1.0 / 3.0), bias=float_bits(1.0e-3))
        rows = random_rows(rng, count, 5, 30)
        label = f"dim{dim}_{mode}_{out_fmt}"
        jobs.append(job(label, "int8", dim, mode, weighted, out_fmt, table, rows, rng))
    return jobs


def special_weight(rng):
    pick = rng.random()
    if pick < 0.35:
        return (rng.getrandbits(1) << 31) | rng.randint(1, 0x7FFFFF)
    if pick < 0.45:
        return rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC00123])
    if pick < 0.55:
        return rng.choice([0x00000000, 0x80000000])
    if pick < 0.7:
        return random_fp32(rng, -126, -110)
    return random_fp32(rng, -4, 4)


def subnormal_weights(rng):
    jobs = []
    for dim, mode, out_fmt in ((8, "sum", "fp32"), (32, "mean", "fp32"), (20, "sum", "bf16")):
        table = [[element_text("fp32", random_fp32(rng, -30, 2)) for _ in range(dim)] for _ in range(10)]
        rows = random_rows(rng, 10, 10, 16, weight=special_weight)
        jobs.append(job(f"dim{dim}_{mode}_{out_fmt}", "fp32", dim, mode, True, out_fmt, table, rows, rng))
    return jobs


def fma_chain(terms):
    accumulator = sf.Float32.from_bytes((0).to_bytes(4, "big"))
    for weight, element in terms:
        accumulator = sf.f32_mul_add(sf.Float32.from_bytes(weight.to_bytes(4, "big")),
                                     sf.Float32.from_bytes(element.to_bytes(4, "big")), accumulator)
    return int.from_bytes(accumulator.to_bytes(), "big")


def cancellation(rng):
    # Mix huge terms that cancel with small ones so that any change of order changes the bits
    jobs = []
    dim = 16
    for index in range(3):
        table = []
        for _ in range(12):
            row = []
            for _ in range(dim):
                if rng.random() < 0.4:
                    row.append(random_fp32(rng, 20, 26))
                else:
                    row.append(random_fp32(rng, -6, 2))
            table.append(row)
        rows = []
        sensitive = 0
        total = 0
        for _ in range(10):
            length = rng.randint(3, 24)
            row = [[rng.randrange(12), hex32(random_fp32(rng, -1, 1))] for _ in range(length)]
            for element in range(dim):
                terms = [(int(weight, 16), table[column][element]) for column, weight in row]
                total += 1
                if fma_chain(terms) != fma_chain(terms[::-1]):
                    sensitive += 1
            rows.append(row)
        table_text = [[element_text("fp32", bits) for bits in row] for row in table]
        entry = job(f"set{index}", "fp32", dim, "sum", True, "fp32", table_text, rows, rng)
        entry["order_sensitive_share"] = round(sensitive / total, 3)
        jobs.append(entry)
    return jobs


def bf16_output_rounding(rng):
    # Single-term unweighted rows give the element itself, so each one aims at one rounding case
    targets = []
    for _ in range(24):
        upper = random_fp32(rng, -20, 20) & 0xFFFF0000
        targets += [(upper & ~0x10000) | 0x8000, upper | 0x18000, upper | 0x7FFF, upper | 0x8001]
    targets += [0x7F7FFFFF, 0x7F7F8000, 0x7F7F7FFF, 0xFF7FFFFF, 0x00008000, 0x00018000, 0x00000001,
                0x807FFFFF, 0x007F8000, 0x7F800000, 0x7FC00001, 0xFFFFFFFF, 0x80000000, 0x00000000]
    dim = 8
    while len(targets) % dim:
        targets.append(random_fp32(rng))
    table = [[element_text("fp32", targets[r * dim + e]) for e in range(dim)] for r in range(len(targets) // dim)]
    rows = [[[r, hex32(FP32_ONE)]] for r in range(len(table))]
    jobs = [job("single_term_bf16", "fp32", dim, "sum", False, "bf16", table, rows, rng),
            job("single_term_fp32", "fp32", dim, "sum", False, "fp32", table, rows, rng)]
    return jobs


def empty_rows(rng):
    jobs = []
    for mode in ("sum", "mean", "max"):
        for out_fmt in ("fp32", "bf16"):
            table = random_table(rng, "bf16", 24, 4)
            rows = [[], [[1, hex32(random_fp32(rng))]], [], []]
            jobs.append(job(f"{mode}_{out_fmt}", "bf16", 24, mode, True, out_fmt, table, rows, rng))
    jobs.append(job("zero_rows", "fp32", 4, "sum", True, "fp32", random_table(rng, "fp32", 4, 2), [], rng))
    return jobs


def max_signed_zero(rng):
    values = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x7FC00000, 0xFF800000]
    dim = 6
    table = [[element_text("fp32", values[(r + e) % len(values)]) for e in range(dim)] for r in range(6)]
    table.append([element_text("fp32", 0x80000000)] * dim)
    table.append([element_text("fp32", 0x00000000)] * dim)
    rows = [[[6, hex32(0)]], [[6, hex32(0)], [7, hex32(0)]], [[7, hex32(0)], [6, hex32(0)]],
            [[6, hex32(0)], [6, hex32(0)]]]
    rows += random_rows(rng, len(table), 8, 6)
    return [job("zeros_fp32", "fp32", dim, "max", False, "fp32", table, rows, rng),
            job("zeros_bf16", "fp32", dim, "max", True, "bf16", table, rows, rng)]


def mean_counts(rng):
    dim = 4
    table = random_table(rng, "fp32", dim, 8)
    rows = []
    for count in list(range(1, 40)) + [63, 64, 65, 127, 128, 129, 255, 256, 257, 300]:
        rows.append([[rng.randrange(8), hex32(FP32_ONE)] for _ in range(count)])
    return [job("unweighted", "fp32", dim, "mean", False, "fp32", table, rows, rng)]


def special_fma(rng):
    dim = 8
    big = [0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000, 0x7F800000, 0xFF800000, 0x00000000, 0x80000000, 0x3F800000]
    table = [[element_text("fp32", big[(r * 3 + e) % len(big)]) for e in range(dim)] for r in range(8)]
    weights = [0x3F800000, 0x40000000, 0x00000000, 0x7F800000, 0xBF800000, 0x7F7FFFFF]
    rows = []
    for _ in range(12):
        length = rng.randint(1, 6)
        rows.append([[rng.randrange(8), hex32(rng.choice(weights))] for _ in range(length)])
    return [job("overflow_inf_nan", "fp32", dim, "sum", True, "fp32", table, rows, rng),
            job("overflow_inf_nan_mean", "fp32", dim, "mean", True, "bf16", table, rows, rng)]


CASE_SETS = [
    ("fp32_sum_random", 11, fp32_sum_random),
    ("fp32_sum_unweighted", 12, fp32_sum_unweighted),
    ("bf16_mean", 13, bf16_mean),
    ("fp16_max_nan", 14, fp16_max_nan),
    ("fp16_sum_subnormal", 15, fp16_sum_subnormal),
    ("int8_dequant", 16, int8_dequant),
    ("subnormal_weights", 17, subnormal_weights),
    ("cancellation", 18, cancellation),
    ("bf16_output_rounding", 19, bf16_output_rounding),
    ("empty_rows", 20, empty_rows),
    ("max_signed_zero", 21, max_signed_zero),
    ("mean_counts", 22, mean_counts),
    ("special_fma", 23, special_fma),
]


def generate(name, seed, builder):
    rng = random.Random(seed)
    return {"name": name, "seed": seed, "jobs": builder(rng)}


def render(case):
    # Keep one table row or CSR row per line so that the files stay readable and small
    compact = lambda value: json.dumps(value, separators=(",", ":"))
    lines = ["{", f' "name": {compact(case["name"])},', f' "seed": {case["seed"]},', ' "jobs": [']
    for job_index, entry in enumerate(case["jobs"]):
        lines.append("  {")
        fields = []
        for key, value in entry.items():
            if key in ("table", "rows"):
                items = ",\n".join(f"    {compact(item)}" for item in value)
                fields.append(f'   "{key}": [\n{items}\n   ]' if value else f'   "{key}": []')
            else:
                fields.append(f'   "{key}": {compact(value)}')
        lines.append(",\n".join(fields))
        lines.append("  }," if job_index + 1 < len(case["jobs"]) else "  }")
    lines += [" ]", "}"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write the cross-check case sets")
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--check", action="store_true",
                        help="compare with the files in out_dir instead of writing them")
    args = parser.parse_args()

    stale = []
    args.out_dir.mkdir(parents=True, exist_ok=True)
    for name, seed, builder in CASE_SETS:
        text = render(generate(name, seed, builder))
        path = args.out_dir / f"{name}.json"
        chains = sum(len(j["rows"]) * j["dim"] for j in json.loads(text)["jobs"])
        if args.check:
            same = path.exists() and path.read_text() == text
            print(f"gen_cases: {name}: {'up to date' if same else 'differs from the generator'}")
            if not same:
                stale.append(name)
        else:
            path.write_text(text)
            print(f"gen_cases: wrote {path} ({chains} chains)")
    if stale:
        print(f"gen_cases: stale case files: {' '.join(stale)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
