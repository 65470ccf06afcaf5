// Trace check self-test through the DPI entry points
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "jc_dpi.h"
#include "jc_elf.h"
#include "jc_ref_system.h"

namespace {

constexpr uint64_t kSlotLimit = 2000000;
constexpr unsigned kCorruptions = 12;

struct Program {
  std::string path;
  std::string name;
  uint64_t entry = 0;
  uint64_t tohost = 0;
  std::vector<jc::Slot> slots;
  std::vector<uint64_t> load_addresses;
};

int failures = 0;

void fail(const Program& program, const std::string& message) {
  std::printf("test-refmodel-dpi: %s: FAIL: %s\n", program.name.c_str(), message.c_str());
  failures++;
}

// Produce the trace with a second model, with jitter in counter and I/O values
bool produce(Program& program, uint64_t hart_id, std::string& error) {
  jc::ElfImage image;
  if (!jc::read_elf(program.path, image, error)) return false;
  auto symbol = image.symbols.find("tohost");
  if (symbol == image.symbols.end()) {
    error = "no tohost symbol";
    return false;
  }
  program.entry = image.entry;
  program.tohost = symbol->second;

  jc::System producer;
  for (const jc::ElfSegment& segment : image.segments) {
    producer.memory.write_block(segment.paddr, segment.data.data(), segment.data.size());
  }
  jc::IsaConfig config;
  jc::parse_isa("rv64imafdc", "msu", config, error);
  producer.configure(1, hart_id, config);
  jc::Hart& hart = producer.hart(0);
  hart.reset(image.entry);

  std::mt19937_64 random(1);
  jc::Commit commit;
  while (program.slots.size() < kSlotLimit) {
    const uint64_t ready = hart.interrupts_ready();
    if (ready != 0) {
      hart.take_interrupt(hart.highest_priority(ready), commit);
    } else {
      jc::Slot hint;
      hint.rd_we = true;
      hint.rd = static_cast<uint32_t>((producer.memory.read(hart.pc(), 4) >> 7) & 0x1f);
      // Counter reads see the retired count plus a jitter the checker cannot know
      hint.rd_data = hart.instret() + (random() & 1);
      hint.st_valid = true;
      hart.step(&hint, commit);
    }
    if (commit.unimplemented) {
      error = "unimplemented in the producer: " + commit.what;
      return false;
    }
    program.slots.push_back(commit.slot);
    program.load_addresses.push_back(commit.load_valid ? commit.load_addr : ~0ull);
    const jc::Slot& slot = commit.slot;
    if (slot.st_valid && slot.st_addr >= program.tohost && slot.st_addr < program.tohost + 8) return true;
  }
  error = "no tohost store within the slot limit";
  return false;
}

void start(const Program& program) {
  long long entry = 0;
  jc_ref_init(1, 0);
  jc_ref_accept_bus_faults(0);
  jc_ref_set_irq(0, 0);
  if (jc_mem_load_elf(program.path.c_str(), &entry) != 0) std::printf("jc_mem_load_elf failed\n");
  jc_ref_reset_hart(0, entry);
}

int check(const jc::Slot& slot, int hart = 0) {
  return jc_ref_check(hart, static_cast<long long>(slot.pc), static_cast<int>(slot.insn), slot.trap, slot.intr,
                      static_cast<int>(slot.cause), static_cast<long long>(slot.tval), slot.rd_we, slot.rd_fp,
                      static_cast<int>(slot.rd), static_cast<long long>(slot.rd_data), slot.st_valid,
                      static_cast<long long>(slot.st_addr), static_cast<int>(slot.st_mask),
                      static_cast<long long>(slot.st_data), static_cast<int>(slot.fflags));
}

// Replay slots [0, count) and expect every one to match
bool replay(const Program& program, size_t count) {
  start(program);
  for (size_t i = 0; i < count; i++) {
    if (check(program.slots[i]) != 0) {
      fail(program, "slot " + std::to_string(i) + ": " + jc_ref_last_error());
      return false;
    }

    // The store's physical address is given for every store slot and only then
    long long paddr = 0;
    if (jc_ref_last_store(&paddr) != (program.slots[i].st_valid ? 1 : 0)) {
      fail(program, "slot " + std::to_string(i) + ": jc_ref_last_store disagrees with st_valid");
      return false;
    }
  }
  return true;
}

// Change one field of a slot in a way the check must notice
bool corrupt(jc::Slot& slot, unsigned variant, std::string& what) {
  switch (variant % 8) {
    case 0:
      slot.pc += 2;
      what = "pc";
      return true;
    case 1:
      slot.insn ^= 0x100;
      what = "insn";
      return !slot.trap || slot.cause != jc::kCauseFetchAccess;
    case 2:
      if (!slot.rd_we) return false;
      slot.rd_data ^= 1ull << (variant % 64);
      what = "rd_data";
      return true;
    case 3:
      if (!slot.rd_we) return false;
      slot.rd = slot.rd == 31 ? 30 : slot.rd + 1;
      what = "rd";
      return true;
    case 4:
      if (slot.trap) return false;
      slot.rd_we = !slot.rd_we;
      if (slot.rd == 0) slot.rd = 5;
      what = "rd_we";
      return true;
    case 5:
      if (!slot.st_valid) return false;
      slot.st_data ^= 0x0101010101010101ull;
      what = "st_data";
      return true;
    case 6:
      if (!slot.st_valid) return false;
      slot.st_addr += 8;
      what = "st_addr";
      return true;
    default:
      if (slot.trap) {
        slot.cause ^= 1;
        what = "cause";
      } else {
        slot.trap = true;
        slot.cause = jc::kCauseIllegal;
        slot.tval = slot.insn;
        slot.rd_we = false;
        slot.st_valid = false;
        what = "trap";
      }
      return true;
  }
}

void test_program(Program& program) {
  const int failures_before = failures;
  std::string error;
  if (!produce(program, 0, error)) {
    fail(program, error);
    return;
  }

  // Every slot of the trace matches
  if (!replay(program, program.slots.size())) return;

  // Corrupted slots at spread positions are caught
  unsigned caught = 0;
  unsigned tried = 0;
  const size_t total = program.slots.size();
  for (unsigned n = 0; n < 64 && tried < kCorruptions; n++) {
    const size_t position = (total * (2 * n + 1) / 128) % total;
    jc::Slot slot = program.slots[position];
    std::string what;
    if (!corrupt(slot, n, what)) continue;
    if (!replay(program, position)) return;
    tried++;
    if (check(slot) == 0) {
      fail(program, "a corrupted " + what + " in slot " + std::to_string(position) + " was accepted");
      continue;
    }
    if (std::strncmp(jc_ref_last_error(), "hart 0 pc ", 10) != 0) {
      fail(program, std::string("error text does not start with the hart and pc: ") + jc_ref_last_error());
      continue;
    }
    caught++;
  }

  // FP results: a flipped bit of the value, an integer register named instead of the FP one, and
  // a result read after an FP flag would have been raised
  unsigned fp_checks = 0;
  for (unsigned variant = 0; variant < 3; variant++) {
    size_t position = total;
    for (size_t i = total / 3; i < total && position == total; i++) {
      const jc::Slot& slot = program.slots[i];
      const bool flags_read = variant == 2 && slot.rd_we && !slot.rd_fp && (slot.insn & 0x7f) == 0x73 &&
                              (slot.insn >> 20) >= jc::kCsrFflags && (slot.insn >> 20) <= jc::kCsrFcsr;
      if ((variant < 2 && slot.rd_we && slot.rd_fp) || flags_read) position = i;
    }
    if (position == total) continue;
    if (!replay(program, position)) return;
    jc::Slot slot = program.slots[position];
    if (variant == 0) slot.rd_data ^= 1ull << 51;
    if (variant == 1) slot.rd_fp = false;
    if (variant == 2) slot.rd_data ^= 1;
    if (check(slot) == 0) {
      fail(program, "a corrupted FP result in slot " + std::to_string(position) + " was accepted");
      return;
    }
    fp_checks++;
  }

  // An interrupt that is pending but not enabled is refused
  start(program);
  jc_ref_set_irq(0, 1 << jc::kIrqMachineTimer);
  jc::Slot interrupt;
  interrupt.pc = program.entry;
  interrupt.trap = interrupt.intr = true;
  interrupt.cause = jc::kIrqMachineTimer;
  if (check(interrupt) == 0) fail(program, "an interrupt with MIE clear was accepted");

  // A load access fault is refused unless bus faults are accepted
  size_t load = total;
  for (size_t i = 0; i < total; i++) {
    const jc::Slot& slot = program.slots[i];
    if (!slot.trap && (slot.insn & 0x7f) == 0x03 && program.load_addresses[i] != ~0ull) {
      load = i;
      break;
    }
  }
  unsigned bus_checks = 0;
  if (load < total) {
    for (int accept = 0; accept < 2; accept++) {
      if (!replay(program, load)) return;
      jc_ref_accept_bus_faults(accept);
      jc::Slot fault = program.slots[load];
      fault.trap = true;
      fault.cause = jc::kCauseLoadAccess;
      fault.tval = program.load_addresses[load];
      fault.rd_we = false;
      const int result = check(fault);
      if (accept == 0 && result == 0) fail(program, "a load access fault was accepted with bus faults off");
      if (accept == 1 && result != 0) fail(program, std::string("a bus fault was refused: ") + jc_ref_last_error());
      bus_checks++;
    }
  }

  // A store access fault at an SC or AMO is accepted with bus faults on and the access's address
  // in tval, and refused with any other tval
  size_t atomic = total;
  for (size_t i = 0; i < total; i++) {
    const jc::Slot& slot = program.slots[i];
    if (!slot.trap && (slot.insn & 0x7f) == 0x2f && (slot.insn >> 27) != 0x02 && program.load_addresses[i] != ~0ull) {
      atomic = i;
      break;
    }
  }
  if (atomic < total) {
    for (int right = 0; right < 2; right++) {
      if (!replay(program, atomic)) return;
      jc_ref_accept_bus_faults(1);
      jc::Slot fault = program.slots[atomic];
      fault.trap = true;
      fault.cause = jc::kCauseStoreAccess;
      fault.tval = program.load_addresses[atomic] + (right ? 0 : 8);
      fault.rd_we = false;
      fault.st_valid = false;
      const int result = check(fault);
      if (right == 0 && result == 0) fail(program, "an atomic's access fault with a wrong tval was accepted");
      if (right == 1 && result != 0) fail(program, std::string("an atomic's bus fault was refused: ") + jc_ref_last_error());
      bus_checks++;
    }
    jc_ref_accept_bus_faults(0);
  }

  if (failures != failures_before) return;
  std::printf("test-refmodel-dpi: %s: ok: %zu slots match, %u of %u corrupted slots and %u corrupted FP results caught, "
              "%u interrupt and bus-fault cases checked\n",
              program.name.c_str(), total, caught, tried, fp_checks, 1 + bus_checks);
}

// Two programs on two harts sharing the model's memory, with their slots interleaved at random
void test_pair(const std::string& path0, const std::string& path1) {
  Program programs[2];
  programs[0].path = path0;
  programs[1].path = path1;
  programs[0].name = path0 + " with " + path1;
  std::string error;
  for (unsigned hart = 0; hart < 2; hart++) {
    if (!produce(programs[hart], hart, error)) {
      fail(programs[0], error);
      return;
    }
  }
  const size_t corrupt_at = programs[1].slots.size() / 2;
  for (int pass = 0; pass < 2; pass++) {
    long long entry = 0;
    jc_ref_init(2, 0);
    jc_ref_accept_bus_faults(0);
    for (int hart = 0; hart < 2; hart++) {
      jc_mem_load_elf(programs[hart].path.c_str(), &entry);
      jc_ref_set_irq(hart, 0);
      jc_ref_reset_hart(hart, entry);
    }
    std::mt19937 random(7);
    size_t next[2] = {0, 0};
    while (next[0] < programs[0].slots.size() || next[1] < programs[1].slots.size()) {
      int hart = static_cast<int>(random() & 1);
      if (next[hart] >= programs[hart].slots.size()) hart ^= 1;
      jc::Slot slot = programs[hart].slots[next[hart]];
      const bool corrupted = pass == 1 && hart == 1 && next[hart] == corrupt_at;
      if (corrupted) slot.pc ^= 4;
      const int result = check(slot, hart);
      next[hart]++;
      if (corrupted) {
        if (result == 0 || std::strncmp(jc_ref_last_error(), "hart 1 pc ", 10) != 0) {
          fail(programs[0], "a corrupted pc on hart 1 was not reported for hart 1");
          return;
        }
        break;
      }
      if (result != 0) {
        fail(programs[0], jc_ref_last_error());
        return;
      }
    }
  }
  std::printf("test-refmodel-dpi: %s: ok: %zu and %zu slots of two harts match interleaved, corrupted slot caught\n",
              programs[0].name.c_str(), programs[0].slots.size(), programs[1].slots.size());
}

// An enabled interrupt is accepted, and one left untaken past the commit limit is reported
void test_interrupt_rules() {
  Program rules;
  rules.name = "interrupt rules";
  const uint64_t base = 0x80000000;

  // addi t0, x0, 1; slli t0, t0, 11; csrw mie, t0; csrsi mstatus, 8; j .
  const uint32_t code[] = {0x00100293, 0x00b29293, 0x30429073, 0x30046073, 0x0000006f};
  jc::IsaConfig config;
  std::string error;
  jc::parse_isa("rv64imafdc", "msu", config, error);
  jc::System producer;
  jc::System checker;
  for (unsigned i = 0; i < 5; i++) {
    producer.memory.write(base + 4 * i, code[i], 4);
    checker.memory.write(base + 4 * i, code[i], 4);
  }
  producer.configure(1, 0, config);
  producer.hart(0).reset(base);
  checker.configure(1, 0, config);
  checker.hart(0).reset(base);
  checker.hart(0).set_irq_levels(1u << jc::kIrqMachineExternal);

  // Run past the limit without taking the interrupt
  jc::Commit commit;
  unsigned steps = 0;
  int result = 0;
  jc::Slot interrupt;
  while (result == 0 && steps < checker.interrupt_commit_limit + 16) {
    producer.hart(0).step(nullptr, commit);
    result = checker.check(0, commit.slot, error);
    steps++;
  }
  if (result == 0 || error.find("expected an interrupt") == std::string::npos) {
    fail(rules, "an interrupt left pending and enabled was not reported: " + error);
    return;
  }

  // Take it as soon as it is ready
  checker.configure(1, 0, config);
  checker.hart(0).reset(base);
  checker.hart(0).set_irq_levels(1u << jc::kIrqMachineExternal);
  producer.configure(1, 0, config);
  producer.hart(0).reset(base);
  for (unsigned i = 0; i < 4; i++) {
    producer.hart(0).step(nullptr, commit);
    if (checker.check(0, commit.slot, error) != 0) {
      fail(rules, error);
      return;
    }
  }
  interrupt.pc = checker.hart(0).pc();
  interrupt.trap = interrupt.intr = true;
  interrupt.cause = jc::kIrqMachineTimer;
  if (checker.check(0, interrupt, error) == 0) {
    fail(rules, "a timer interrupt that is not pending was accepted");
    return;
  }
  interrupt.cause = jc::kIrqMachineExternal;
  if (checker.check(0, interrupt, error) != 0) {
    fail(rules, "an external interrupt that is pending and enabled was refused: " + error);
    return;
  }
  std::printf("test-refmodel-dpi: interrupt rules: ok: reported after %u commits, accepted when ready\n", steps);
}

void test_memory() {
  Program memory_test;
  memory_test.name = "testbench memory";
  const long long base = 0x80ff0000;
  jc_mem_write64(base, 0x1122334455667788ll, static_cast<char>(0xff));
  jc_mem_write64(base, static_cast<long long>(0xaabbccddeeff0011ull), static_cast<char>(0x0f));
  const long long value = jc_mem_read64(base + 3);
  if (static_cast<uint64_t>(value) != 0x11223344eeff0011ull) {
    char text[96];
    std::snprintf(text, sizeof(text), "strobed write read back 0x%016llx", static_cast<unsigned long long>(value));
    fail(memory_test, text);
    return;
  }
  std::printf("test-refmodel-dpi: testbench memory: ok: strobed write and unaligned read address\n");
}

}  // namespace

int main(int argc, char** argv) {
  int passed = 0;
  int tests = argc - 1 + 2;
  for (void (*test)() : {test_memory, test_interrupt_rules}) {
    const int before = failures;
    test();
    if (failures == before) passed++;
  }
  for (int i = 1; i < argc; i++) {
    const char* plus = std::strchr(argv[i], '+');
    if (plus != nullptr) {
      const int before = failures;
      test_pair(std::string(argv[i], plus - argv[i]), plus + 1);
      if (failures == before) passed++;
      continue;
    }
    Program program;
    program.path = argv[i];
    const char* slash = std::strrchr(argv[i], '/');
    program.name = slash ? slash + 1 : argv[i];
    const int before = failures;
    test_program(program);
    if (jc_elf_symbol(argv[i], "tohost") != static_cast<long long>(program.tohost) ||
        jc_elf_symbol(argv[i], "no_such_symbol") != -1) {
      fail(program, "jc_elf_symbol gave a wrong answer");
    }
    if (failures == before) passed++;
  }
  if (argc < 2) {
    std::printf("test-refmodel-dpi: no program given\n");
    failures++;
    tests++;
  }
  std::printf("test-refmodel-dpi: %d passed, %d failed\n", passed, tests - passed);
  return failures == 0 ? 0 : 1;
}
