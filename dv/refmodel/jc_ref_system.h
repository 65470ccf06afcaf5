// Reference model system
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "jc_ref_hart.h"
#include "jc_ref_rvwmo.h"
#include "jc_sparse_mem.h"

namespace jc {

// Signals thrown inside a step and caught by Hart::step
struct TrapSignal {
  unsigned cause;
  uint64_t tval;
};

struct UnimplementedSignal {
  std::string what;
};

class System {
 public:
  void configure(unsigned num_harts, uint64_t hart_id_base, const IsaConfig& config);
  unsigned num_harts() const { return static_cast<unsigned>(harts_.size()); }
  Hart& hart(unsigned index) { return *harts_[index]; }

  // Memory as harts see it, with reservation effects
  uint64_t load(unsigned hart, uint64_t addr, unsigned size, bool& other_writer) const;
  void store(unsigned hart, uint64_t addr, uint64_t value, unsigned size);

  // A write of an agent outside the core, which the memory-order checker learns of in shared regions
  void agent_write(uint64_t addr, uint64_t value);

  // Step hart by one trace slot and compare, returning 0 on a match
  int check(unsigned hart, const Slot& seen, std::string& error);

  SparseMemory memory;
  uint64_t mtime = 0;

  // Judges every load of data that both harts can write
  MemoryOrderChecker memory_order;

  // The memory read of the last checked slot, also when a bus error turned it into a fault
  bool last_load_valid = false;
  uint64_t last_load_addr = 0;
  bool last_store_valid = false;
  uint64_t last_store_paddr = 0;
  bool accept_bus_faults = false;

  // What the last checked slot was, for the testbench's cover points (jc_ref_last_info)
  enum BusFaultKind : unsigned { kNoBusFault = 0, kFetchFault = 1, kLoadFault = 2, kIoLoadFault = 3, kWalkFault = 4, kAtomicFault = 5 };
  unsigned last_info = 0;

  // Cause 24 at a load, LR or AMO, which only an injected error in the L1D decides, and at an
  // access whose walk read a PTE. For such a trap, last_walk_kind gives the access type of the
  // walk and last_walk_pte the PTE it read last, else zero.
  bool accept_poison = false;
  unsigned poison_traps = 0;
  enum WalkPoisonKind : unsigned { kNoWalkPoison = 0, kFetchWalkPoison = 1, kLoadWalkPoison = 2, kStoreWalkPoison = 3 };
  unsigned last_walk_kind = kNoWalkPoison;
  uint64_t last_walk_pte = 0;

  // Address windows whose line reads fail; when any is known, a fetch fault names its part
  struct Window {
    uint64_t lo;
    uint64_t hi;
  };
  std::vector<Window> read_error_windows;
  bool line_read_fails(uint64_t addr) const;
  unsigned interrupt_commit_limit = 4096;

 private:
  static unsigned slot_info(const Commit& commit, bool translated, bool fp_load_judged, unsigned bus_fault_kind);
  std::vector<std::unique_ptr<Hart>> harts_;
  std::vector<unsigned> ready_commits_;
  std::unordered_map<uint64_t, unsigned> writer_;
  bool in_check_ = false;
  std::string load_error_;
};

// Describe the first difference between expected and seen slots
std::string compare_slots(const Slot& expected, const Slot& seen);

}  // namespace jc
