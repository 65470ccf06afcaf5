// Reference model system and trace check
#include "jc_ref_system.h"

#include <cinttypes>
#include <cstdio>

namespace jc {

namespace {

constexpr unsigned kLineShift = 6;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%016" PRIx64, value);
  return text;
}

std::string describe(const Slot& slot) {
  char text[160];
  if (slot.trap) {
    std::snprintf(text, sizeof(text), "%s cause %u tval 0x%" PRIx64, slot.intr ? "interrupt" : "exception", slot.cause,
                  slot.tval);
    return text;
  }
  std::string result = "commit";
  if (slot.rd_we) {
    std::snprintf(text, sizeof(text), " %s%u=0x%016" PRIx64, slot.rd_fp ? "f" : "x", slot.rd, slot.rd_data);
    result += text;
  }
  if (slot.st_valid) {
    std::snprintf(text, sizeof(text), " store 0x%" PRIx64 " mask 0x%02x data 0x%016" PRIx64, slot.st_addr, slot.st_mask,
                  slot.st_data);
    result += text;
  }
  return result;
}

uint64_t byte_mask(uint32_t mask) {
  uint64_t result = 0;
  for (unsigned i = 0; i < 8; i++) {
    if ((mask >> i) & 1) result |= 0xffull << (8 * i);
  }
  return result;
}

}  // namespace

void System::configure(unsigned num_harts, uint64_t hart_id_base, const IsaConfig& config) {
  harts_.clear();
  for (unsigned i = 0; i < num_harts; i++) {
    harts_.emplace_back(new Hart(*this, i, hart_id_base + i, config));
  }
  ready_commits_.assign(num_harts, 0);
  writer_.clear();
  memory_order.configure(num_harts);
}

uint64_t System::load(unsigned hart, uint64_t addr, unsigned size, bool& other_writer) const {
  other_writer = false;
  const uint64_t value = memory.read(addr, size);
  if (harts_.size() < 2 && !memory_order.enabled()) return value;

  // Loads of shared data take the trace's value once the memory-order checker allows it
  System& self = const_cast<System&>(*this);
  if (in_check_ && memory_order.enabled() && memory_order.shared(addr, size)) {
    bool use_trace = false;
    if (!self.memory_order.load(addr, size, value, use_trace) && self.load_error_.empty()) {
      self.load_error_ = memory_order.error();
    }
    other_writer = use_trace;
    return value;
  }
  auto it = writer_.find(addr >> 3);
  other_writer = it != writer_.end() && it->second != hart;
  if (other_writer && in_check_ && memory_order.enabled() && self.load_error_.empty()) {
    self.load_error_ = "RVWMO checker: hart " + std::to_string(hart) + " loads " + hex(addr) +
                       ", which the other hart wrote outside the shared regions, so no check can judge it";
  }
  return value;
}

void System::store(unsigned hart, uint64_t addr, uint64_t value, unsigned size) {
  const bool shared = in_check_ && memory_order.enabled() && memory_order.shared(addr, size);
  if (shared) memory_order.store(addr, value, size, memory.read(addr, size));
  memory.write(addr, value, size);
  if (harts_.size() < 2) return;
  writer_[addr >> 3] = hart;

  // A store of one hart ends the other harts' reservations on the line. In a shared region
  // a plain store reaches the L1D at a time after its commit that the trace does not show,
  // so only an AMO or SC, which is performed at commit, ends them there.
  for (auto& other : harts_) {
    if (other->index() != hart) other->note_other_store(addr);
  }
  if (shared && !memory_order.atomic_store()) return;
  for (auto& other : harts_) {
    if (other->index() != hart && other->reservation_valid() &&
        (other->reservation_addr() >> kLineShift) == (addr >> kLineShift)) {
      other->clear_reservation();
    }
  }
}

void System::agent_write(uint64_t addr, uint64_t value) {
  if (memory_order.enabled() && memory_order.shared(addr, 8)) memory_order.agent_store(addr, value, 8, memory.read(addr, 8));
  memory.write(addr, value, 8);
}

std::string compare_slots(const Slot& expected, const Slot& seen) {
  const std::string difference = "expected " + describe(expected) + ", seen " + describe(seen);
  if (expected.trap != seen.trap || expected.intr != seen.intr) return difference;
  if (expected.trap) {
    if (expected.cause != seen.cause || expected.tval != seen.tval) return difference;
    const bool fetch_fault = expected.cause == kCauseFetchAccess || expected.cause == kCauseFetchPageFault;
    if (!fetch_fault && !expected.intr && expected.insn != seen.insn) {
      return "expected insn " + hex(expected.insn) + ", seen insn " + hex(seen.insn);
    }
    if (seen.rd_we || seen.st_valid) return "expected no write in a trap slot, seen " + describe(seen);
    if (seen.fflags != 0) return "expected fflags 0 in a trap slot, seen " + hex(seen.fflags);
    return "";
  }
  if (expected.insn != seen.insn) return "expected insn " + hex(expected.insn) + ", seen insn " + hex(seen.insn);
  if (expected.fflags != seen.fflags) {
    return "expected fflags " + hex(expected.fflags) + ", seen fflags " + hex(seen.fflags) + " (" + difference + ")";
  }
  if (seen.rd_we && seen.rd == 0 && !seen.rd_fp) return "expected no write to x0, seen " + describe(seen);
  if (expected.rd_we != seen.rd_we) return difference;
  if (expected.rd_we &&
      (expected.rd_fp != seen.rd_fp || expected.rd != seen.rd || expected.rd_data != seen.rd_data)) {
    return difference;
  }
  if (expected.st_valid != seen.st_valid) return difference;
  if (expected.st_valid) {
    const uint64_t mask = byte_mask(expected.st_mask);
    if (expected.st_addr != seen.st_addr || expected.st_mask != seen.st_mask ||
        (expected.st_data & mask) != (seen.st_data & mask)) {
      return difference;
    }
  }
  return "";
}

// A line read fails when one of its beat addresses lies in a window, as in the L2 model
bool System::line_read_fails(uint64_t addr) const {
  constexpr uint64_t kLineBytes = 64;
  constexpr uint64_t kBeatBytes = 16;
  const uint64_t line = addr & ~(kLineBytes - 1);
  for (const Window& window : read_error_windows) {
    for (uint64_t beat = line; beat < line + kLineBytes; beat += kBeatBytes) {
      if (beat >= window.lo && beat < window.hi) return true;
    }
  }
  return false;
}

// Bits of jc_ref_last_info: 0 FP instruction, 1 FP load, 2 FP store, 3 I/O access, 5:4 privilege,
// 6 data through Sv39, 7 FP load judged by the RVWMO checker, 8 SC failed after a store of another
// hart to its line, 11:9 bus fault kind
unsigned System::slot_info(const Commit& commit, bool translated, bool fp_load_judged, unsigned bus_fault_kind) {
  unsigned info = 0;
  if (!commit.slot.trap) info |= fp_insn_class(commit.slot.insn);
  const bool io = (commit.load_valid && is_io(commit.load_paddr)) || (commit.slot.st_valid && is_io(commit.store_paddr));
  if (io) info |= 1u << 3;
  info |= (commit.priv & 3) << 4;
  if (translated) info |= 1u << 6;
  if (fp_load_judged) info |= 1u << 7;
  if (commit.sc_failed_after_other) info |= 1u << 8;
  info |= (bus_fault_kind & 7) << 9;
  return info;
}

int System::check(unsigned index, const Slot& seen, std::string& error) {
  char prefix[96];
  std::snprintf(prefix, sizeof(prefix), "hart %u pc 0x%016" PRIx64 " insn 0x%08x: ", index, seen.pc, seen.insn);
  error.clear();
  last_info = 0;
  last_load_valid = false;
  last_store_valid = false;
  if (index >= harts_.size()) {
    error = std::string(prefix) + "expected a hart below " + std::to_string(harts_.size()) + ", seen hart " +
            std::to_string(index);
    return 1;
  }
  Hart& hart = *harts_[index];
  if (seen.pc != hart.pc()) {
    error = std::string(prefix) + "expected pc " + hex(hart.pc()) + ", seen pc " + hex(seen.pc);
    return 1;
  }

  // Interrupts: accepted when pending and enabled in the model now
  if (seen.trap && seen.intr) {
    const uint64_t ready = hart.interrupts_ready();
    if (seen.cause >= 64 || ((ready >> seen.cause) & 1) == 0) {
      char text[96];
      std::snprintf(text, sizeof(text), "expected no interrupt cause %u (ready mask 0x%" PRIx64 "), seen one",
                    seen.cause, ready);
      error = std::string(prefix) + text;
      return 1;
    }
    if (seen.tval != 0 || seen.rd_we || seen.st_valid) {
      error = std::string(prefix) + "expected interrupt with tval 0 and no write, seen " + describe(seen);
      return 1;
    }
    Commit commit;
    hart.take_interrupt(seen.cause, commit);
    if (commit.unimplemented) {
      error = std::string(prefix) + "unimplemented in the reference model: " + commit.what;
      return 2;
    }
    ready_commits_[index] = 0;
    return 0;
  }

  // Bus errors on fetch or load give access faults the model cannot predict, and an uncorrectable
  // word in a dirty line gives cause 24
  const bool bus_fault = accept_bus_faults && seen.trap &&
                         (seen.cause == kCauseFetchAccess || seen.cause == kCauseLoadAccess ||
                          seen.cause == kCauseStoreAccess);
  const bool poison = accept_poison && seen.trap && !seen.intr && seen.cause == kCausePoison;
  std::unique_ptr<Hart> before;
  if (bus_fault || poison) before.reset(new Hart(hart));

  Commit commit;
  hart.walk_reads.clear();
  const bool judged = memory_order.enabled();
  if (judged) {
    memory_order.begin(index, seen.insn, seen.trap, seen.rd_we && (seen.rd_fp || seen.rd != 0), seen.rd_data);
  }
  const uint64_t fp_loads_before = memory_order.counts().fp_loads;
  const bool translated = hart.data_translated();
  load_error_.clear();
  in_check_ = true;
  hart.step(&seen, commit);
  in_check_ = false;
  if (!load_error_.empty() || (judged && !memory_order.end(commit.slot.trap))) {
    error = std::string(prefix) + (load_error_.empty() ? memory_order.error() : load_error_);
    return 1;
  }
  last_load_valid = commit.load_valid;
  last_load_addr = commit.load_paddr;
  last_store_valid = commit.slot.st_valid;
  last_store_paddr = commit.store_paddr;
  if (commit.unimplemented) {
    error = std::string(prefix) + "unimplemented in the reference model: " + commit.what;
    return 2;
  }
  // A PTE read in a failing window ends its walk with an access fault of the access type, also
  // where the model's walk went on to a page fault
  bool walk_fault = false;
  bool fetch_walk = false;
  if (bus_fault) {
    for (const Hart::WalkRead& read : hart.walk_reads) {
      const unsigned cause = read.access == Access::kFetch  ? kCauseFetchAccess
                             : read.access == Access::kLoad ? kCauseLoadAccess
                                                            : kCauseStoreAccess;
      if (line_read_fails(read.pte_paddr) && cause == seen.cause && read.vaddr == seen.tval) {
        walk_fault = true;
        fetch_walk = read.access == Access::kFetch;
      }
    }
  }
  // The hart took an SC's or AMO's cause 7 from the trace (Hart::execute_amo), writing nothing
  unsigned bus_fault_kind = kNoBusFault;
  if (commit.atomic_bus_fault) bus_fault_kind = kAtomicFault;
  if (walk_fault) {
    bus_fault_kind = kWalkFault;
    const uint32_t insn = fetch_walk ? 0 : commit.slot.insn;
    hart = *before;
    hart.take_exception(seen.cause, seen.tval, commit);
    commit.slot.insn = insn;
  } else if (bus_fault && !commit.slot.trap) {
    // With the failing windows known, tval is the first part of the instruction whose line fails
    const bool upper_fails = commit.length == 4 && line_read_fails(commit.fetch_paddr[1]);
    const bool lower_fails = line_read_fails(commit.fetch_paddr[0]);
    const uint64_t fault_part = lower_fails ? commit.slot.pc : commit.slot.pc + 2;
    const bool part_known = !read_error_windows.empty() && (lower_fails || upper_fails);
    const bool fetch_fault =
        seen.cause == kCauseFetchAccess &&
        (part_known ? seen.tval == fault_part
                    : read_error_windows.empty() &&
                          (seen.tval == commit.slot.pc || (commit.length == 4 && seen.tval == commit.slot.pc + 2)));
    const bool load_fault = seen.cause == kCauseLoadAccess && commit.load_valid && !commit.slot.st_valid &&
                            seen.tval == commit.load_addr;
    if (fetch_fault || load_fault) {
      bus_fault_kind = fetch_fault ? kFetchFault : is_io(commit.load_paddr) ? kIoLoadFault : kLoadFault;
      const uint32_t insn = commit.slot.insn;
      hart = *before;
      hart.take_exception(seen.cause, seen.tval, commit);
      commit.slot.insn = insn;
    }
  }

  // A walk that reads a poisoned PTE ends with cause 24 for any access type, tval the virtual
  // address. A translated load that takes cause 24 may have met its poisoned word in its data
  // or in a PTE, so both lines are kept for the POISON_TRAP check.
  last_walk_kind = kNoWalkPoison;
  last_walk_pte = 0;
  if (poison) {
    for (const Hart::WalkRead& read : hart.walk_reads) {
      if (read.vaddr != seen.tval) continue;
      last_walk_kind = read.access == Access::kFetch  ? kFetchWalkPoison
                       : read.access == Access::kLoad ? kLoadWalkPoison
                                                      : kStoreWalkPoison;
      last_walk_pte = read.pte_paddr;
    }
  }
  const bool data_poison = poison && !commit.slot.trap && commit.load_valid && !is_io(commit.load_paddr) &&
                           seen.tval == commit.load_addr;
  if (data_poison || last_walk_kind != kNoWalkPoison) {
    // Only a load, LR or AMO that reaches memory consumes a word, and tval is its virtual address
    const uint32_t insn = !data_poison && last_walk_kind == kFetchWalkPoison ? 0 : commit.slot.insn;
    hart = *before;
    hart.take_exception(seen.cause, seen.tval, commit);
    commit.slot.insn = insn;
    if (!data_poison) last_load_valid = false;
    poison_traps++;
  }

  const std::string difference = compare_slots(commit.slot, seen);
  if (!difference.empty()) {
    error = std::string(prefix) + difference;
    return 1;
  }
  last_info = slot_info(commit, translated, memory_order.counts().fp_loads != fp_loads_before, bus_fault_kind);

  // An interrupt that stays ready must be taken within a bounded number of commits
  if (!commit.slot.trap && hart.interrupts_ready() != 0) {
    if (++ready_commits_[index] > interrupt_commit_limit) {
      error = std::string(prefix) + "expected an interrupt within " + std::to_string(interrupt_commit_limit) +
              " commits of it becoming pending and enabled, seen none";
      return 1;
    }
  } else {
    ready_commits_[index] = 0;
  }
  return 0;
}

}  // namespace jc
