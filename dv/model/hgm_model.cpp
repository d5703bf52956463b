// Hingham-SpMM transaction-level model

#include "hgm_model.h"

#include <algorithm>
#include <cstring>

namespace hgm_model {

namespace {

using u128 = unsigned __int128;

constexpr uint32_t kQnan = 0x7FC00000u;
constexpr uint32_t kSign = 0x80000000u;
constexpr uint32_t kInf = 0x7F800000u;
constexpr uint32_t kOne = 0x3F800000u;

bool is_nan(uint32_t x) { return (x & 0x7FFFFFFFu) > kInf; }
bool is_inf(uint32_t x) { return (x & 0x7FFFFFFFu) == kInf; }
bool is_zero(uint32_t x) { return (x & 0x7FFFFFFFu) == 0; }

struct Unpacked {
  uint32_t sign;
  uint64_t sig;
  int exp;
};

// Split a finite nonzero value into sig * 2^exp
Unpacked unpack(uint32_t x) {
  Unpacked u;
  u.sign = x & kSign;
  uint32_t biased = (x >> 23) & 0xFF;
  uint32_t frac = x & 0x7FFFFF;
  if (biased == 0) {
    u.sig = frac;
    u.exp = -149;
  } else {
    u.sig = frac | 0x800000u;
    u.exp = static_cast<int>(biased) - 150;
  }
  return u;
}

int bit_length(u128 m) {
  int length = 0;
  while (m != 0) {
    m >>= 1;
    ++length;
  }
  return length;
}

// Round m * 2^f to binary32, m > 0
uint32_t round_pack(uint32_t sign, u128 m, int f) {
  int length = bit_length(m);
  int msb_exp = f + length - 1;
  bool normal = msb_exp >= -126;
  int shift = normal ? length - 24 : -149 - f;

  u128 q;
  if (shift > 0) {
    u128 rem;
    u128 half;
    bool up;
    if (shift >= 128) {
      q = 0;
      rem = m;
      up = (shift == 128) && (m > (static_cast<u128>(1) << 127));
    } else {
      q = m >> shift;
      rem = m & ((static_cast<u128>(1) << shift) - 1);
      half = static_cast<u128>(1) << (shift - 1);
      up = rem > half || (rem == half && (q & 1));
    }
    q += up ? 1 : 0;
  } else {
    q = m << (-shift);
  }

  if (!normal) {
    return sign | static_cast<uint32_t>(q);
  }
  int biased = msb_exp + 127;
  if (q == (static_cast<u128>(1) << 24)) {
    q >>= 1;
    ++biased;
  }
  if (biased >= 255) {
    return sign | kInf;
  }
  return sign | (static_cast<uint32_t>(biased) << 23) | (static_cast<uint32_t>(q) & 0x7FFFFFu);
}

uint32_t read32(const MemoryView& mem, uint64_t addr) {
  uint32_t value = 0;
  for (int i = 0; i < 4; ++i) value |= static_cast<uint32_t>(mem.read8(addr + i)) << (8 * i);
  return value;
}

uint16_t read16(const MemoryView& mem, uint64_t addr) {
  return static_cast<uint16_t>(mem.read8(addr) | (mem.read8(addr + 1) << 8));
}

uint32_t canonical(uint32_t x) { return is_nan(x) ? kQnan : x; }

uint64_t ceil_div(uint64_t a, uint64_t b) { return (a + b - 1) / b; }

uint64_t range_beats(uint64_t start, uint64_t length) {
  return length == 0 ? 0 : ceil_div(start % 64 + length, 64);
}

bool range_wraps(uint64_t start, uint64_t length) {
  return length != 0 && start + (length - 1) < start;
}

// Table row element j widened to binary32
uint32_t table_element(const MemoryView& mem, const Window& window, uint64_t row_addr, uint32_t j) {
  switch (window.fmt) {
    case 0:
      return read32(mem, row_addr + 4ull * j);
    case 1:
      return bf16_to_fp32(read16(mem, row_addr + 2ull * j));
    case 2:
      return fp16_to_fp32(read16(mem, row_addr + 2ull * j));
    default: {
      uint32_t scale = read32(mem, row_addr);
      uint32_t bias = read32(mem, row_addr + 4);
      int8_t q = static_cast<int8_t>(mem.read8(row_addr + 8 + j));
      return fma32(scale, int8_to_fp32(q), bias);
    }
  }
}

struct Fields {
  uint32_t mode, weighted, out_bf16, window, tag;
};

Fields decode_control(uint32_t control) {
  Fields fields;
  fields.mode = control & 0x3u;
  fields.weighted = (control >> 2) & 1u;
  fields.out_bf16 = (control >> 3) & 1u;
  fields.window = (control >> 4) & 0x3u;
  fields.tag = control >> 16;
  return fields;
}

}  // namespace

uint32_t fma32(uint32_t a, uint32_t b, uint32_t c) {
  if (is_nan(a) || is_nan(b) || is_nan(c)) return kQnan;
  uint32_t product_sign = (a ^ b) & kSign;

  // Infinite operands
  if (is_inf(a) || is_inf(b)) {
    if (is_zero(a) || is_zero(b)) return kQnan;
    if (is_inf(c) && (c & kSign) != product_sign) return kQnan;
    return product_sign | kInf;
  }
  if (is_inf(c)) return c;

  // Zero product or zero addend
  if (is_zero(a) || is_zero(b)) {
    if (is_zero(c)) return product_sign & c;
    return c;
  }
  Unpacked ua = unpack(a);
  Unpacked ub = unpack(b);
  u128 product = static_cast<u128>(ua.sig * ub.sig);
  int product_exp = ua.exp + ub.exp;
  if (is_zero(c)) return round_pack(product_sign, product, product_exp);

  // Align both terms in one exact frame; a far smaller term becomes a sticky unit
  Unpacked uc = unpack(c);
  u128 big;
  u128 small;
  uint32_t big_sign;
  uint32_t small_sign;
  int frame;
  if (product_exp >= uc.exp) {
    int d = product_exp - uc.exp;
    big = product;
    big_sign = product_sign;
    small_sign = uc.sign;
    if (d <= 74) {
      big <<= d;
      small = uc.sig;
      frame = uc.exp;
    } else {
      big <<= 51;
      small = 1;
      frame = product_exp - 51;
    }
  } else {
    int d = uc.exp - product_exp;
    big = uc.sig;
    big_sign = uc.sign;
    small_sign = product_sign;
    if (d <= 100) {
      big <<= d;
      small = product;
      frame = product_exp;
    } else {
      big <<= 52;
      small = 1;
      frame = uc.exp - 52;
    }
  }

  if (big_sign == small_sign) return round_pack(big_sign, big + small, frame);
  if (big == small) return 0;
  if (big > small) return round_pack(big_sign, big - small, frame);
  return round_pack(small_sign, small - big, frame);
}

uint32_t mul32(uint32_t a, uint32_t b) {
  if (is_nan(a) || is_nan(b)) return kQnan;
  uint32_t sign = (a ^ b) & kSign;
  if (is_inf(a) || is_inf(b)) {
    if (is_zero(a) || is_zero(b)) return kQnan;
    return sign | kInf;
  }
  if (is_zero(a) || is_zero(b)) return sign;
  Unpacked ua = unpack(a);
  Unpacked ub = unpack(b);
  return round_pack(sign, static_cast<u128>(ua.sig * ub.sig), ua.exp + ub.exp);
}

uint32_t max32(uint32_t a, uint32_t b) {
  if (is_nan(a) || is_nan(b)) return kQnan;
  auto key = [](uint32_t x) { return (x & kSign) ? ~x : (x | kSign); };
  return key(a) >= key(b) ? a : b;
}

uint32_t recip32(uint32_t count) {
  uint64_t numerator = 1ull << 60;
  uint64_t quotient = numerator / count;
  uint64_t remainder = numerator % count;
  u128 m = (static_cast<u128>(quotient) << 1) | (remainder != 0 ? 1 : 0);
  return round_pack(0, m, -61);
}

uint32_t bf16_to_fp32(uint16_t h) { return canonical(static_cast<uint32_t>(h) << 16); }

uint32_t fp16_to_fp32(uint16_t h) {
  uint32_t sign = static_cast<uint32_t>(h & 0x8000u) << 16;
  uint32_t biased = (h >> 10) & 0x1F;
  uint32_t frac = h & 0x3FF;
  if (biased == 0x1F) return frac ? kQnan : (sign | kInf);
  if (biased == 0) {
    if (frac == 0) return sign;
    return round_pack(sign, frac, -24);
  }
  return sign | ((biased + 112) << 23) | (frac << 13);
}

uint16_t fp32_to_bf16(uint32_t f) {
  if (is_nan(f)) return 0x7FC0;
  uint32_t lsb = (f >> 16) & 1u;
  return static_cast<uint16_t>((f + 0x7FFFu + lsb) >> 16);
}

uint32_t int8_to_fp32(int8_t q) {
  if (q == 0) return 0;
  uint32_t sign = q < 0 ? kSign : 0;
  uint32_t magnitude = static_cast<uint32_t>(q < 0 ? -static_cast<int>(q) : q);
  return round_pack(sign, magnitude, 0);
}

uint32_t element_bytes(uint32_t fmt) {
  static const uint32_t bytes[4] = {4, 2, 2, 1};
  return bytes[fmt & 3];
}

uint32_t slice_count(uint32_t dim) { return static_cast<uint32_t>(ceil_div(dim, 256)); }

uint32_t max_request_beats(const Window& window) {
  uint32_t elems = std::min<uint32_t>(window.dim, 256);
  if (window.fmt != 3) return static_cast<uint32_t>(ceil_div(60 + elems * element_bytes(window.fmt), 64));
  if (slice_count(window.dim) == 1) return static_cast<uint32_t>(ceil_div(60 + 8 + elems, 64));
  return static_cast<uint32_t>(ceil_div(60 + elems, 64)) + 2;
}

uint32_t max_acc_vectors(const Window& window) {
  uint32_t vectors = static_cast<uint32_t>(ceil_div(std::min<uint32_t>(window.dim, 256), 32));
  uint32_t block = 1;
  while (block < vectors) block <<= 1;
  return block;
}

uint64_t request_beats(const Window& window, uint32_t column) {
  uint64_t row_addr = window.base + static_cast<uint64_t>(column) * window.stride;
  uint32_t esize = element_bytes(window.fmt);
  uint64_t beats = 0;
  for (uint32_t s = 0; s < slice_count(window.dim); ++s) {
    uint32_t elems = std::min<uint32_t>(256, window.dim - 256 * s);
    if (window.fmt != 3) {
      beats += range_beats(row_addr + 256ull * s * esize, elems * esize);
    } else if (s == 0) {
      beats += range_beats(row_addr, 8 + elems);
    } else {
      beats += range_beats(row_addr, 8) + range_beats(row_addr + 8 + 256ull * s, elems);
    }
  }
  return beats;
}

std::vector<FaultCandidate> fault_candidates(const MemoryView& mem, const Window windows[4],
                                             const Caps& caps, const Descriptor& desc) {
  std::vector<FaultCandidate> faults;
  Fields fields = decode_control(desc.control);
  const Window& window = windows[fields.window];

  // Descriptor fields
  bool reserved_clear = (desc.control & 0xFFC0u) == 0;
  for (uint32_t word : desc.reserved) reserved_clear = reserved_clear && word == 0;
  if (fields.mode > 2 || !reserved_clear) faults.push_back({0x01, 0, 0});

  bool window_ok = window.valid && window.dim >= 4 && window.dim <= 1024;
  if (!window_ok) faults.push_back({0x02, 0, 0});

  if (((desc.rowptr_addr | desc.col_addr | desc.val_addr | desc.out_addr) & 3) != 0 ||
      (desc.out_stride & 3) != 0) {
    faults.push_back({0x03, 0, 0});
  }

  uint32_t osize = fields.out_bf16 ? 2 : 4;
  uint64_t row_bytes = static_cast<uint64_t>(window.dim) * osize;
  bool range_bad = range_wraps(desc.rowptr_addr, 4ull * (desc.rows + 1ull));
  if (window_ok && desc.rows > 1 && desc.out_stride < row_bytes) range_bad = true;
  if (window_ok && desc.rows > 0 &&
      range_wraps(desc.out_addr, static_cast<uint64_t>(desc.rows - 1) * desc.out_stride + row_bytes)) {
    range_bad = true;
  }
  if (range_bad) faults.push_back({0x04, 0, 0});

  if (window_ok) {
    uint32_t beats = max_request_beats(window);
    if (beats > caps.beats || beats > caps.slots || max_acc_vectors(window) > caps.acc ||
        caps.chunks < 2) {
      faults.push_back({0x05, 0, 0});
    }
  }
  if (!faults.empty()) return faults;

  // Row pointers and column indices
  for (uint32_t r = 0; r < desc.rows; ++r) {
    uint32_t start = read32(mem, desc.rowptr_addr + 4ull * r);
    uint32_t end = read32(mem, desc.rowptr_addr + 4ull * (r + 1));
    if (end < start) {
      faults.push_back({0x10, r, 0});
      continue;
    }
    for (uint32_t p = start; p < end; ++p) {
      uint32_t column = read32(mem, desc.col_addr + 4ull * p);
      if (column >= window.rows) {
        faults.push_back({0x11, r, p});
      }
    }
  }
  return faults;
}

void encode_record(uint8_t record[16], uint16_t job_tag, uint8_t code, unsigned instance,
                   uint16_t desc_index, unsigned queue, uint32_t fault_row, uint32_t fault_nnz) {
  uint32_t words[4];
  words[0] = job_tag | (static_cast<uint32_t>(code) << 16) | ((instance & 7u) << 24) | 0x80000000u;
  words[1] = desc_index | ((queue & 0xFu) << 16);
  words[2] = fault_row;
  words[3] = fault_nnz;
  for (int w = 0; w < 4; ++w) {
    for (int i = 0; i < 4; ++i) record[4 * w + i] = static_cast<uint8_t>(words[w] >> (8 * i));
  }
}

uint64_t job_gather_beats(const MemoryView& mem, const Window windows[4], const Descriptor& desc) {
  const Window& window = windows[decode_control(desc.control).window];
  uint64_t beats = 0;
  uint32_t start = read32(mem, desc.rowptr_addr);
  uint32_t end = read32(mem, desc.rowptr_addr + 4ull * desc.rows);
  for (uint32_t p = start; p < end; ++p) {
    beats += request_beats(window, read32(mem, desc.col_addr + 4ull * p));
  }
  return beats;
}

JobPrediction predict_job(const MemoryView& mem, const Window windows[4], const Caps& caps,
                          const Descriptor& desc, uint16_t desc_index, unsigned queue,
                          unsigned instance) {
  JobPrediction prediction{};
  Fields fields = decode_control(desc.control);
  const Window& window = windows[fields.window];
  uint32_t osize = fields.out_bf16 ? 2 : 4;

  // Outcome
  std::vector<FaultCandidate> faults = fault_candidates(mem, windows, caps, desc);
  prediction.faulted = !faults.empty();
  prediction.fault_exact = faults.size() <= 1;
  if (prediction.faulted) {
    prediction.fault_code = faults.front().code;
    prediction.fault_row = faults.front().row;
    prediction.fault_nnz = faults.front().nnz;
  }
  encode_record(prediction.record, static_cast<uint16_t>(fields.tag), prediction.fault_code,
                instance, desc_index, queue, prediction.fault_row, prediction.fault_nnz);

  // Output window
  prediction.out_lo = desc.out_addr;
  prediction.out_hi = desc.out_addr;
  bool descriptor_ok = !prediction.faulted || faults.front().code >= 0x10;
  if (descriptor_ok && desc.rows > 0) {
    prediction.out_hi = desc.out_addr + static_cast<uint64_t>(desc.rows - 1) * desc.out_stride +
                        static_cast<uint64_t>(window.dim) * osize;
  }
  if (prediction.faulted) return prediction;

  // Rows, each element an independent chain; slicing does not change the numerics
  std::vector<uint32_t> acc(window.dim);
  std::vector<uint32_t> elements(window.dim);
  for (uint32_t r = 0; r < desc.rows; ++r) {
    uint32_t start = read32(mem, desc.rowptr_addr + 4ull * r);
    uint32_t end = read32(mem, desc.rowptr_addr + 4ull * (r + 1));
    std::fill(acc.begin(), acc.end(), 0u);

    for (uint32_t p = start; p < end; ++p) {
      uint32_t column = read32(mem, desc.col_addr + 4ull * p);
      uint64_t row_addr = window.base + static_cast<uint64_t>(column) * window.stride;
      for (uint32_t j = 0; j < window.dim; ++j) elements[j] = table_element(mem, window, row_addr, j);

      if (fields.mode == 2) {
        for (uint32_t j = 0; j < window.dim; ++j) {
          acc[j] = (p == start) ? elements[j] : max32(acc[j], elements[j]);
        }
      } else {
        uint32_t weight = fields.weighted ? read32(mem, desc.val_addr + 4ull * p) : kOne;
        for (uint32_t j = 0; j < window.dim; ++j) acc[j] = fma32(weight, elements[j], acc[j]);
      }
    }

    if (fields.mode == 1 && end > start) {
      uint32_t scale = recip32(end - start);
      for (uint32_t j = 0; j < window.dim; ++j) acc[j] = mul32(acc[j], scale);
    }

    // Format the row
    RowWrite row;
    row.addr = desc.out_addr + static_cast<uint64_t>(r) * desc.out_stride;
    row.bytes.resize(static_cast<size_t>(window.dim) * osize);
    for (uint32_t j = 0; j < window.dim; ++j) {
      uint32_t value = canonical(acc[j]);
      if (fields.out_bf16) {
        uint16_t half = fp32_to_bf16(value);
        row.bytes[2 * j] = static_cast<uint8_t>(half);
        row.bytes[2 * j + 1] = static_cast<uint8_t>(half >> 8);
      } else {
        for (int i = 0; i < 4; ++i) row.bytes[4 * j + i] = static_cast<uint8_t>(value >> (8 * i));
      }
    }
    prediction.rows.push_back(std::move(row));
  }
  return prediction;
}

}  // namespace hgm_model
