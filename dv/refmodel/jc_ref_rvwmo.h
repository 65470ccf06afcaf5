// RVWMO checker of shared memory
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

namespace jc {

class MemoryOrderChecker {
 public:
  void configure(unsigned num_harts);
  void add_region(uint64_t lo, uint64_t hi);
  bool enabled() const { return num_harts_ > 1 || agent_; }
  bool shared(uint64_t paddr, unsigned size) const;

  // One trace slot: begin before the model steps, load and store while it steps, end after it
  void begin(unsigned hart, const uint32_t insn, bool trap, bool has_value, uint64_t value);
  bool load(uint64_t paddr, unsigned size, uint64_t model_value, bool& use_trace);
  void store(uint64_t paddr, uint64_t value, unsigned size, uint64_t old_value);
  bool end(bool trapped);
  bool atomic_store() const { return op_.amo || op_.sc; }

  // Writes of an agent outside the core, such as the L2's second agent, in the order it makes
  // them. With them accepted the checker also judges the shared loads of a single hart.
  void accept_agent(bool enable) { agent_ = enable; }
  void agent_store(uint64_t paddr, uint64_t value, unsigned size, uint64_t old_value);

  // Set the final value of a byte, which is the last store in coherence order
  bool final_byte(uint64_t paddr, uint8_t value);

  const std::string& error() const { return error_; }
  std::string summary() const;

  // Counts for the summary and the cover points
  struct Counts {
    uint64_t loads = 0;
    uint64_t bytes_external = 0;
    uint64_t bytes_ambiguous = 0;
    uint64_t stale_reads = 0;
    uint64_t stores = 0;
    uint64_t atomics = 0;
    uint64_t fences = 0;
    uint64_t acquires = 0;
    uint64_t releases = 0;
    uint64_t edges = 0;
    uint64_t finals = 0;
    uint64_t fp_loads = 0;
  };
  const Counts& counts() const { return counts_; }

 private:
  static constexpr uint32_t kNone = 0xffffffffu;
  static constexpr unsigned kRead = 1;
  static constexpr unsigned kWrite = 2;

  struct Write {
    uint32_t node;
    uint32_t after;
    uint8_t hart;
    uint8_t value;
    uint32_t head;
    uint32_t position;
    uint32_t next;
    uint32_t tail;
  };

  struct Location {
    std::vector<uint32_t> writes;
    std::vector<uint32_t> frontier;
    std::vector<uint32_t> visible;
  };

  struct HartOrder {
    std::deque<std::pair<uint32_t, unsigned>> window;
    std::deque<std::pair<uint32_t, unsigned>> fences;
    std::deque<uint32_t> acquires;
    uint32_t last_rcsc = kNone;
    uint32_t last_lr = kNone;
    std::unordered_map<uint64_t, uint32_t> lr_source;
  };

  struct Op {
    unsigned hart = 0;
    bool trap = false;
    bool has_value = false;
    uint64_t value = 0;
    bool amo = false;
    bool lr = false;
    bool sc = false;
    bool aq = false;
    bool rl = false;
    bool fence = false;
    bool fp = false;
    bool nan_box = false;
    unsigned pred = 0;
    unsigned succ = 0;
    bool tso = false;
    unsigned extend = 0;
    bool extend_signed = false;
    uint32_t node = kNone;
    std::unordered_map<uint64_t, uint32_t> read_source;
  };

  uint32_t new_node();
  bool add_edge(uint32_t from, uint32_t to, std::vector<std::pair<uint32_t, uint32_t>>* undo);
  void remove_edges(std::vector<std::pair<uint32_t, uint32_t>>& undo);
  bool reaches(uint32_t from, uint32_t to);
  bool co_edge(uint32_t before, uint32_t after, std::vector<std::pair<uint32_t, uint32_t>>* undo);
  Location& location(uint64_t paddr, uint8_t initial);
  uint32_t op_node(unsigned kind);
  bool try_source(Location& place, uint32_t source, bool keep);
  std::string describe_write(uint32_t id) const;
  bool fail(const std::string& text);

  unsigned num_harts_ = 0;
  bool agent_ = false;
  std::vector<std::pair<uint64_t, uint64_t>> regions_;
  std::vector<std::vector<uint32_t>> out_;
  std::unordered_set<uint64_t> edge_set_;
  std::vector<uint32_t> stamp_;
  uint32_t stamp_now_ = 0;
  std::vector<Write> writes_;
  std::unordered_map<uint64_t, Location> locations_;
  std::vector<HartOrder> harts_;
  Op op_;
  std::string error_;
  Counts counts_;
};

}  // namespace jc
