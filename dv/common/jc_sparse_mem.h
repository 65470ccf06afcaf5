// Sparse memory
#pragma once

#include <cstddef>
#include <cstdint>
#include <memory>
#include <unordered_map>

namespace jc {

class SparseMemory {
 public:
  static constexpr unsigned kPageBits = 16;
  static constexpr uint64_t kPageSize = 1ull << kPageBits;

  uint64_t read(uint64_t addr, unsigned size) const;
  void write(uint64_t addr, uint64_t value, unsigned size);
  void write_block(uint64_t addr, const uint8_t* data, size_t length);
  void fill(uint64_t addr, uint8_t value, size_t length);
  void clear();

 private:
  uint8_t* find_page(uint64_t addr) const;
  uint8_t* make_page(uint64_t addr);

  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
  mutable uint64_t last_tag_ = ~0ull;
  mutable uint8_t* last_page_ = nullptr;
};

}  // namespace jc
