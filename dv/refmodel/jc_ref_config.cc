// Reference model configuration and names
#include <cctype>

#include "jc_ref_hart.h"

namespace jc {

uint64_t IsaConfig::misa() const {
  auto letter = [](char c) { return 1ull << (c - 'a'); };
  uint64_t value = (2ull << 62) | letter('i');
  if (ext_a) value |= letter('a');
  if (ext_c) value |= letter('c');
  if (ext_d) value |= letter('d');
  if (ext_f) value |= letter('f');
  if (ext_m) value |= letter('m');
  if (has_s) value |= letter('s');
  if (has_u) value |= letter('u');
  return value;
}

bool parse_isa(const std::string& isa, const std::string& priv, IsaConfig& config, std::string& error) {
  std::string text;
  for (char c : isa) text += static_cast<char>(std::tolower(static_cast<unsigned char>(c)));
  if (text.compare(0, 5, "rv64i") != 0 && text.compare(0, 5, "rv64g") != 0) {
    error = "ISA string must start with rv64i or rv64g: " + isa;
    return false;
  }
  config = IsaConfig();
  config.ext_a = config.ext_c = config.ext_d = config.ext_f = config.ext_m = false;

  // Single-letter extensions, then multi-letter ones after an underscore
  size_t position = 4;
  for (; position < text.size() && text[position] != '_'; position++) {
    switch (text[position]) {
      case 'i':
        break;
      case 'g':
        config.ext_m = config.ext_a = config.ext_f = config.ext_d = true;
        break;
      case 'm':
        config.ext_m = true;
        break;
      case 'a':
        config.ext_a = true;
        break;
      case 'f':
        config.ext_f = true;
        break;
      case 'd':
        config.ext_d = true;
        break;
      case 'c':
        config.ext_c = true;
        break;
      default:
        error = std::string("extension ") + text[position] + " is not known to the reference model";
        return false;
    }
  }
  while (position < text.size()) {
    const size_t next = text.find('_', position + 1);
    const std::string name = text.substr(position + 1, next == std::string::npos ? std::string::npos : next - position - 1);
    if (!name.empty() && name != "zicsr" && name != "zifencei" && name != "zicntr") {
      error = "extension " + name + " is not known to the reference model";
      return false;
    }
    position = next == std::string::npos ? text.size() : next;
  }
  if (config.ext_d && !config.ext_f) {
    error = "D needs F";
    return false;
  }

  // Privilege modes
  config.has_s = priv.find('s') != std::string::npos;
  config.has_u = priv.find('u') != std::string::npos;
  if (priv.find('m') == std::string::npos || (config.has_s && !config.has_u)) {
    error = "privilege modes must be m, mu or msu: " + priv;
    return false;
  }
  return true;
}

const char* exception_name(unsigned cause) {
  switch (cause) {
    case kCauseFetchMisaligned:
      return "trap_instruction_address_misaligned";
    case kCauseFetchAccess:
      return "trap_instruction_access_fault";
    case kCauseIllegal:
      return "trap_illegal_instruction";
    case kCauseBreakpoint:
      return "trap_breakpoint";
    case kCauseLoadMisaligned:
      return "trap_load_address_misaligned";
    case kCauseLoadAccess:
      return "trap_load_access_fault";
    case kCauseStoreMisaligned:
      return "trap_store_address_misaligned";
    case kCauseStoreAccess:
      return "trap_store_access_fault";
    case kCauseEcallU:
      return "trap_user_ecall";
    case kCauseEcallS:
      return "trap_supervisor_ecall";
    case kCauseEcallM:
      return "trap_machine_ecall";
    case kCauseFetchPageFault:
      return "trap_instruction_page_fault";
    case kCauseLoadPageFault:
      return "trap_load_page_fault";
    case kCauseStorePageFault:
      return "trap_store_page_fault";
    default:
      return "trap_unknown";
  }
}

const char* csr_name(unsigned number) {
  switch (number) {
    case kCsrFflags:
      return "fflags";
    case kCsrFrm:
      return "frm";
    case kCsrFcsr:
      return "fcsr";
    case kCsrMstatus:
      return "mstatus";
    case kCsrMisa:
      return "misa";
    case kCsrMedeleg:
      return "medeleg";
    case kCsrMideleg:
      return "mideleg";
    case kCsrMie:
      return "mie";
    case kCsrMtvec:
      return "mtvec";
    case kCsrMcounteren:
      return "mcounteren";
    case kCsrMscratch:
      return "mscratch";
    case kCsrMepc:
      return "mepc";
    case kCsrMcause:
      return "mcause";
    case kCsrMtval:
      return "mtval";
    case kCsrMip:
      return "mip";
    case kCsrMcycle:
      return "mcycle";
    case kCsrMinstret:
      return "minstret";
    case kCsrMcountinhibit:
      return "mcountinhibit";
    case kCsrMenvcfg:
      return "menvcfg";
    case kCsrSstatus:
      return "sstatus";
    case kCsrSie:
      return "sie";
    case kCsrStvec:
      return "stvec";
    case kCsrScounteren:
      return "scounteren";
    case kCsrSenvcfg:
      return "senvcfg";
    case kCsrSscratch:
      return "sscratch";
    case kCsrSepc:
      return "sepc";
    case kCsrScause:
      return "scause";
    case kCsrStval:
      return "stval";
    case kCsrSip:
      return "sip";
    case kCsrSatp:
      return "satp";
    default:
      break;
  }
  if (number >= kCsrPmpcfg0 && number <= kCsrPmpcfg15) return "pmpcfg";
  if (number >= kCsrPmpaddr0 && number <= kCsrPmpaddr63) return "pmpaddr";
  if (number >= kCsrMhpmcounter3 && number <= kCsrMhpmcounter31) return "mhpmcounter";
  if (number >= kCsrMhpmevent3 && number <= kCsrMhpmevent31) return "mhpmevent";
  return "csr";
}

}  // namespace jc
