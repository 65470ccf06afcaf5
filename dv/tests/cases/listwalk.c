// Walk of 1,024 short linked lists with an independent record lookup per node
#include "jc_kernel.h"

#define LISTS 1024
#define LIST_NODES 2
#define NODES (LISTS * LIST_NODES)
#define SLOTS (1u << 12)
#define RECORDS (1u << 12)

// One 64-byte line per node and per record
struct node {
  struct node* next;
  uint64_t payload;
  uint64_t trail;
  uint64_t pad[5];
};

struct record {
  uint64_t value;
  uint64_t pad[7];
};

// Node n sits in slot (n * 0x2f1c3) mod 2^12, so the nodes of a list land far apart, and
// slot s holds node (s * 0x6eb) mod 2^12 (0x6eb inverts the multiplier). Every table is
// built by the compiler, so the program loads them with its image and no line of them has
// been read before the walk.
#define SLOT_OF(n) ((((uint32_t)(n)) * 0x2f1c3u) & (SLOTS - 1))
#define NODE_AT(s) ((((uint32_t)(s)) * 0x6ebu) & (SLOTS - 1))
#define HAS_NEXT(n) ((n) < NODES && ((n) % LIST_NODES) != LIST_NODES - 1)

static struct node region[SLOTS];

#define NODE(s)                                                                      \
  {HAS_NEXT(NODE_AT(s)) ? &region[SLOT_OF(NODE_AT(s) + 1)] : (struct node*)0, \
   (uint64_t)NODE_AT(s) * 0x9e3779b97f4a7c15ull, 0, {0}},
#define RECORD(r) {(uint64_t)(r) * 0xd6e8feb86659fd93ull + 1, {0}},
#define HEAD(l) &region[SLOT_OF((l) * LIST_NODES)],

static struct node region[SLOTS] = {JC_REP4096(NODE, 0)};
static const struct record records[RECORDS] = {JC_REP4096(RECORD, 0)};
static struct node* const heads[LISTS] = {JC_REP1024(HEAD, 0)};

static uint64_t listwalk(void) {
  uint64_t sum = 0;
  uint64_t count = 0;
  uint64_t work = 3;
  for (uint32_t list = 0; list < LISTS; list++) {
    for (struct node* node = heads[list]; node != 0; node = node->next) {
      sum += node->payload;
      count++;

      // Independent work: a record chosen by the count, not by the chain
      work += records[(count * 0x2f1c3u) & (RECORDS - 1)].value;
      work = (work << 7) ^ (work >> 3) ^ count;
      work = (work << 13) ^ (work >> 9) ^ sum;

      // Leave a trail in the node, so that its line is written back
      node->trail = work;
    }
  }
  return sum ^ (count << 48) ^ work;
}

JC_KERNEL_MAIN(listwalk)
