// ELF64 loader
#include "jc_elf.h"

#include <cstring>
#include <fstream>
#include <iterator>

namespace jc {

namespace {

constexpr uint16_t kMachineRiscv = 243;
constexpr uint32_t kTypeLoad = 1;
constexpr uint32_t kSectionSymtab = 2;

template <typename T>
bool get(const std::vector<uint8_t>& file, uint64_t offset, T& value) {
  if (offset > file.size() || file.size() - offset < sizeof(T)) return false;
  std::memcpy(&value, file.data() + offset, sizeof(T));
  return true;
}

}  // namespace

bool read_elf(const std::string& path, ElfImage& image, std::string& error) {
  std::ifstream stream(path, std::ios::binary);
  if (!stream) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> file((std::istreambuf_iterator<char>(stream)), std::istreambuf_iterator<char>());
  image = ElfImage();

  // Check identification
  if (file.size() < 64 || std::memcmp(file.data(), "\177ELF", 4) != 0) {
    error = path + " is not an ELF file";
    return false;
  }
  if (file[4] != 2 || file[5] != 1) {
    error = path + " is not a little-endian ELF64 file";
    return false;
  }
  uint16_t machine = 0;
  uint64_t ph_offset = 0;
  uint64_t sh_offset = 0;
  uint16_t ph_size = 0;
  uint16_t ph_count = 0;
  uint16_t sh_size = 0;
  uint16_t sh_count = 0;
  get(file, 18, machine);
  get(file, 24, image.entry);
  get(file, 32, ph_offset);
  get(file, 40, sh_offset);
  get(file, 54, ph_size);
  get(file, 56, ph_count);
  get(file, 58, sh_size);
  get(file, 60, sh_count);
  if (machine != kMachineRiscv) {
    error = path + " is not a RISC-V ELF file";
    return false;
  }

  // Collect loadable segments
  for (uint16_t i = 0; i < ph_count; i++) {
    const uint64_t header = ph_offset + static_cast<uint64_t>(i) * ph_size;
    uint32_t type = 0;
    uint64_t offset = 0;
    uint64_t paddr = 0;
    uint64_t file_size = 0;
    uint64_t mem_size = 0;
    if (!get(file, header, type) || !get(file, header + 8, offset) || !get(file, header + 24, paddr) ||
        !get(file, header + 32, file_size) || !get(file, header + 40, mem_size)) {
      error = path + " has a truncated program header";
      return false;
    }
    if (type != kTypeLoad || mem_size == 0) continue;
    if (offset > file.size() || file.size() - offset < file_size || file_size > mem_size) {
      error = path + " has a segment outside the file";
      return false;
    }
    ElfSegment segment;
    segment.paddr = paddr;
    segment.mem_size = mem_size;
    segment.data.assign(file.begin() + offset, file.begin() + offset + file_size);
    image.segments.push_back(std::move(segment));
  }

  // Read the symbol table
  for (uint16_t i = 0; i < sh_count; i++) {
    const uint64_t header = sh_offset + static_cast<uint64_t>(i) * sh_size;
    uint32_t type = 0;
    uint32_t link = 0;
    uint64_t offset = 0;
    uint64_t size = 0;
    uint64_t entry_size = 0;
    if (!get(file, header + 4, type) || type != kSectionSymtab) continue;
    get(file, header + 24, offset);
    get(file, header + 32, size);
    get(file, header + 40, link);
    get(file, header + 56, entry_size);
    const uint64_t strtab_header = sh_offset + static_cast<uint64_t>(link) * sh_size;
    uint64_t strtab_offset = 0;
    uint64_t strtab_size = 0;
    get(file, strtab_header + 24, strtab_offset);
    get(file, strtab_header + 32, strtab_size);
    if (entry_size == 0 || strtab_offset + strtab_size > file.size()) continue;
    for (uint64_t entry = offset; entry + entry_size <= offset + size && entry + entry_size <= file.size();
         entry += entry_size) {
      uint32_t name = 0;
      uint64_t value = 0;
      get(file, entry, name);
      get(file, entry + 8, value);
      if (name == 0 || name >= strtab_size) continue;
      const char* text = reinterpret_cast<const char*>(file.data() + strtab_offset + name);
      const size_t length = strnlen(text, strtab_size - name);
      image.symbols.emplace(std::string(text, length), value);
    }
  }
  return true;
}

}  // namespace jc
