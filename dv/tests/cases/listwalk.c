// Linked-list walk over nodes spread across 8 MiB with independent work per node
#include "jc_kernel.h"

#define REGION_SLOTS (1u << 17)
#define NODES 3000

// One 64-byte line per slot
struct node {
  struct node* next;
  uint64_t payload;
  uint64_t pad[6];
};

static struct node region[REGION_SLOTS];

// An odd multiplier permutes the slots, so consecutive nodes land far apart
static uint32_t slot_of(uint32_t index) { return (index * 0x2f1c3u) & (REGION_SLOTS - 1); }

static uint64_t listwalk(void) {
  for (uint32_t i = 0; i < NODES; i++) {
    struct node* node = &region[slot_of(i)];
    node->next = i + 1 < NODES ? &region[slot_of(i + 1)] : 0;
    node->payload = jc_mix(i);
  }

  uint64_t sum = 0;
  uint64_t count = 0;
  uint64_t work = 3;
  for (const struct node* node = &region[slot_of(0)]; node != 0; node = node->next) {
    sum += node->payload;
    count++;

    // Independent work
    work = (work << 7) ^ (work >> 3) ^ count;
    work += 0x632be59bd9b4e019ull;
  }
  return sum ^ (count << 48) ^ work;
}

JC_KERNEL_MAIN(listwalk)
