// Testbench DPI-C entry points
#include "jc_dpi.h"

#include <cinttypes>
#include <cstdio>
#include <map>
#include <memory>
#include <string>

#include "jc_elf.h"
#include "jc_ref_system.h"
#include "jc_sparse_mem.h"

namespace {

// The testbench memory that the AXI model reads and writes
jc::SparseMemory& testbench_memory() {
  static jc::SparseMemory memory;
  return memory;
}

// The reference model, with a memory of its own
jc::System& model() {
  static jc::System system;
  return system;
}

std::string& last_error() {
  static std::string text;
  return text;
}

// The core's architecture: RV64IMAFDC with M, S and U modes
jc::IsaConfig core_config() {
  jc::IsaConfig config;
  std::string error;
  jc::parse_isa("rv64imafdc_zicsr_zifencei_zicntr", "msu", config, error);
  return config;
}

const jc::ElfImage* cached_elf(const std::string& path, std::string& error) {
  static std::map<std::string, std::unique_ptr<jc::ElfImage>> images;
  auto it = images.find(path);
  if (it != images.end()) return it->second.get();
  std::unique_ptr<jc::ElfImage> image(new jc::ElfImage);
  if (!jc::read_elf(path, *image, error)) return nullptr;
  const jc::ElfImage* result = image.get();
  images[path] = std::move(image);
  return result;
}

}  // namespace

int jc_mem_load_elf(const char* path, long long* entry) {
  std::string error;
  jc::ElfImage image;
  if (!jc::read_elf(path, image, error)) {
    last_error() = error;
    std::fprintf(stderr, "jc_mem_load_elf: %s\n", error.c_str());
    return 1;
  }
  for (const jc::ElfSegment& segment : image.segments) {
    const size_t tail = segment.mem_size - segment.data.size();
    for (jc::SparseMemory* memory : {&testbench_memory(), &model().memory}) {
      memory->write_block(segment.paddr, segment.data.data(), segment.data.size());
      memory->fill(segment.paddr + segment.data.size(), 0, tail);
    }
  }
  if (entry != nullptr) *entry = static_cast<long long>(image.entry);

  // A program names the region it shares with the other hart by two symbols
  auto begin = image.symbols.find("jc_shared");
  auto end = image.symbols.find("jc_shared_end");
  if (begin != image.symbols.end() && end != image.symbols.end()) {
    model().memory_order.add_region(begin->second, end->second);
  }
  return 0;
}

long long jc_elf_symbol(const char* path, const char* name) {
  std::string error;
  const jc::ElfImage* image = cached_elf(path, error);
  if (image == nullptr) return -1;
  auto it = image->symbols.find(name);
  return it == image->symbols.end() ? -1 : static_cast<long long>(it->second);
}

long long jc_mem_read64(long long paddr) {
  return static_cast<long long>(testbench_memory().read(static_cast<uint64_t>(paddr) & ~7ull, 8));
}

void jc_mem_write64(long long paddr, long long data, char strb) {
  const uint64_t base = static_cast<uint64_t>(paddr) & ~7ull;
  const uint8_t mask = static_cast<uint8_t>(strb);
  for (unsigned i = 0; i < 8; i++) {
    if ((mask >> i) & 1) testbench_memory().write(base + i, static_cast<uint64_t>(data) >> (8 * i), 1);
  }
}

void jc_ref_init(int num_harts, long long hart_id_base) {
  model().configure(static_cast<unsigned>(num_harts), static_cast<uint64_t>(hart_id_base), core_config());
  last_error().clear();
}

void jc_ref_reset_hart(int hart, long long boot_pc) {
  if (hart < 0 || static_cast<unsigned>(hart) >= model().num_harts()) return;
  model().hart(static_cast<unsigned>(hart)).reset(static_cast<uint64_t>(boot_pc));
}

void jc_ref_set_irq(int hart, int mip_bits) {
  if (hart < 0 || static_cast<unsigned>(hart) >= model().num_harts()) return;
  model().hart(static_cast<unsigned>(hart)).set_irq_levels(static_cast<uint64_t>(static_cast<unsigned>(mip_bits)));
}

void jc_ref_set_mtime(long long mtime) { model().mtime = static_cast<uint64_t>(mtime); }

int jc_ref_check(int hart, long long pc, int insn, int trap, int intr, int cause, long long tval, int rd_we,
                 int rd_fp, int rd, long long rd_data, int st_valid, long long st_addr, int st_mask,
                 long long st_data, int fflags) {
  jc::Slot slot;
  slot.pc = static_cast<uint64_t>(pc);
  slot.insn = static_cast<uint32_t>(insn);
  slot.trap = trap != 0;
  slot.intr = intr != 0;
  slot.cause = static_cast<uint32_t>(cause);
  slot.tval = static_cast<uint64_t>(tval);
  slot.rd_we = rd_we != 0;
  slot.rd_fp = rd_fp != 0;
  slot.rd = static_cast<uint32_t>(rd);
  slot.rd_data = static_cast<uint64_t>(rd_data);
  slot.st_valid = st_valid != 0;
  slot.st_addr = static_cast<uint64_t>(st_addr);
  slot.st_mask = static_cast<uint32_t>(st_mask) & 0xff;
  slot.st_data = static_cast<uint64_t>(st_data);
  slot.fflags = static_cast<uint32_t>(fflags) & 0x1f;
  if (hart < 0) {
    last_error() = "hart " + std::to_string(hart) + ": expected a hart number, seen a negative one";
    return 1;
  }
  return model().check(static_cast<unsigned>(hart), slot, last_error());
}

const char* jc_ref_last_error(void) { return last_error().c_str(); }

void jc_ref_accept_bus_faults(int enable) { model().accept_bus_faults = enable != 0; }

void jc_ref_accept_poison(int enable) { model().accept_poison = enable != 0; }

void jc_ref_mem_write64(long long paddr, long long data) {
  model().memory.write(static_cast<uint64_t>(paddr) & ~7ull, static_cast<uint64_t>(data), 8);
}

void jc_ref_accept_agent(int enable) { model().memory_order.accept_agent(enable != 0); }

void jc_ref_agent_write64(long long paddr, long long data) {
  model().agent_write(static_cast<uint64_t>(paddr) & ~7ull, static_cast<uint64_t>(data));
}

int jc_ref_last_load(long long* addr) {
  if (addr != nullptr) *addr = static_cast<long long>(model().last_load_addr);
  return model().last_load_valid ? 1 : 0;
}

int jc_ref_last_store(long long* paddr) {
  if (paddr != nullptr) *paddr = static_cast<long long>(model().last_store_paddr);
  return model().last_store_valid ? 1 : 0;
}

int jc_ref_last_info(void) { return static_cast<int>(model().last_info); }

int jc_ref_last_walk_poison(long long* pte) {
  if (pte != nullptr) *pte = static_cast<long long>(model().last_walk_pte);
  return static_cast<int>(model().last_walk_kind);
}

void jc_ref_read_error_window(long long lo, long long hi) {
  model().read_error_windows.push_back({static_cast<uint64_t>(lo), static_cast<uint64_t>(hi)});
}

int jc_ref_final_byte(long long paddr, int value) {
  if (!model().memory_order.final_byte(static_cast<uint64_t>(paddr), static_cast<uint8_t>(value))) {
    last_error() = model().memory_order.error();
    return 1;
  }
  return 0;
}

const char* jc_ref_memory_order_summary(void) {
  static std::string text;
  text = model().memory_order.summary();
  return text.c_str();
}

long long jc_ref_read64(long long paddr) {
  return static_cast<long long>(model().memory.read(static_cast<uint64_t>(paddr) & ~7ull, 8));
}
