// ELF64 loader
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace jc {

struct ElfSegment {
  uint64_t paddr = 0;
  uint64_t mem_size = 0;
  std::vector<uint8_t> data;
};

struct ElfImage {
  uint64_t entry = 0;
  std::vector<ElfSegment> segments;
  std::map<std::string, uint64_t> symbols;
};

// Read a little-endian RISC-V ELF64 executable
bool read_elf(const std::string& path, ElfImage& image, std::string& error);

}  // namespace jc
