// Reference hart translation and PMP
#include "jc_ref_hart.h"
#include "jc_ref_system.h"

namespace jc {

namespace {

// satp fields
constexpr unsigned kSatpModeShift = 60;
constexpr uint64_t kSatpModeSv39 = 8;
constexpr uint64_t kSatpPpnMask = (1ull << 44) - 1;

// Sv39 PTE fields
constexpr uint64_t kPteV = 1ull << 0;
constexpr uint64_t kPteR = 1ull << 1;
constexpr uint64_t kPteW = 1ull << 2;
constexpr uint64_t kPteX = 1ull << 3;
constexpr uint64_t kPteU = 1ull << 4;
constexpr uint64_t kPteA = 1ull << 6;
constexpr uint64_t kPteD = 1ull << 7;
constexpr unsigned kPtePpnShift = 10;
constexpr uint64_t kPtePpnMask = (1ull << 44) - 1;
constexpr uint64_t kPteReserved = ~0ull << 54;
constexpr unsigned kPageShift = 12;
constexpr unsigned kLevels = 3;
constexpr unsigned kVpnBits = 9;
constexpr unsigned kPteBytes = 8;

// PMP configuration fields
constexpr uint8_t kPmpR = 1 << 0;
constexpr uint8_t kPmpW = 1 << 1;
constexpr uint8_t kPmpX = 1 << 2;
constexpr unsigned kPmpModeShift = 3;
constexpr uint8_t kPmpMode = 3 << kPmpModeShift;
constexpr uint8_t kPmpL = 1 << 7;
constexpr uint8_t kPmpWritable = kPmpR | kPmpW | kPmpX | kPmpMode | kPmpL;
constexpr unsigned kPmpTor = 1;
constexpr unsigned kPmpNa4 = 2;
constexpr unsigned kPmpNapot = 3;
constexpr unsigned kPmpShift = 2;

// pmpaddr holds physical address bits 39:2
constexpr uint64_t kPmpaddrMask = (1ull << (kPhysicalAddressBits - kPmpShift)) - 1;

unsigned page_fault(Access access) {
  switch (access) {
    case Access::kFetch:
      return kCauseFetchPageFault;
    case Access::kLoad:
      return kCauseLoadPageFault;
    default:
      return kCauseStorePageFault;
  }
}

unsigned access_fault(Access access) {
  switch (access) {
    case Access::kFetch:
      return kCauseFetchAccess;
    case Access::kLoad:
      return kCauseLoadAccess;
    default:
      return kCauseStoreAccess;
  }
}

unsigned pmp_mode(uint8_t cfg) { return (cfg & kPmpMode) >> kPmpModeShift; }

}  // namespace

unsigned Hart::data_priv() const {
  if (priv_ == kPrivM && (mstatus_ & kStatusMprv) != 0) return (mstatus_ >> kStatusMppShift) & 3;
  return priv_;
}

bool Hart::data_translated() const {
  return (satp_ >> kSatpModeShift) == kSatpModeSv39 && data_priv() != kPrivM;
}

uint64_t Hart::translate(uint64_t vaddr, unsigned size, Access access, unsigned priv) const {
  const bool sv39 = (satp_ >> kSatpModeShift) == kSatpModeSv39;
  uint64_t paddr = vaddr;
  if (sv39 && priv != kPrivM) paddr = walk_sv39(vaddr, access, priv);
  check_physical(paddr, vaddr, size, access, priv);
  return paddr;
}

uint64_t Hart::walk_sv39(uint64_t vaddr, Access access, unsigned priv) const {
  // Bits 63:39 must all equal bit 38
  const int64_t extended = static_cast<int64_t>(vaddr << 25) >> 25;
  if (static_cast<uint64_t>(extended) != vaddr) throw TrapSignal{page_fault(access), vaddr};

  uint64_t table = (satp_ & kSatpPpnMask) << kPageShift;
  for (int level = kLevels - 1; level >= 0; level--) {
    const uint64_t vpn = (vaddr >> (kPageShift + kVpnBits * level)) & ((1u << kVpnBits) - 1);
    const uint64_t pte_addr = table + vpn * kPteBytes;

    // Read the PTE as a supervisor load, which I/O and PMP can refuse
    if (is_io(pte_addr) || outside_physical(pte_addr) || !pmp_allows(pte_addr, kPteBytes, Access::kLoad, kPrivS)) {
      throw TrapSignal{access_fault(access), vaddr};
    }
    walk_reads.push_back({access, vaddr, pte_addr});
    const uint64_t pte = system_->memory.read(pte_addr, kPteBytes);
    const uint64_t ppn = (pte >> kPtePpnShift) & kPtePpnMask;

    if ((pte & kPteV) == 0 || (pte & kPteReserved) != 0 || ((pte & kPteW) != 0 && (pte & kPteR) == 0)) {
      throw TrapSignal{page_fault(access), vaddr};
    }

    // Descend through a pointer, whose D, A and U bits are reserved
    if ((pte & (kPteR | kPteX)) == 0) {
      if (level == 0 || (pte & (kPteD | kPteA | kPteU)) != 0) throw TrapSignal{page_fault(access), vaddr};
      table = ppn << kPageShift;
      continue;
    }

    // Check the leaf's permissions for the privilege of the access
    const bool user_page = (pte & kPteU) != 0;
    bool allowed = false;
    switch (access) {
      case Access::kFetch:
        allowed = (pte & kPteX) != 0 && (priv == kPrivU ? user_page : !user_page);
        break;
      case Access::kLoad:
        allowed = ((pte & kPteR) != 0 || ((mstatus_ & kStatusMxr) != 0 && (pte & kPteX) != 0));
        break;
      default:
        allowed = (pte & kPteW) != 0;
        break;
    }
    if (access != Access::kFetch) {
      const bool sum = (mstatus_ & kStatusSum) != 0;
      allowed = allowed && (priv == kPrivU ? user_page : (!user_page || sum));
    }
    if (!allowed) throw TrapSignal{page_fault(access), vaddr};

    // A superpage's PPN must be aligned to its size
    const unsigned low_bits = kVpnBits * level;
    if ((ppn & ((1ull << low_bits) - 1)) != 0) throw TrapSignal{page_fault(access), vaddr};

    // Svade: the core never sets A or D
    if ((pte & kPteA) == 0 || (access == Access::kStore && (pte & kPteD) == 0)) {
      throw TrapSignal{page_fault(access), vaddr};
    }

    const uint64_t offset_mask = (1ull << (kPageShift + low_bits)) - 1;
    return ((ppn << kPageShift) & ~offset_mask) | (vaddr & offset_mask);
  }
  throw TrapSignal{page_fault(access), vaddr};
}

void Hart::check_physical(uint64_t paddr, uint64_t vaddr, unsigned size, Access access, unsigned priv) const {
  // I/O is not executable
  if (outside_physical(paddr) || (access == Access::kFetch && is_io(paddr))) {
    throw TrapSignal{access_fault(access), vaddr};
  }
  if (!pmp_allows(paddr, size, access, priv)) throw TrapSignal{access_fault(access), vaddr};
}

bool Hart::pmp_allows(uint64_t paddr, unsigned size, Access access, unsigned priv) const {
  for (unsigned entry = 0; entry < kPmpEntries; entry++) {
    const uint8_t cfg = pmpcfg_[entry];
    uint64_t lo = 0;
    uint64_t hi = 0;
    switch (pmp_mode(cfg)) {
      case kPmpTor:
        lo = entry == 0 ? 0 : pmpaddr_[entry - 1] << kPmpShift;
        hi = pmpaddr_[entry] << kPmpShift;
        break;
      case kPmpNa4:
        lo = pmpaddr_[entry] << kPmpShift;
        hi = lo + 4;
        break;
      case kPmpNapot: {
        const uint64_t ones = pmpaddr_[entry] ^ (pmpaddr_[entry] + 1);
        lo = (pmpaddr_[entry] & ~ones) << kPmpShift;
        hi = lo + ((ones + 1) << kPmpShift);
        break;
      }
      default:
        continue;
    }

    // The lowest entry that matches any byte decides, and must match every byte
    const uint64_t first = paddr;
    const uint64_t last = paddr + size - 1;
    const bool first_in = first >= lo && first < hi;
    const bool last_in = last >= lo && last < hi;
    if (!first_in && !last_in) continue;
    if (!first_in || !last_in) return false;
    if (priv == kPrivM && (cfg & kPmpL) == 0) return true;
    switch (access) {
      case Access::kFetch:
        return (cfg & kPmpX) != 0;
      case Access::kLoad:
        return (cfg & kPmpR) != 0;
      default:
        return (cfg & kPmpW) != 0;
    }
  }
  return priv == kPrivM;
}

uint64_t Hart::pmpcfg_read(unsigned number) const {
  const unsigned base = (number - kCsrPmpcfg0) * 4;
  uint64_t value = 0;
  for (unsigned i = 0; i < 8 && base + i < kPmpEntries; i++) value |= static_cast<uint64_t>(pmpcfg_[base + i]) << (8 * i);
  return value;
}

void Hart::pmpcfg_write(unsigned number, uint64_t value) {
  const unsigned base = (number - kCsrPmpcfg0) * 4;
  for (unsigned i = 0; i < 8 && base + i < kPmpEntries; i++) {
    if ((pmpcfg_[base + i] & kPmpL) != 0) continue;

    // W without R is reserved and reads as neither
    uint8_t cfg = static_cast<uint8_t>(value >> (8 * i)) & kPmpWritable;
    if ((cfg & kPmpR) == 0) cfg &= static_cast<uint8_t>(~kPmpW);
    pmpcfg_[base + i] = cfg;
  }
}

bool Hart::pmp_locked_address(unsigned entry) const {
  if ((pmpcfg_[entry] & kPmpL) != 0) return true;
  if (entry + 1 < kPmpEntries) {
    const uint8_t above = pmpcfg_[entry + 1];
    if ((above & kPmpL) != 0 && pmp_mode(above) == kPmpTor) return true;
  }
  return false;
}

void Hart::pmpaddr_write(unsigned entry, uint64_t value) {
  if (entry >= kPmpEntries || pmp_locked_address(entry)) return;
  pmpaddr_[entry] = value & kPmpaddrMask;
}

}  // namespace jc
