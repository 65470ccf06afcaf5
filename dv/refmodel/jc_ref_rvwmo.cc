// RVWMO checker of shared memory
#include "jc_ref_rvwmo.h"

#include <cinttypes>
#include <cstdio>

namespace jc {

namespace {

constexpr uint8_t kInitialHart = 0xff;
constexpr uint8_t kAgent = 0xfe;
constexpr unsigned kWindow = 64;
constexpr unsigned kPendingFences = 8;
constexpr uint64_t kSearchBudget = 4000000;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%" PRIx64, value);
  return text;
}

}  // namespace

void MemoryOrderChecker::configure(unsigned num_harts) {
  num_harts_ = num_harts;
  agent_ = false;
  out_.clear();
  edge_set_.clear();
  stamp_.clear();
  writes_.clear();
  locations_.clear();
  harts_.assign(num_harts, HartOrder());
  op_ = Op();
  error_.clear();
  counts_ = Counts();
}

void MemoryOrderChecker::add_region(uint64_t lo, uint64_t hi) {
  if (hi <= lo) return;
  for (const auto& region : regions_) {
    if (region.first == lo && region.second == hi) return;
  }
  regions_.emplace_back(lo, hi);
}

bool MemoryOrderChecker::shared(uint64_t paddr, unsigned size) const {
  for (const auto& region : regions_) {
    if (paddr < region.second && paddr + size > region.first) return true;
  }
  return false;
}

uint32_t MemoryOrderChecker::new_node() {
  out_.emplace_back();
  stamp_.push_back(0);
  return static_cast<uint32_t>(out_.size() - 1);
}

// Depth-first search over the edges, within a budget of visits
bool MemoryOrderChecker::reaches(uint32_t from, uint32_t to) {
  if (from == to) return true;
  if (++stamp_now_ == 0) {
    std::fill(stamp_.begin(), stamp_.end(), 0);
    stamp_now_ = 1;
  }
  std::vector<uint32_t> stack{from};
  stamp_[from] = stamp_now_;
  uint64_t visits = 0;
  while (!stack.empty()) {
    const uint32_t node = stack.back();
    stack.pop_back();
    if (++visits > kSearchBudget) {
      error_ = "RVWMO checker: search budget exhausted, so this load cannot be judged";
      return true;
    }
    for (uint32_t next : out_[node]) {
      if (next == to) return true;
      if (stamp_[next] != stamp_now_) {
        stamp_[next] = stamp_now_;
        stack.push_back(next);
      }
    }
  }
  return false;
}

// Adds an edge unless it closes a cycle
bool MemoryOrderChecker::add_edge(uint32_t from, uint32_t to, std::vector<std::pair<uint32_t, uint32_t>>* undo) {
  if (from == to) return false;
  const uint64_t key = (static_cast<uint64_t>(from) << 32) | to;
  if (edge_set_.count(key) != 0) return true;
  if (reaches(to, from)) return false;
  out_[from].push_back(to);
  edge_set_.insert(key);
  counts_.edges++;
  if (undo != nullptr) undo->emplace_back(from, to);
  return true;
}

void MemoryOrderChecker::remove_edges(std::vector<std::pair<uint32_t, uint32_t>>& undo) {
  for (auto it = undo.rbegin(); it != undo.rend(); ++it) {
    out_[it->first].pop_back();
    edge_set_.erase((static_cast<uint64_t>(it->first) << 32) | it->second);
    counts_.edges--;
  }
  undo.clear();
}

// Coherence between two stores of one byte. A chain of atomic stores is one block, so an
// edge into it goes to its first store and an edge out of it leaves from its last.
bool MemoryOrderChecker::co_edge(uint32_t before, uint32_t after, std::vector<std::pair<uint32_t, uint32_t>>* undo) {
  if (before == after) return true;
  const Write& first = writes_[before];
  const Write& second = writes_[after];
  if (first.head == second.head) return first.position < second.position;
  return add_edge(writes_[writes_[first.head].tail].after, writes_[second.head].node, undo);
}

// The byte's location, created at its first access with the initial value as its first write
MemoryOrderChecker::Location& MemoryOrderChecker::location(uint64_t paddr, uint8_t initial) {
  Location& place = locations_[paddr];
  if (place.writes.empty()) {
    const uint32_t id = static_cast<uint32_t>(writes_.size());
    writes_.push_back(Write{new_node(), new_node(), kInitialHart, initial, id, 0, kNone, id});
    add_edge(writes_[id].node, writes_[id].after, nullptr);
    place.writes.push_back(id);
    place.frontier.assign(num_harts_, id);
    place.visible.assign(num_harts_, id);
  }
  return place;
}

// The node of the slot's access, with its preserved program order
uint32_t MemoryOrderChecker::op_node(unsigned kind) {
  if (op_.node != kNone) return op_.node;
  HartOrder& order = harts_[op_.hart];
  const uint32_t node = new_node();
  op_.node = node;

  // Fences and acquires before it, everything before a release, RCsc pairs, LR before SC
  for (const auto& fence : order.fences) {
    if ((fence.second & kind) != 0) add_edge(fence.first, node, nullptr);
  }
  for (uint32_t acquire : order.acquires) add_edge(acquire, node, nullptr);
  if (op_.rl) {
    counts_.releases++;
    for (const auto& earlier : order.window) add_edge(earlier.first, node, nullptr);
  }
  const bool rcsc = (op_.amo || op_.lr || op_.sc) && (op_.aq || op_.rl);
  if (rcsc && order.last_rcsc != kNone) add_edge(order.last_rcsc, node, nullptr);
  if (op_.sc && order.last_lr != kNone) add_edge(order.last_lr, node, nullptr);

  order.window.emplace_back(node, kind);
  if (order.window.size() > kWindow) order.window.pop_front();
  if (op_.aq && (op_.amo || op_.lr || op_.sc)) {
    counts_.acquires++;
    order.acquires.push_back(node);
    if (order.acquires.size() > kPendingFences) order.acquires.pop_front();
  }
  if (rcsc) order.last_rcsc = node;
  if (op_.lr) order.last_lr = node;
  return node;
}

std::string MemoryOrderChecker::describe_write(uint32_t id) const {
  const Write& write = writes_[id];
  char text[96];
  if (write.hart == kInitialHart) {
    std::snprintf(text, sizeof(text), "the initial value 0x%02x", write.value);
  } else if (write.hart == kAgent) {
    std::snprintf(text, sizeof(text), "the agent's write of 0x%02x", write.value);
  } else {
    std::snprintf(text, sizeof(text), "the store of 0x%02x by hart %u", write.value, write.hart);
  }
  return text;
}

bool MemoryOrderChecker::fail(const std::string& text) {
  if (error_.empty()) error_ = text;
  return false;
}

void MemoryOrderChecker::begin(unsigned hart, const uint32_t insn, bool trap, bool has_value, uint64_t value) {
  op_ = Op();
  op_.hart = hart;
  op_.trap = trap;
  op_.has_value = has_value && !trap;
  op_.value = value;
  error_.clear();
  if ((insn & 3) != 3) {
    const unsigned quadrant = insn & 3;
    const unsigned f3 = (insn >> 13) & 7;
    if ((quadrant == 0 || quadrant == 2) && f3 == 2) {
      op_.extend = 4;
      op_.extend_signed = true;
    }
    // C.FLD and C.FLDSP read 8 bytes into an FP register
    op_.fp = (quadrant == 0 || quadrant == 2) && f3 == 1;
    return;
  }
  const unsigned opcode = insn & 0x7f;
  const unsigned f3 = (insn >> 12) & 7;
  if (opcode == 0x03) {
    static const unsigned sizes[8] = {1, 2, 4, 8, 1, 2, 4, 8};
    op_.extend = sizes[f3];
    op_.extend_signed = f3 < 3;
  } else if (opcode == 0x07 && (f3 == 2 || f3 == 3)) {
    // FLW reads 4 bytes and NaN-boxes them, FLD reads 8
    op_.fp = true;
    op_.extend = f3 == 2 ? 4 : 8;
    op_.nan_box = f3 == 2;
  } else if (opcode == 0x2f) {
    const unsigned f5 = insn >> 27;
    op_.lr = f5 == 0x02;
    op_.sc = f5 == 0x03;
    op_.amo = !op_.lr && !op_.sc;
    op_.aq = (insn >> 26) & 1;
    op_.rl = (insn >> 25) & 1;
    if (f3 == 2) {
      op_.extend = 4;
      op_.extend_signed = true;
    }
  } else if (opcode == 0x0f && f3 == 0) {
    const unsigned pred = (insn >> 24) & 0xf;
    const unsigned succ = (insn >> 20) & 0xf;
    op_.fence = true;
    op_.pred = ((pred & 2) ? kRead : 0) | ((pred & 1) ? kWrite : 0);
    op_.succ = ((succ & 2) ? kRead : 0) | ((succ & 1) ? kWrite : 0);
    op_.tso = (insn >> 28) == 8;
  }
}

// Chooses the store that the byte read: the edges for that source must close no cycle
bool MemoryOrderChecker::try_source(Location& place, uint32_t source, bool keep) {
  std::vector<std::pair<uint32_t, uint32_t>> undo;
  const unsigned hart = op_.hart;
  const Write& write = writes_[source];
  bool ok = true;

  // The hart's last seen store comes first in coherence (CoRR, CoWR)
  const uint32_t frontier = place.frontier[hart];
  if (frontier != source) ok = co_edge(frontier, source, &undo);

  // Reads-from another hart, and from-read to the stores after the source
  if (ok && write.hart != hart && write.hart != kInitialHart) ok = add_edge(write.node, op_.node, &undo);
  if (ok && !op_.amo) ok = add_edge(op_.node, write.after, &undo);

  // An atomic read may not take a store whose successor is already another atomic store
  if (ok && (op_.amo || op_.sc) && write.next != kNone) ok = false;
  if (!ok || !keep) remove_edges(undo);
  return ok;
}

bool MemoryOrderChecker::load(uint64_t paddr, unsigned size, uint64_t model_value, bool& use_trace) {
  use_trace = false;
  counts_.loads++;
  const unsigned kind = op_.amo ? (kRead | kWrite) : kRead;
  op_node(kind);
  if (!op_.has_value) {
    if (op_.amo) return fail("RVWMO checker: an AMO to shared data with rd x0 shows no loaded value to judge");
    return true;
  }
  if (op_.fp) counts_.fp_loads++;

  for (unsigned i = 0; i < size; i++) {
    const uint64_t addr = paddr + i;
    const uint8_t value = static_cast<uint8_t>(op_.value >> (8 * i));
    // A byte's initial value is the model's
    Location& place = location(addr, static_cast<uint8_t>(model_value >> (8 * i)));

    // Try the stores of this value, newest first, until the choice is known to be unique
    uint32_t chosen = kNone;
    unsigned passing = 0;
    const uint32_t frontier = place.frontier[op_.hart];
    for (auto it = place.writes.rbegin(); it != place.writes.rend() && passing < 2; ++it) {
      if (writes_[*it].value != value) continue;

      // An agent write older than the agent write the hart has seen comes before it in
      // coherence, so it cannot be the source. Skip it without the search.
      if (writes_[*it].hart == kAgent && writes_[frontier].hart == kAgent && *it < frontier) continue;
      if (try_source(place, *it, false)) {
        if (passing == 0) chosen = *it;
        passing++;
      }
      if (!error_.empty()) return false;
    }
    if (passing == 0) {
      std::string text = "RVWMO checker: hart " + std::to_string(op_.hart) + " read 0x" +
                         hex(value).substr(2) + " from byte " + hex(addr) + ", which no store RVWMO allows wrote (";
      text += "last seen by the hart: " + describe_write(place.frontier[op_.hart]);
      text += ", last committed: " + describe_write(place.writes.back()) + ")";
      return fail(text);
    }
    if (passing > 1) {
      counts_.bytes_ambiguous++;
      op_.read_source[addr] = kNone;
      continue;
    }
    try_source(place, chosen, true);
    const Write& write = writes_[chosen];
    if (write.hart != op_.hart && write.hart != kInitialHart) counts_.bytes_external++;
    if (chosen != place.writes.back()) counts_.stale_reads++;
    place.frontier[op_.hart] = chosen;
    if (write.hart != op_.hart) place.visible[op_.hart] = chosen;
    op_.read_source[addr] = chosen;
  }
  if (op_.lr) {
    HartOrder& order = harts_[op_.hart];
    order.lr_source.clear();
    for (const auto& entry : op_.read_source) order.lr_source[entry.first] = entry.second;
  }
  use_trace = true;
  return true;
}

void MemoryOrderChecker::store(uint64_t paddr, uint64_t value, unsigned size, uint64_t old_value) {
  counts_.stores++;
  const unsigned hart = op_.hart;
  const uint32_t node = op_node(op_.amo ? (kRead | kWrite) : kWrite);
  HartOrder& order = harts_[hart];
  const bool atomic = op_.amo || op_.sc;
  if (atomic) counts_.atomics++;
  for (unsigned i = 0; i < size; i++) {
    const uint64_t addr = paddr + i;
    Location& place = location(addr, static_cast<uint8_t>(old_value >> (8 * i)));
    const uint32_t id = static_cast<uint32_t>(writes_.size());
    writes_.push_back(Write{node, new_node(), static_cast<uint8_t>(hart), static_cast<uint8_t>(value >> (8 * i)), id, 0,
                            kNone, id});
    add_edge(node, writes_[id].after, nullptr);

    // An AMO or a successful SC follows the store it read at once
    uint32_t source = kNone;
    if (op_.amo) {
      auto it = op_.read_source.find(addr);
      if (it != op_.read_source.end()) source = it->second;
    } else if (op_.sc) {
      auto it = order.lr_source.find(addr);
      if (it != order.lr_source.end() && it->second == place.frontier[hart]) source = it->second;
    }
    if (source != kNone) {
      Write& before = writes_[source];
      if (before.next != kNone) {
        fail("RVWMO checker: hart " + std::to_string(hart) + " " + (op_.amo ? "AMO" : "SC") + " at byte " + hex(addr) +
             " read " + describe_write(source) + ", which another atomic store already follows");
        place.writes.push_back(id);
        continue;
      }
      const uint32_t head = before.head;
      if (!add_edge(before.after, node, nullptr)) {
        fail("RVWMO checker: hart " + std::to_string(hart) + " atomic store at byte " + hex(addr) +
             " cannot follow its source at once without a cycle");
      }
      writes_[id].head = head;
      writes_[id].position = before.position + 1;
      before.next = id;
      writes_[head].tail = id;
    }

    // Stores the hart has seen, and stores any hart read from the L1D, come first
    for (unsigned other = 0; other < num_harts_; other++) {
      const uint32_t seen = other == hart ? place.frontier[other] : place.visible[other];
      if (!co_edge(seen, id, nullptr)) {
        fail("RVWMO checker: hart " + std::to_string(hart) + " store at byte " + hex(addr) +
             " must follow " + describe_write(seen) + " in coherence, and a cycle forbids it");
      }
    }
    place.writes.push_back(id);
    place.frontier[hart] = id;
    if (atomic) place.visible[hart] = id;
  }
  if (op_.sc) order.lr_source.clear();
}

// An agent's write follows its earlier writes and the initial value in coherence. Its order
// against the harts' stores is left open, as only the loads that read it can settle it.
void MemoryOrderChecker::agent_store(uint64_t paddr, uint64_t value, unsigned size, uint64_t old_value) {
  for (unsigned i = 0; i < size; i++) {
    const uint64_t addr = paddr + i;
    Location& place = location(addr, static_cast<uint8_t>(old_value >> (8 * i)));
    const uint32_t id = static_cast<uint32_t>(writes_.size());
    writes_.push_back(Write{new_node(), new_node(), kAgent, static_cast<uint8_t>(value >> (8 * i)), id, 0, kNone, id});
    add_edge(writes_[id].node, writes_[id].after, nullptr);
    uint32_t before = place.writes.front();
    for (uint32_t earlier : place.writes) {
      if (writes_[earlier].hart == kAgent) before = earlier;
    }
    if (!co_edge(before, id, nullptr)) {
      fail("RVWMO checker: the agent's write at byte " + hex(addr) + " cannot follow its earlier write");
    }
    place.writes.push_back(id);
  }
}

bool MemoryOrderChecker::end(bool trapped) {
  if (!error_.empty()) return false;
  if (trapped) return true;

  // A single taken from the trace must be NaN-boxed
  if (op_.has_value && op_.node != kNone && op_.nan_box && !op_.read_source.empty()) {
    const uint64_t expected = op_.value | 0xffffffff00000000ull;
    if (expected != op_.value) {
      return fail("RVWMO checker: FLW value " + hex(op_.value) + " is not NaN-boxed, expected " + hex(expected));
    }
    return true;
  }

  // A value taken from the trace must be a proper extension of the bytes read
  if (op_.has_value && op_.node != kNone && op_.extend != 0 && op_.extend < 8 && !op_.read_source.empty()) {
    const unsigned bits = 8 * op_.extend;
    const uint64_t low = op_.value & ((1ull << bits) - 1);
    const bool negative = op_.extend_signed && ((low >> (bits - 1)) & 1);
    const uint64_t expected = negative ? (low | ~((1ull << bits) - 1)) : low;
    if (expected != op_.value) {
      return fail("RVWMO checker: load value " + hex(op_.value) + " is no " + (op_.extend_signed ? "sign" : "zero") +
                  " extension of its " + std::to_string(op_.extend) + " bytes, expected " + hex(expected));
    }
  }

  // A fence orders the earlier accesses of its predecessor set before the later ones of its successor set
  if (op_.fence && enabled()) {
    HartOrder& order = harts_[op_.hart];
    counts_.fences++;
    std::vector<std::pair<unsigned, unsigned>> parts;
    if (op_.tso) {
      parts.emplace_back(kRead, kRead | kWrite);
      parts.emplace_back(kWrite, kWrite);
    } else if (op_.pred != 0 && op_.succ != 0) {
      parts.emplace_back(op_.pred, op_.succ);
    }
    for (const auto& part : parts) {
      const uint32_t fence = new_node();
      for (const auto& earlier : order.window) {
        if ((earlier.second & part.first) != 0) add_edge(earlier.first, fence, nullptr);
      }
      order.fences.emplace_back(fence, part.second);
      if (order.fences.size() > kPendingFences) order.fences.pop_front();
    }
  }
  return true;
}

// The final value of a byte names the store last in coherence
bool MemoryOrderChecker::final_byte(uint64_t paddr, uint8_t value) {
  error_.clear();
  auto found = locations_.find(paddr);
  if (found == locations_.end()) return true;
  Location& place = found->second;
  uint32_t chosen = kNone;
  unsigned matches = 0;
  for (uint32_t id : place.writes) {
    if (writes_[id].value == value && writes_[id].hart != kInitialHart) {
      chosen = id;
      matches++;
    }
  }
  if (matches == 0) {
    if (place.writes.size() > 1) {
      return fail("RVWMO checker: byte " + hex(paddr) + " ends with 0x" + hex(value).substr(2) +
                  ", which no store wrote");
    }
    return true;
  }
  if (matches > 1) return true;
  counts_.finals++;

  // The last store of each hart comes before the final one, unless it is that one
  std::vector<uint32_t> last(num_harts_, kNone);
  for (uint32_t id : place.writes) {
    if (writes_[id].hart < num_harts_) last[writes_[id].hart] = id;
  }
  for (uint32_t id : last) {
    if (id == kNone || id == chosen) continue;
    if (!co_edge(id, chosen, nullptr)) {
      return fail("RVWMO checker: byte " + hex(paddr) + " ends with " + describe_write(chosen) + ", but " +
                  describe_write(id) + " is known to follow it in coherence");
    }
  }
  return true;
}

std::string MemoryOrderChecker::summary() const {
  char text[480];
  std::snprintf(text, sizeof(text),
                "rvwmo: %" PRIu64 " loads and %" PRIu64 " stores of shared data judged, %" PRIu64
                " bytes read from the other hart, %" PRIu64 " bytes read from an older store than the last committed, %" PRIu64
                " bytes of ambiguous source, %" PRIu64 " atomic stores, %" PRIu64 " fences, %" PRIu64
                " acquires, %" PRIu64 " releases, %" PRIu64 " final bytes, %" PRIu64 " order edges, %" PRIu64
                " FP loads",
                counts_.loads, counts_.stores, counts_.bytes_external, counts_.stale_reads, counts_.bytes_ambiguous,
                counts_.atomics, counts_.fences, counts_.acquires, counts_.releases, counts_.finals, counts_.edges,
                counts_.fp_loads);
  return text;
}

}  // namespace jc
