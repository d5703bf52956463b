// Sparse testbench memory

#ifndef HGM_SPARSE_MEMORY_H
#define HGM_SPARSE_MEMORY_H

#include <cstdint>
#include <cstring>
#include <iterator>
#include <map>
#include <memory>
#include <unordered_map>

#include "hgm_model.h"

class SparseMemory : public hgm_model::MemoryView {
 public:
  static constexpr uint64_t kPageBytes = 4096;

  uint8_t read8(uint64_t addr) const override {
    auto it = pages_.find(addr / kPageBytes);
    return it == pages_.end() ? 0 : it->second[addr % kPageBytes];
  }

  void write8(uint64_t addr, uint8_t value) { page(addr)[addr % kPageBytes] = value; }

  void read(uint64_t addr, uint8_t* data, uint64_t length) const {
    for (uint64_t i = 0; i < length; ++i) data[i] = read8(addr + i);
  }

  void write(uint64_t addr, const uint8_t* data, uint64_t length) {
    for (uint64_t i = 0; i < length; ++i) write8(addr + i, data[i]);
  }

  uint32_t read32(uint64_t addr) const {
    uint32_t value = 0;
    for (int i = 0; i < 4; ++i) value |= static_cast<uint32_t>(read8(addr + i)) << (8 * i);
    return value;
  }

  void write32(uint64_t addr, uint32_t value) {
    for (int i = 0; i < 4; ++i) write8(addr + i, static_cast<uint8_t>(value >> (8 * i)));
  }

  void write16(uint64_t addr, uint16_t value) {
    write8(addr, static_cast<uint8_t>(value));
    write8(addr + 1, static_cast<uint8_t>(value >> 8));
  }

  void write64(uint64_t addr, uint64_t value) {
    write32(addr, static_cast<uint32_t>(value));
    write32(addr + 4, static_cast<uint32_t>(value >> 32));
  }

  void clear() { pages_.clear(); }

 private:
  uint8_t* page(uint64_t addr) {
    auto& slot = pages_[addr / kPageBytes];
    if (!slot) {
      slot.reset(new uint8_t[kPageBytes]);
      std::memset(slot.get(), 0, kPageBytes);
    }
    return slot.get();
  }

  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
};

// Address ranges [lo, hi) with an owner number; overlapping ranges are merged for coverage
class RegionSet {
 public:
  void add(uint64_t lo, uint64_t hi, int owner = -1) {
    if (hi <= lo) return;
    regions_[lo] = Entry{hi, owner};
  }

  void remove(uint64_t lo) { regions_.erase(lo); }

  void clear() { regions_.clear(); }

  // True when every byte of [lo, hi) lies in some region
  bool covers(uint64_t lo, uint64_t hi) const {
    uint64_t position = lo;
    while (position < hi) {
      uint64_t reach = position;
      auto it = regions_.upper_bound(position);
      if (it != regions_.begin() && std::prev(it)->second.hi > position) {
        reach = std::prev(it)->second.hi;
      } else {
        // Overlapping regions: scan every region that starts at or below the position
        for (auto scan = regions_.begin(); scan != it; ++scan) {
          if (scan->second.hi > reach) reach = scan->second.hi;
        }
      }
      if (reach <= position) return false;
      position = reach;
    }
    return true;
  }

  // Owner of the region holding addr, for sets of disjoint regions
  int owner_of(uint64_t addr) const {
    auto it = regions_.upper_bound(addr);
    if (it == regions_.begin()) return -1;
    --it;
    return addr < it->second.hi ? it->second.owner : -1;
  }

 private:
  struct Entry {
    uint64_t hi;
    int owner;
  };
  std::map<uint64_t, Entry> regions_;
};

#endif
