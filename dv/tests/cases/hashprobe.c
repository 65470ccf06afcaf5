// Hash-table probe over a 1 MiB table with independent work between probes
#include "jc_kernel.h"

#define SLOTS (1u << 14)
#define PROBES 3000
#define MULTIPLIER 0x9e3779b1u

// One 64-byte line per slot
struct slot {
  uint32_t key;
  uint32_t value;
  uint32_t pad[14];
};

// An odd multiplier permutes the 14-bit keys, so every slot holds exactly one key
static uint32_t slot_of(uint32_t key) { return (key * 0x144cbc89u) & (SLOTS - 1); }

// The table is built by the compiler rather than by a store loop, so that the program
// loads it with its image and the run measures the probes. Slot s holds the key whose
// slot is s (0x39b9 inverts the slot multiplier mod 2^14) and, as its value, the insertion
// index i with key = i * MULTIPLIER mod 2^14 (0x3a89 is the product of both inverses).
#define SLOT_KEY(s) ((((uint32_t)(s)) * 0x39b9u) & (SLOTS - 1))
#define SLOT_VALUE(s) ((((uint32_t)(s)) * 0x3a89u) & (SLOTS - 1))
#define E1(s) {SLOT_KEY(s) | 0x10000u, SLOT_VALUE(s), {0}},
#define E2(s) E1(s) E1((s) + 1)
#define E4(s) E2(s) E2((s) + 2)
#define E8(s) E4(s) E4((s) + 4)
#define E16(s) E8(s) E8((s) + 8)
#define E32(s) E16(s) E16((s) + 16)
#define E64(s) E32(s) E32((s) + 32)
#define E128(s) E64(s) E64((s) + 64)
#define E256(s) E128(s) E128((s) + 128)
#define E512(s) E256(s) E256((s) + 256)
#define E1024(s) E512(s) E512((s) + 512)
#define E2048(s) E1024(s) E1024((s) + 1024)
#define E4096(s) E2048(s) E2048((s) + 2048)
#define E8192(s) E4096(s) E4096((s) + 4096)
#define E16384(s) E8192(s) E8192((s) + 8192)

static struct slot table[SLOTS] = {E16384(0)};

static uint64_t hashprobe(void) {
  uint64_t found = 0;
  uint64_t misses = 0;
  uint64_t work = 7;
  uint32_t state = 12345;
  for (unsigned probe = 0; probe < PROBES; probe++) {
    state = state * 1103515245u + 12345u;
    const uint32_t wanted = (state >> 8) & (SLOTS - 1);
    const uint32_t key = (probe & 7) == 7 ? wanted | 0x20000u : wanted | 0x10000u;
    const struct slot* entry = &table[slot_of(wanted)];
    if (entry->key == key) {
      found += entry->value;
    } else {
      misses++;
    }

    // Independent work
    work = work * 6364136223846793005ull + probe;
    work ^= work >> 17;
  }
  return found ^ (misses << 40) ^ work;
}

JC_KERNEL_MAIN(hashprobe)
