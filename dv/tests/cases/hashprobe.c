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

static struct slot table[SLOTS];

// An odd multiplier permutes the 14-bit keys, so every slot holds exactly one key
static uint32_t slot_of(uint32_t key) { return (key * 0x144cbc89u) & (SLOTS - 1); }

static uint64_t hashprobe(void) {
  for (uint32_t i = 0; i < SLOTS; i++) {
    const uint32_t key = (i * MULTIPLIER) & (SLOTS - 1);
    table[slot_of(key)].key = key | 0x10000u;
    table[slot_of(key)].value = i;
  }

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
