// Sparse memory
#include "jc_sparse_mem.h"

#include <cstring>

namespace jc {

uint8_t* SparseMemory::find_page(uint64_t addr) const {
  const uint64_t tag = addr >> kPageBits;
  if (tag == last_tag_) return last_page_;
  auto it = pages_.find(tag);
  if (it == pages_.end()) return nullptr;
  last_tag_ = tag;
  last_page_ = it->second.get();
  return last_page_;
}

uint8_t* SparseMemory::make_page(uint64_t addr) {
  uint8_t* page = find_page(addr);
  if (page != nullptr) return page;
  std::unique_ptr<uint8_t[]> fresh(new uint8_t[kPageSize]);
  std::memset(fresh.get(), 0, kPageSize);
  page = fresh.get();
  pages_[addr >> kPageBits] = std::move(fresh);
  last_tag_ = addr >> kPageBits;
  last_page_ = page;
  return page;
}

uint64_t SparseMemory::read(uint64_t addr, unsigned size) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) {
    const uint8_t* page = find_page(addr + i);
    const uint8_t byte = page ? page[(addr + i) & (kPageSize - 1)] : 0;
    value |= static_cast<uint64_t>(byte) << (8 * i);
  }
  return value;
}

void SparseMemory::write(uint64_t addr, uint64_t value, unsigned size) {
  for (unsigned i = 0; i < size; i++) {
    uint8_t* page = make_page(addr + i);
    page[(addr + i) & (kPageSize - 1)] = static_cast<uint8_t>(value >> (8 * i));
  }
}

void SparseMemory::write_block(uint64_t addr, const uint8_t* data, size_t length) {
  for (size_t i = 0; i < length; i++) {
    uint8_t* page = make_page(addr + i);
    page[(addr + i) & (kPageSize - 1)] = data[i];
  }
}

void SparseMemory::fill(uint64_t addr, uint8_t value, size_t length) {
  for (size_t i = 0; i < length; i++) {
    uint8_t* page = make_page(addr + i);
    page[(addr + i) & (kPageSize - 1)] = value;
  }
}

void SparseMemory::clear() {
  pages_.clear();
  last_tag_ = ~0ull;
  last_page_ = nullptr;
}

}  // namespace jc
