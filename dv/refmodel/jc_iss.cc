// Standalone reference model runner
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "jc_elf.h"
#include "jc_ref_hart.h"
#include "jc_ref_log.h"
#include "jc_ref_system.h"

namespace {

constexpr uint32_t kWfi = 0x10500073;
constexpr unsigned kTrapLoopLimit = 64;

void usage() {
  std::fprintf(stderr,
               "usage: jc_iss [--isa=rv64imac] [--priv=msu] [--hartid=N] [--irq-levels=MASK] [--max-insns=N]\n"
               "              [--log=FILE] ELF\n");
}

bool option(const char* arg, const char* name, std::string& value) {
  const size_t length = std::strlen(name);
  if (std::strncmp(arg, name, length) != 0 || arg[length] != '=') return false;
  value = arg + length + 1;
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  std::string isa = "rv64imac";
  std::string priv = "msu";
  std::string log_path;
  std::string elf_path;
  uint64_t hart_id = 0;
  uint64_t irq_levels = 0;
  uint64_t max_insns = 20000000;
  for (int i = 1; i < argc; i++) {
    std::string value;
    if (option(argv[i], "--isa", value)) {
      isa = value;
    } else if (option(argv[i], "--priv", value)) {
      priv = value;
    } else if (option(argv[i], "--hartid", value)) {
      hart_id = std::strtoull(value.c_str(), nullptr, 0);
    } else if (option(argv[i], "--irq-levels", value)) {
      irq_levels = std::strtoull(value.c_str(), nullptr, 0);
    } else if (option(argv[i], "--max-insns", value)) {
      max_insns = std::strtoull(value.c_str(), nullptr, 0);
    } else if (option(argv[i], "--log", value)) {
      log_path = value;
    } else if (argv[i][0] == '-' || !elf_path.empty()) {
      usage();
      return 2;
    } else {
      elf_path = argv[i];
    }
  }
  if (elf_path.empty()) {
    usage();
    return 2;
  }

  jc::IsaConfig config;
  std::string error;
  if (!jc::parse_isa(isa, priv, config, error)) {
    std::fprintf(stderr, "jc_iss: %s\n", error.c_str());
    return 2;
  }
  jc::ElfImage image;
  if (!jc::read_elf(elf_path, image, error)) {
    std::fprintf(stderr, "jc_iss: %s\n", error.c_str());
    return 2;
  }
  auto tohost_symbol = image.symbols.find("tohost");
  if (tohost_symbol == image.symbols.end()) {
    std::fprintf(stderr, "jc_iss: %s has no tohost symbol\n", elf_path.c_str());
    return 2;
  }
  const uint64_t tohost = tohost_symbol->second;

  // Load the program
  jc::System system;
  for (const jc::ElfSegment& segment : image.segments) {
    system.memory.write_block(segment.paddr, segment.data.data(), segment.data.size());
    system.memory.fill(segment.paddr + segment.data.size(), 0, segment.mem_size - segment.data.size());
  }
  system.configure(1, hart_id, config);
  jc::Hart& hart = system.hart(0);
  hart.reset(image.entry);
  hart.set_irq_levels(irq_levels);

  FILE* log = stdout;
  if (!log_path.empty()) {
    log = std::fopen(log_path.c_str(), "w");
    if (log == nullptr) {
      std::fprintf(stderr, "jc_iss: cannot write %s\n", log_path.c_str());
      return 2;
    }
  }
  static char buffer[1 << 20];
  std::setvbuf(log, buffer, _IOFBF, sizeof(buffer));

  // Run until the program writes tohost
  uint64_t instructions = 0;
  unsigned traps_in_row = 0;
  int status = 0;
  jc::Commit commit;
  for (;;) {
    const uint64_t ready = hart.interrupts_ready();
    if (ready != 0) {
      hart.take_interrupt(hart.highest_priority(ready), commit);
    } else {
      hart.step(nullptr, commit);
    }
    if (commit.unimplemented) {
      std::fprintf(stderr, "jc_iss: pc 0x%016" PRIx64 ": unimplemented in the reference model: %s\n",
                   commit.slot.pc, commit.what.c_str());
      status = 3;
      break;
    }
    jc::write_log(log, static_cast<unsigned>(hart_id), commit);
    if (commit.slot.trap) {
      if (++traps_in_row > kTrapLoopLimit) {
        std::fprintf(stderr, "jc_iss: %u traps in a row without a commit, last at pc 0x%016" PRIx64 "\n", traps_in_row,
                     commit.slot.pc);
        status = 4;
        break;
      }
      continue;
    }
    traps_in_row = 0;
    instructions++;
    if (commit.slot.insn == kWfi && !hart.wakeup_pending()) {
      std::fprintf(stderr, "jc_iss: WFI at pc 0x%016" PRIx64 " with no interrupt that can wake the hart\n",
                   commit.slot.pc);
      status = 4;
      break;
    }
    if (commit.slot.st_valid && commit.slot.st_addr >= tohost && commit.slot.st_addr < tohost + 8) {
      const uint64_t value = system.memory.read(tohost, 8);
      if (value != 0) {
        if (value == 1) {
          std::fprintf(stderr, "jc_iss: %s: pass after %" PRIu64 " instructions\n", elf_path.c_str(), instructions);
        } else {
          std::fprintf(stderr, "jc_iss: %s: FAIL with tohost 0x%" PRIx64 " (code %" PRIu64 ") after %" PRIu64
                       " instructions\n", elf_path.c_str(), value, value >> 1, instructions);
          status = 1;
        }
        break;
      }
    }
    if (instructions >= max_insns) {
      std::fprintf(stderr, "jc_iss: no tohost write within %" PRIu64 " instructions\n", max_insns);
      status = 4;
      break;
    }
  }
  std::fflush(log);
  if (log != stdout) std::fclose(log);
  return status;
}
