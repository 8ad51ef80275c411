#pragma once

#include <cstdint>
#include <cstring>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>

#include "kok_model.h"

namespace kok {

class SparseMemory : public PhysMem {
 public:
  static constexpr uint64_t kPageBytes = 4096;

  uint8_t read8(uint64_t pa) override {
    auto it = pages_.find(pa / kPageBytes);
    return it == pages_.end() ? 0 : it->second[pa % kPageBytes];
  }

  void write8(uint64_t pa, uint8_t v) override {
    page(pa / kPageBytes)[pa % kPageBytes] = v;
    dirty_.insert(pa / kPageBytes);
  }

  // Bytes outside [base, base + size) do not exist and give access faults.
  void set_range(uint64_t base, uint64_t size) {
    base_ = base;
    size_ = size;
  }
  bool accessible(uint64_t pa) override { return pa >= base_ && pa - base_ < size_; }

  void clear() {
    pages_.clear();
    dirty_.clear();
  }

  // Pages written since the last call, and the page contents for comparison
  std::set<uint64_t> take_dirty() {
    std::set<uint64_t> out;
    out.swap(dirty_);
    return out;
  }

  const uint8_t* page_data(uint64_t page_number) const {
    auto it = pages_.find(page_number);
    return it == pages_.end() ? nullptr : it->second.get();
  }

 private:
  uint8_t* page(uint64_t page_number) {
    auto& slot = pages_[page_number];
    if (!slot) {
      slot.reset(new uint8_t[kPageBytes]);
      std::memset(slot.get(), 0, kPageBytes);
    }
    return slot.get();
  }

  uint64_t base_ = 0;
  uint64_t size_ = ~0ull;
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
  std::set<uint64_t> dirty_;
};

// Loads every PT_LOAD segment at its physical address. Returns an empty
// string on success, otherwise the reason.
struct ElfImage {
  uint64_t entry = 0;
  uint64_t tohost = 0;  // zero when the symbol is absent
  bool has_tohost = false;
};

std::string load_elf(const std::string& path, PhysMem& mem, ElfImage& image);

}  // namespace kok
