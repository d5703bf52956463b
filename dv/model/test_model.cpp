// Model self-test

#include <cfloat>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <string>

#include "hgm_model.h"

using namespace hgm_model;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok && failures++ < 20) std::printf("  mismatch: %s\n", what.c_str());
}

float as_float(uint32_t x) {
  float f;
  std::memcpy(&f, &x, 4);
  return f;
}

uint32_t as_bits(float f) {
  uint32_t x;
  std::memcpy(&x, &f, 4);
  return x;
}

uint64_t dbits(double d) {
  uint64_t x;
  std::memcpy(&x, &d, 8);
  return x;
}

double from_dbits(uint64_t x) {
  double d;
  std::memcpy(&d, &x, 8);
  return d;
}

uint32_t canon(uint32_t x) { return std::isnan(as_float(x)) ? 0x7FC00000u : x; }

// Round a double sum hi + lo to odd, then to float; correct for binary32 targets
uint32_t odd_round_to_float(double hi, double lo) {
  if (lo != 0 && (dbits(hi) & 1) == 0 && std::isfinite(hi)) {
    hi = from_dbits((lo > 0) == (hi > 0) ? dbits(hi) + 1 : dbits(hi) - 1);
    if (hi == 0) hi = std::copysign(from_dbits(1), lo);
  }
  return as_bits(static_cast<float>(hi));
}

uint32_t reference_fma(uint32_t a, uint32_t b, uint32_t c) {
  double product = static_cast<double>(as_float(a)) * static_cast<double>(as_float(b));
  double cd = as_float(c);
  double sum = product + cd;
  if (!std::isfinite(sum) || !std::isfinite(product)) return canon(as_bits(static_cast<float>(sum)));
  double bb = sum - product;
  double error = (product - (sum - bb)) + (cd - bb);
  if (sum == 0 && error == 0) return as_bits(static_cast<float>(sum));
  return odd_round_to_float(sum, error);
}

uint32_t random_operand(std::mt19937_64& rng) {
  static const uint32_t specials[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u,
                                      0x7FC00000u, 0x7F800001u, 0xFFC12345u, 0x00000001u,
                                      0x80000001u, 0x007FFFFFu, 0x00800000u, 0x7F7FFFFFu,
                                      0xFF7FFFFFu, 0x3F800000u, 0xBF800000u, 0x33800000u};
  uint32_t pick = rng() % 16;
  uint32_t raw = static_cast<uint32_t>(rng());
  if (pick == 0) return specials[rng() % 16];
  if (pick < 4) return raw & 0x807FFFFFu;
  if (pick < 6) return (raw & 0x807FFFFFu) | ((static_cast<uint32_t>(rng() % 8) + 120) << 23);
  if (pick < 8) return (raw & 0x80FFFFFFu) | 0x3E000000u;
  return raw;
}

struct MapMemory : MemoryView {
  std::map<uint64_t, uint8_t> bytes;
  uint8_t read8(uint64_t addr) const override {
    auto it = bytes.find(addr);
    return it == bytes.end() ? 0 : it->second;
  }
  void write32(uint64_t addr, uint32_t value) {
    for (int i = 0; i < 4; ++i) bytes[addr + i] = static_cast<uint8_t>(value >> (8 * i));
  }
  void write16(uint64_t addr, uint16_t value) {
    bytes[addr] = static_cast<uint8_t>(value);
    bytes[addr + 1] = static_cast<uint8_t>(value >> 8);
  }
};

uint32_t row_word(const JobPrediction& prediction, uint32_t row, uint32_t j) {
  const std::vector<uint8_t>& b = prediction.rows[row].bytes;
  return b[4 * j] | (b[4 * j + 1] << 8) | (b[4 * j + 2] << 16) | (static_cast<uint32_t>(b[4 * j + 3]) << 24);
}

void test_arithmetic() {
  std::mt19937_64 rng(12345);

  // Fused multiply-add against two references
  std::printf("fma32: 4,000,000 random and special operand triples\n");
  for (int i = 0; i < 4000000; ++i) {
    uint32_t a = random_operand(rng);
    uint32_t b = random_operand(rng);
    uint32_t c = random_operand(rng);
    if (i % 4 == 1) {
      float p = as_float(a) * as_float(b);
      c = as_bits(-p) ^ static_cast<uint32_t>(rng() & 0xF);
    }
    uint32_t got = fma32(a, b, c);
    uint32_t want = reference_fma(a, b, c);
    uint32_t host = canon(as_bits(std::fmaf(as_float(a), as_float(b), as_float(c))));
    if (got != want || got != host) {
      char text[128];
      std::snprintf(text, sizeof text, "fma32(%08x,%08x,%08x)=%08x odd-round %08x host %08x", a, b, c, got,
                    want, host);
      check(false, text);
    }
  }

  // Multiply
  std::printf("mul32: 1,000,000 operand pairs\n");
  for (int i = 0; i < 1000000; ++i) {
    uint32_t a = random_operand(rng);
    uint32_t b = random_operand(rng);
    uint32_t want = canon(as_bits(static_cast<float>(static_cast<double>(as_float(a)) * as_float(b))));
    check(mul32(a, b) == want, "mul32");
  }

  // Reciprocal
  std::printf("recip32: counts 1 to 2^20 and random 32-bit counts\n");
  for (uint32_t n = 1; n <= (1u << 20); ++n) {
    check(recip32(n) == as_bits(1.0f / static_cast<float>(n)), "recip32 small " + std::to_string(n));
  }
  for (int i = 0; i < 200000; ++i) {
    uint32_t n = static_cast<uint32_t>(rng()) | 1u;
    double q = 1.0 / static_cast<double>(n);
    double error = std::fma(q, static_cast<double>(n), -1.0);
    check(recip32(n) == odd_round_to_float(q, -error), "recip32 large " + std::to_string(n));
  }

  // Max
  std::printf("max32: zero signs, NaN, random\n");
  check(max32(0x80000000u, 0x00000000u) == 0x00000000u, "max(-0,+0)");
  check(max32(0x00000000u, 0x80000000u) == 0x00000000u, "max(+0,-0)");
  check(max32(0x7F800001u, 0x3F800000u) == 0x7FC00000u, "max(sNaN,1)");
  check(max32(0xFF800000u, 0xFFC00001u) == 0x7FC00000u, "max(-inf,NaN)");
  for (int i = 0; i < 1000000; ++i) {
    uint32_t a = random_operand(rng);
    uint32_t b = random_operand(rng);
    float fa = as_float(a);
    float fb = as_float(b);
    uint32_t want;
    if (std::isnan(fa) || std::isnan(fb)) {
      want = 0x7FC00000u;
    } else if (fa == fb) {
      want = (fa == 0) ? ((a & b & 0x80000000u) ? a : 0u) : a;
    } else {
      want = fa > fb ? a : b;
    }
    check(max32(a, b) == want, "max32");
  }

  // Conversions
  std::printf("conversions: every FP16 and BF16 code, 1,000,000 BF16 roundings\n");
  for (uint32_t h = 0; h < 65536; ++h) {
    _Float16 half;
    uint16_t code = static_cast<uint16_t>(h);
    std::memcpy(&half, &code, 2);
    check(fp16_to_fp32(code) == canon(as_bits(static_cast<float>(half))), "fp16 " + std::to_string(h));
    uint32_t wide = canon(h << 16);
    check(bf16_to_fp32(code) == wide, "bf16 widen");
    if (!std::isnan(as_float(wide))) check(fp32_to_bf16(wide) == code, "bf16 round trip");
  }
  for (int i = 0; i < 1000000; ++i) {
    uint32_t f = random_operand(rng);
    uint16_t b = fp32_to_bf16(f);
    if (std::isnan(as_float(f))) {
      check(b == 0x7FC0, "bf16 NaN");
      continue;
    }
    double exact = as_float(f);
    double chosen = as_float(static_cast<uint32_t>(b) << 16);
    for (int step = -1; step <= 1; step += 2) {
      uint16_t other = static_cast<uint16_t>(b + step);
      double neighbour = as_float(static_cast<uint32_t>(other) << 16);
      if (std::isnan(neighbour) || ((other ^ b) & 0x8000)) continue;
      double d0 = std::fabs(chosen - exact);
      double d1 = std::fabs(neighbour - exact);
      if (std::isinf(chosen)) d0 = std::fabs(exact) >= 0x1.FFp127 ? 0 : INFINITY;
      if (std::isinf(neighbour)) d1 = std::fabs(exact) >= 0x1.FFp127 ? 0 : INFINITY;
      check(d0 < d1 || (d0 == d1 && (b & 1) == 0), "bf16 nearest even");
    }
  }
  for (int q = -128; q < 128; ++q) check(as_float(int8_to_fp32(static_cast<int8_t>(q))) == q, "int8");
}

void test_jobs() {
  std::printf("predict_job: hand-computed jobs\n");
  MapMemory mem;
  Window windows[4] = {};
  windows[0] = {0x10000, 8, 64, 4, 0, true};
  windows[1] = {0x20000, 4, 32, 4, 3, true};
  windows[2] = {0x30000, 4, 64, 300, 1, true};
  Caps caps = {0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF};

  // FP32 table: row c element j = c + j
  for (uint32_t c = 0; c < 8; ++c) {
    for (uint32_t j = 0; j < 4; ++j) mem.write32(0x10000 + 64 * c + 4 * j, as_bits(static_cast<float>(c + j)));
  }
  // Rows: {1, 3}, {}, {2, 2, 5}; weights 2, 0.5, 1, -1, 4
  const uint32_t rowptr[] = {0, 2, 2, 5};
  const uint32_t cols[] = {1, 3, 2, 2, 5};
  const float vals[] = {2, 0.5f, 1, -1, 4};
  for (int i = 0; i < 4; ++i) mem.write32(0x1000 + 4 * i, rowptr[i]);
  for (int i = 0; i < 5; ++i) mem.write32(0x2000 + 4 * i, cols[i]);
  for (int i = 0; i < 5; ++i) mem.write32(0x3000 + 4 * i, as_bits(vals[i]));

  Descriptor desc = {};
  desc.control = 0x0004u | (0x55u << 16);
  desc.rows = 3;
  desc.rowptr_addr = 0x1000;
  desc.col_addr = 0x2000;
  desc.val_addr = 0x3000;
  desc.out_addr = 0x8000;
  desc.out_stride = 32;
  JobPrediction p = predict_job(mem, windows, caps, desc, 7, 3, 5);
  check(!p.faulted && p.rows.size() == 3, "weighted sum shape");
  for (uint32_t j = 0; j < 4; ++j) {
    check(row_word(p, 0, j) == as_bits(2.0f * (1 + j) + 0.5f * (3 + j)), "weighted sum row 0");
    check(row_word(p, 1, j) == 0, "empty row");
    check(row_word(p, 2, j) == as_bits(4.0f * (5 + j)), "weighted sum row 2");
  }
  check(p.out_lo == 0x8000 && p.out_hi == 0x8000 + 64 + 16, "output window");
  check(p.record[0] == 0x55 && p.record[3] == 0x85 && p.record[4] == 7 && p.record[6] == 3, "record");

  // Mean: row 2 sums to 20 + 4j over 3 nonzeros
  desc.control = 0x0001u;
  p = predict_job(mem, windows, caps, desc, 0, 0, 0);
  for (uint32_t j = 0; j < 4; ++j) {
    uint32_t sum = as_bits(static_cast<float>(2 + j + 2 + j + 5 + j));
    check(row_word(p, 2, j) == mul32(sum, recip32(3)), "mean");
  }

  // Max with signed zeros
  mem.write32(0x10000 + 64 * 6, 0x80000000u);
  mem.write32(0x10000 + 64 * 7, 0x00000000u);
  mem.write32(0x2000, 6);
  mem.write32(0x2004, 7);
  desc.control = 0x0002u;
  p = predict_job(mem, windows, caps, desc, 0, 0, 0);
  check(row_word(p, 0, 0) == 0, "max +0 over -0");
  check(row_word(p, 0, 1) == as_bits(8.0f), "max element 1");

  // INT8: scale 0.5, bias -1, q = -4, 6
  mem.write32(0x20000 + 32 * 2, as_bits(0.5f));
  mem.write32(0x20000 + 32 * 2 + 4, as_bits(-1.0f));
  mem.bytes[0x20000 + 32 * 2 + 8] = static_cast<uint8_t>(-4);
  mem.bytes[0x20000 + 32 * 2 + 9] = 6;
  mem.write32(0x1100, 0);
  mem.write32(0x1104, 1);
  mem.write32(0x2100, 2);
  desc = {};
  desc.control = (1u << 4) | (1u << 3);
  desc.rows = 1;
  desc.rowptr_addr = 0x1100;
  desc.col_addr = 0x2100;
  desc.out_addr = 0x9000;
  desc.out_stride = 8;
  p = predict_job(mem, windows, caps, desc, 0, 0, 0);
  check(!p.faulted && p.rows[0].bytes.size() == 8, "int8 shape");
  check(p.rows[0].bytes[0] == 0x40 && p.rows[0].bytes[1] == 0xC0, "int8 element 0 is -3");
  check(p.rows[0].bytes[2] == 0x00 && p.rows[0].bytes[3] == 0x40, "int8 element 1 is 2");
  check(p.rows[0].bytes[4] == 0x80 && p.rows[0].bytes[5] == 0xBF, "int8 element 2 is -1");

  // Index equal to the row count, nonzero k counted in the column array
  mem.write32(0x2100, 4);
  p = predict_job(mem, windows, caps, desc, 9, 1, 0);
  check(p.faulted && p.fault_exact && p.fault_code == 0x11 && p.fault_row == 0 && p.fault_nnz == 0,
        "index fault");
  mem.write32(0x1200, 40);
  mem.write32(0x1204, 41);
  mem.write32(0x1208, 43);
  mem.write32(0x2100 + 4 * 40, 1);
  mem.write32(0x2100 + 4 * 41, 0);
  mem.write32(0x2100 + 4 * 42, 4);
  Descriptor offset = desc;
  offset.rowptr_addr = 0x1200;
  offset.rows = 2;
  offset.out_stride = 16;
  p = predict_job(mem, windows, caps, offset, 9, 1, 0);
  check(p.faulted && p.fault_code == 0x11 && p.fault_row == 1 && p.fault_nnz == 42, "index fault k");
  mem.write32(0x2100, 4);
  check(p.record[2] == 0x11 && p.record[4] == 9, "index fault record");

  // Decreasing row pointer
  mem.write32(0x2100, 1);
  mem.write32(0x1104, 1);
  mem.write32(0x1108, 0);
  desc.rows = 2;
  desc.out_stride = 8;
  p = predict_job(mem, windows, caps, desc, 0, 0, 0);
  check(p.faulted && p.fault_code == 0x10 && p.fault_row == 1, "row pointer fault");

  // Descriptor checks
  desc.rows = 1;
  Descriptor bad = desc;
  bad.control |= 3;
  check(predict_job(mem, windows, caps, bad, 0, 0, 0).fault_code == 0x01, "mode 3");
  bad = desc;
  bad.reserved[4] = 1;
  check(predict_job(mem, windows, caps, bad, 0, 0, 0).fault_code == 0x01, "reserved word");
  bad = desc;
  bad.control = (bad.control & ~0x30u) | (3u << 4);
  check(predict_job(mem, windows, caps, bad, 0, 0, 0).fault_code == 0x02, "window not valid");
  bad = desc;
  bad.col_addr += 2;
  check(predict_job(mem, windows, caps, bad, 0, 0, 0).fault_code == 0x03, "alignment");
  bad = desc;
  bad.rows = 2;
  bad.out_stride = 4;
  check(predict_job(mem, windows, caps, bad, 0, 0, 0).fault_code == 0x04, "stride");
  Caps small = {1, 0xFFFF, 0xFFFF, 0xFFFF};
  check(predict_job(mem, windows, small, desc, 0, 0, 0).fault_code == 0x05, "cap");
  bad.control |= 3;
  check(!predict_job(mem, windows, caps, bad, 0, 0, 0).fault_exact, "two faults are open");

  // Gather geometry
  Window wide = {0, 1, 1280, 300, 0, true};
  check(request_beats(wide, 0) == 19, "fp32 dim 300 aligned beats");
  check(max_request_beats(wide) == 17 && max_acc_vectors(wide) == 8, "fp32 dim 300 caps");
  Window int8 = {4, 1, 320, 300, 3, true};
  check(request_beats(int8, 0) == 5 + 1 + 1, "int8 dim 300 beats at offset 4");
  check(max_request_beats(int8) == 7, "int8 multi-slice max beats");
  Window bf16 = {60, 1, 256, 128, 1, true};
  check(request_beats(bf16, 0) == 5 && max_request_beats(bf16) == 5, "bf16 dim 128 at offset 60");
}

}  // namespace

int main() {
  test_arithmetic();
  test_jobs();
  if (failures != 0) {
    std::printf("FAIL: model_selftest %d mismatches\n", failures);
    return 1;
  }
  std::printf("PASS: model_selftest\n");
  return 0;
}
