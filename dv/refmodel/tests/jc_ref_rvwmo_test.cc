// Self-test of the RVWMO checker on hand-made traces
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "jc_ref_rvwmo.h"

namespace {

constexpr uint64_t kX = 0x82000000;
constexpr uint64_t kY = 0x82000040;

constexpr uint32_t kLd = 0x00003083;
constexpr uint32_t kLw = 0x00002083;
constexpr uint32_t kSd = 0x00003023;
constexpr uint32_t kFld = 0x00003087;
constexpr uint32_t kFlw = 0x00002087;
constexpr uint32_t kFenceRwRw = 0x0330000f;
constexpr uint32_t kFenceRR = 0x0220000f;
constexpr uint32_t kFenceWW = 0x0110000f;
constexpr uint32_t kAmoAdd = 0x0000302f;
constexpr uint32_t kAmoSwapAq = 0x0c00302f;
constexpr uint32_t kAmoSwapRl = 0x0a00302f;
constexpr uint32_t kLr = 0x1000302f;
constexpr uint32_t kSc = 0x1800302f;

// One trace in program order of commit, with the model memory kept in commit order
class Trace {
 public:
  Trace() {
    checker.configure(2);
    checker.add_region(0x82000000, 0x82001000);
  }

  bool load(unsigned hart, uint64_t addr, uint64_t value, uint32_t insn = kLd) {
    if (!ok) return false;
    checker.begin(hart, insn, false, true, value);
    bool use_trace = false;
    const unsigned size = insn == kLw || insn == kFlw ? 4 : 8;
    ok = checker.load(addr, size, memory(addr), use_trace) && checker.end(false);
    return ok;
  }

  bool store(unsigned hart, uint64_t addr, uint64_t value) {
    if (!ok) return false;
    checker.begin(hart, kSd, false, false, 0);
    checker.store(addr, value, 8, memory(addr));
    written[addr] = value;
    ok = checker.end(false);
    return ok;
  }

  // An AMO or LR/SC: the loaded value from the trace and the stored value
  bool atomic(unsigned hart, uint32_t insn, uint64_t addr, uint64_t loaded, uint64_t stored) {
    if (!ok) return false;
    checker.begin(hart, insn, false, insn != kSc, loaded);
    bool use_trace = false;
    if (insn != kSc) ok = checker.load(addr, 8, memory(addr), use_trace);
    if (ok && insn != kLr) {
      checker.store(addr, stored, 8, memory(addr));
      written[addr] = stored;
    }
    ok = ok && checker.end(false);
    return ok;
  }

  // A write of the agent outside the core
  bool agent(uint64_t addr, uint64_t value) {
    if (!ok) return false;
    checker.accept_agent(true);
    checker.agent_store(addr, value, 8, memory(addr));
    written[addr] = value;
    ok = checker.error().empty();
    return ok;
  }

  bool fence(unsigned hart, uint32_t insn) {
    if (!ok) return false;
    checker.begin(hart, insn, false, false, 0);
    ok = checker.end(false);
    return ok;
  }

  bool final_value(uint64_t addr, uint64_t value) {
    if (!ok) return false;
    for (unsigned i = 0; i < 8; i++) {
      ok = ok && checker.final_byte(addr + i, static_cast<uint8_t>(value >> (8 * i)));
    }
    return ok;
  }

  uint64_t memory(uint64_t addr) {
    auto it = written.find(addr);
    return it == written.end() ? 0 : it->second;
  }

  jc::MemoryOrderChecker checker;
  std::map<uint64_t, uint64_t> written;
  bool ok = true;
};

struct Case {
  const char* name;
  bool allowed;
  std::function<bool(Trace&)> run;
};

}  // namespace



int main() {
  const std::vector<Case> cases = {
      // Coherence of one location
      {"CoRR: new then old value", false,
       [](Trace& t) { return t.store(0, kX, 1) && t.load(1, kX, 1) && t.load(1, kX, 0); }},
      {"CoRR: two stores seen in opposite orders", false,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.store(1, kX, 2) && t.load(0, kX, 2) && t.load(1, kX, 1);
       }},
      {"CoWR: own store then an older value", false,
       [](Trace& t) { return t.store(1, kX, 5) && t.store(0, kX, 1) && t.load(0, kX, 5) && t.load(0, kX, 0); }},
      {"CoRW: read a store of the other hart, then own store is overtaken by it", false,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.load(1, kX, 1) && t.store(1, kX, 2) && t.load(0, kX, 2) &&
                t.final_value(kX, 1);
       }},
      {"CoWW: final value older than the same hart's later store", false,
       [](Trace& t) { return t.store(0, kX, 1) && t.store(0, kX, 2) && t.final_value(kX, 1); }},
      {"Value that no store wrote", false, [](Trace& t) { return t.store(0, kX, 1) && t.load(1, kX, 7); }},
      {"Sign extension of a word load", false,
       [](Trace& t) { return t.store(0, kX, 0x80000000) && t.load(1, kX, 0x80000000, kLw); }},
      {"FLW value not NaN-boxed", false,
       [](Trace& t) { return t.store(0, kX, 0x3f800000) && t.load(1, kX, 0x3f800000, kFlw); }},
      {"MP with fences and FLD: flag seen, data old", false,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.fence(0, kFenceWW) && t.store(0, kY, 1) && t.load(1, kY, 1) &&
                t.fence(1, kFenceRR) && t.load(1, kX, 0, kFld);
       }},

      {"Agent writes: newer version then older one", false,
       [](Trace& t) { return t.agent(kX, 1) && t.agent(kX, 2) && t.load(0, kX, 2) && t.load(0, kX, 1); }},
      {"Agent writes: a version that was never written", false,
       [](Trace& t) { return t.agent(kX, 1) && t.agent(kX, 2) && t.load(0, kX, 3); }},

      // Message passing and store buffering with fences
      {"MP with fences: flag seen, data old", false,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.fence(0, kFenceWW) && t.store(0, kY, 1) && t.load(1, kY, 1) &&
                t.fence(1, kFenceRR) && t.load(1, kX, 0);
       }},
      {"MP with release and acquire AMOs: flag seen, data old", false,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.atomic(0, kAmoSwapRl, kY, 0, 1) && t.atomic(1, kAmoSwapAq, kY, 1, 2) &&
                t.load(1, kX, 0);
       }},
      {"SB with fences: both read old", false,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.store(1, kY, 1) && t.fence(0, kFenceRwRw) && t.fence(1, kFenceRwRw) &&
                t.load(0, kY, 0) && t.load(1, kX, 0);
       }},
      {"LB with fences: both read the other's later store", false,
       [](Trace& t) {
         // In commit order the first load of the pair reads a store that has not committed yet
         return t.load(0, kY, 1) && t.fence(0, kFenceRwRw) && t.store(0, kX, 1) && t.load(1, kX, 1) &&
                t.fence(1, kFenceRwRw) && t.store(1, kY, 1);
       }},
      {"2+2W with fences: both first stores last", false,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.fence(0, kFenceWW) && t.store(0, kY, 2) && t.store(1, kY, 1) &&
                t.fence(1, kFenceWW) && t.store(1, kX, 2) && t.final_value(kX, 1) && t.final_value(kY, 1);
       }},

      // Atomicity
      {"Two AMOs read the same value", false,
       [](Trace& t) { return t.atomic(0, kAmoAdd, kX, 0, 1) && t.atomic(1, kAmoAdd, kX, 0, 1); }},
      {"SC succeeds after the other hart's AMO took the same value", false,
       [](Trace& t) {
         return t.atomic(0, kLr, kX, 0, 0) && t.atomic(1, kAmoAdd, kX, 0, 1) && t.atomic(0, kSc, kX, 0, 5);
       }},
      {"AMO reads a store older than its own hart saw", false,
       [](Trace& t) { return t.store(1, kX, 3) && t.load(0, kX, 3) && t.atomic(0, kAmoAdd, kX, 0, 1); }},

      // Executions RVWMO allows, which must pass
      {"FLW of the other hart's store, NaN-boxed", true,
       [](Trace& t) { return t.store(0, kX, 0x3f800000) && t.load(1, kX, 0xffffffff3f800000ull, kFlw); }},
      {"MP with fences and FLD: flag seen, data new", true,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.fence(0, kFenceWW) && t.store(0, kY, 1) && t.load(1, kY, 1) &&
                t.fence(1, kFenceRR) && t.load(1, kX, 1, kFld);
       }},
      {"MP without fences: flag seen, data old", true,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.store(0, kY, 1) && t.load(1, kY, 1) && t.load(1, kX, 0);
       }},
      {"SB without fences: both read old", true,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.store(1, kY, 1) && t.load(0, kY, 0) && t.load(1, kX, 0);
       }},
      {"Stores committed in one order and written in the other", true,
       [](Trace& t) {
         return t.store(0, kX, 1) && t.store(1, kX, 2) && t.load(0, kX, 2) && t.load(1, kX, 2) &&
                t.final_value(kX, 2) && t.load(1, kX, 2);
       }},
      {"Own store forwarded before the other hart's store", true,
       [](Trace& t) { return t.store(1, kX, 2) && t.store(0, kX, 1) && t.load(0, kX, 1) && t.final_value(kX, 1); }},
      {"AMO counter by both harts", true,
       [](Trace& t) {
         return t.atomic(0, kAmoAdd, kX, 0, 1) && t.atomic(1, kAmoAdd, kX, 1, 2) && t.atomic(1, kAmoAdd, kX, 2, 3) &&
                t.atomic(0, kAmoAdd, kX, 3, 4) && t.load(1, kX, 4) && t.final_value(kX, 4);
       }},
      {"Agent writes: old version, then each newer one", true,
       [](Trace& t) {
         return t.load(0, kX, 0) && t.agent(kX, 1) && t.agent(kX, 2) && t.load(0, kX, 0) && t.load(0, kX, 2) &&
                t.load(1, kX, 1) && t.load(1, kX, 2);
       }},
      {"LR/SC after the other hart's AMO", true,
       [](Trace& t) {
         return t.atomic(1, kAmoAdd, kX, 0, 1) && t.atomic(0, kLr, kX, 1, 0) && t.atomic(0, kSc, kX, 0, 2) &&
                t.final_value(kX, 2);
       }},
  };

  unsigned wrong = 0;
  for (const Case& c : cases) {
    Trace trace;
    const bool passed = c.run(trace);
    const bool right = passed == c.allowed;
    if (!right) wrong++;
    std::printf("rvwmo-selftest: %-62s %s, %s%s%s\n", c.name, c.allowed ? "allowed" : "forbidden",
                passed ? "accepted" : "refused", right ? "" : " WRONG",
                passed ? "" : (": " + trace.checker.error()).c_str());
  }
  std::printf("rvwmo-selftest: %zu traces, %u judged wrongly\n", cases.size(), wrong);
  return wrong == 0 ? 0 : 1;
}
