// Commit log lines
#include "jc_ref_log.h"

#include <algorithm>
#include <cinttypes>

namespace jc {

void write_log(FILE* file, unsigned core, const Commit& commit) {
  const Slot& slot = commit.slot;
  if (slot.trap) {
    if (slot.intr) {
      std::fprintf(file, "core %3u: exception interrupt #%u, epc 0x%016" PRIx64 "\n", core, slot.cause, slot.pc);
      return;
    }
    std::fprintf(file, "core %3u: exception %s, epc 0x%016" PRIx64 "\n", core, exception_name(slot.cause), slot.pc);
    if (slot.cause != kCauseEcallU && slot.cause != kCauseEcallS && slot.cause != kCauseEcallM) {
      std::fprintf(file, "core %3u:           tval 0x%016" PRIx64 "\n", core, slot.tval);
    }
    return;
  }

  std::fprintf(file, "core %3u: %u 0x%016" PRIx64 " ", core, commit.priv, slot.pc);
  if (commit.length == 2) {
    std::fprintf(file, "(0x%04x)", slot.insn);
  } else {
    std::fprintf(file, "(0x%08x)", slot.insn);
  }

  // Register, then CSRs by number, then the load and the store
  if (slot.rd_we) std::fprintf(file, " %c%-2u 0x%016" PRIx64, slot.rd_fp ? 'f' : 'x', slot.rd, slot.rd_data);
  std::vector<CsrWrite> writes = commit.csr_writes;
  std::stable_sort(writes.begin(), writes.end(),
                   [](const CsrWrite& a, const CsrWrite& b) { return a.number < b.number; });
  for (const CsrWrite& write : writes) {
    std::fprintf(file, " c%u_%s 0x%016" PRIx64, write.number, csr_name(write.number), write.value);
  }
  if (commit.load_valid) std::fprintf(file, " mem 0x%016" PRIx64, commit.load_addr);
  if (slot.st_valid) {
    std::fprintf(file, " mem 0x%016" PRIx64 " 0x%0*" PRIx64, slot.st_addr, static_cast<int>(2 * commit.store_size),
                 commit.store_value);
  }
  std::fputc('\n', file);
}

}  // namespace jc
