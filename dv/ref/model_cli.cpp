// Model driver for the cross-check

#include <array>
#include <cinttypes>
#include <cstdio>
#include <iostream>
#include <memory>
#include <sstream>
#include <string>
#include <unordered_map>
#include <vector>

#include "hgm_model.h"

namespace {

constexpr uint64_t kTableBase = 0x10000000ull;
constexpr uint64_t kRowptrBase = 0x20000000ull;
constexpr uint64_t kColBase = 0x30000000ull;
constexpr uint64_t kValBase = 0x40000000ull;
constexpr uint64_t kOutBase = 0x50000000ull;
constexpr uint64_t kPageBytes = 4096;

class SparseMemory : public hgm_model::MemoryView {
 public:
  uint8_t read8(uint64_t addr) const override {
    auto page = pages_.find(addr / kPageBytes);
    return page == pages_.end() ? 0 : (*page->second)[addr % kPageBytes];
  }

  void write8(uint64_t addr, uint8_t value) {
    auto& page = pages_[addr / kPageBytes];
    if (!page) page = std::make_unique<std::array<uint8_t, kPageBytes>>();
    (*page)[addr % kPageBytes] = value;
  }

  void write32(uint64_t addr, uint32_t value) {
    for (int i = 0; i < 4; ++i) write8(addr + i, static_cast<uint8_t>(value >> (8 * i)));
  }

 private:
  std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, kPageBytes>>> pages_;
};

uint32_t parse_hex(const std::string& text) { return static_cast<uint32_t>(std::stoul(text, nullptr, 16)); }

// One primitive operation per line, answered with its result
void run_primitive(std::istringstream& line) {
  std::string op, first, second, third;
  line >> op >> first >> second >> third;
  uint32_t result = 0;
  if (op == "fma") {
    result = hgm_model::fma32(parse_hex(first), parse_hex(second), parse_hex(third));
  } else if (op == "max") {
    result = hgm_model::max32(parse_hex(first), parse_hex(second));
  } else if (op == "mul") {
    result = hgm_model::mul32(parse_hex(first), parse_hex(second));
  } else if (op == "recip") {
    result = hgm_model::recip32(static_cast<uint32_t>(std::stoul(first)));
  } else if (op == "bf16") {
    result = hgm_model::bf16_to_fp32(static_cast<uint16_t>(parse_hex(first)));
  } else if (op == "fp16") {
    result = hgm_model::fp16_to_fp32(static_cast<uint16_t>(parse_hex(first)));
  } else if (op == "tobf16") {
    result = hgm_model::fp32_to_bf16(parse_hex(first));
  } else if (op == "int8") {
    result = hgm_model::int8_to_fp32(static_cast<int8_t>(std::stoi(first)));
  } else {
    std::printf("error unknown primitive %s\n", op.c_str());
    return;
  }
  std::printf("= %08" PRIx32 "\n", result);
}

// Gather geometry of one table row: total beats, largest request, block vectors
void run_geometry(std::istringstream& line) {
  uint32_t fmt = 0, dim = 0, stride = 0, column = 0;
  uint64_t base = 0;
  line >> fmt >> dim >> base >> stride >> column;
  hgm_model::Window window = {base, column + 1, stride, dim, fmt, true};
  std::printf("= %" PRIu64 " %u %u\n", hgm_model::request_beats(window, column),
              hgm_model::max_request_beats(window), hgm_model::max_acc_vectors(window));
}

struct JobHeader {
  uint32_t fmt, dim, mode, weighted, out_fmt;
  uint32_t table_offset, table_stride, rowptr_start, table_rows, csr_rows;
};

// Lay out one job in memory, predict it and print its output rows
bool run_job(std::istream& input, const JobHeader& header, unsigned index) {
  SparseMemory memory;
  std::string text;

  // Place the table rows
  uint64_t table_base = kTableBase + header.table_offset;
  for (uint32_t r = 0; r < header.table_rows; ++r) {
    if (!std::getline(input, text)) return false;
    std::istringstream line(text);
    std::string tag, bytes;
    line >> tag >> bytes;
    if (tag != "table") return false;
    for (size_t i = 0; i + 1 < bytes.size(); i += 2) {
      memory.write8(table_base + uint64_t(r) * header.table_stride + i / 2,
                    static_cast<uint8_t>(std::stoul(bytes.substr(i, 2), nullptr, 16)));
    }
  }

  // Place the CSR arrays
  uint32_t offset = header.rowptr_start;
  memory.write32(kRowptrBase, offset);
  for (uint32_t r = 0; r < header.csr_rows; ++r) {
    if (!std::getline(input, text)) return false;
    std::istringstream line(text);
    std::string tag;
    uint32_t count = 0;
    line >> tag >> count;
    if (tag != "row") return false;
    for (uint32_t k = 0; k < count; ++k) {
      std::string column, weight;
      line >> column >> weight;
      memory.write32(kColBase + 4ull * offset, static_cast<uint32_t>(std::stoul(column)));
      memory.write32(kValBase + 4ull * offset, parse_hex(weight));
      ++offset;
    }
    memory.write32(kRowptrBase + 4ull * (r + 1), offset);
  }

  // Describe the job
  hgm_model::Window windows[4] = {};
  windows[0] = {table_base, header.table_rows, header.table_stride, header.dim, header.fmt, true};
  hgm_model::Caps caps = {0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF};
  uint32_t osize = header.out_fmt ? 2 : 4;
  hgm_model::Descriptor descriptor = {};
  descriptor.control = header.mode | (header.weighted << 2) | (header.out_fmt << 3) | (index << 16);
  descriptor.rows = header.csr_rows;
  descriptor.rowptr_addr = kRowptrBase;
  descriptor.col_addr = kColBase;
  descriptor.val_addr = kValBase;
  descriptor.out_addr = kOutBase + 4 * (index % 16);
  descriptor.out_stride = ((header.dim * osize + 3) / 4) * 4 + 8;

  hgm_model::JobPrediction prediction =
      hgm_model::predict_job(memory, windows, caps, descriptor, static_cast<uint16_t>(index), 0, 0);
  if (prediction.faulted) {
    std::printf("job %u fault %02x\n", index, prediction.fault_code);
    return true;
  }
  std::printf("job %u ok\n", index);

  // Print every row as elements, missing rows as such
  std::vector<const hgm_model::RowWrite*> rows(header.csr_rows, nullptr);
  for (const auto& row : prediction.rows) {
    uint64_t distance = row.addr - descriptor.out_addr;
    if (distance % descriptor.out_stride == 0 && distance / descriptor.out_stride < header.csr_rows) {
      rows[distance / descriptor.out_stride] = &row;
    }
  }
  for (uint32_t r = 0; r < header.csr_rows; ++r) {
    if (!rows[r] || rows[r]->bytes.size() != size_t(header.dim) * osize) {
      std::printf("out %u missing\n", r);
      continue;
    }
    std::string line = "out " + std::to_string(r);
    char word[12];
    for (uint32_t e = 0; e < header.dim; ++e) {
      uint32_t value = 0;
      for (uint32_t i = 0; i < osize; ++i) value |= uint32_t(rows[r]->bytes[e * osize + i]) << (8 * i);
      std::snprintf(word, sizeof(word), osize == 4 ? " %08x" : " %04x", value);
      line += word;
    }
    std::printf("%s\n", line.c_str());
  }
  return true;
}

}  // namespace

int main() {
  std::string text;
  unsigned job_index = 0;
  while (std::getline(std::cin, text)) {
    std::istringstream line(text);
    std::string command;
    line >> command;
    if (command == "prim") {
      run_primitive(line);
    } else if (command == "geom") {
      run_geometry(line);
    } else if (command == "job") {
      JobHeader header = {};
      line >> header.fmt >> header.dim >> header.mode >> header.weighted >> header.out_fmt >>
          header.table_offset >> header.table_stride >> header.rowptr_start >> header.table_rows >>
          header.csr_rows;
      if (!run_job(std::cin, header, job_index++)) {
        std::printf("error malformed job %u\n", job_index - 1);
        return 1;
      }
    } else if (!command.empty()) {
      std::printf("error unknown command %s\n", command.c_str());
      return 1;
    }
  }
  return 0;
}
