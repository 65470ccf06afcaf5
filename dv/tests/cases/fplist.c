// Walk of short linked lists with FP payloads and FP work per node
#include "jc_kernel.h"

#define LISTS 512
#define LIST_NODES 3
#define NODES (LISTS * LIST_NODES)
#define SLOTS (1u << 11)
#define RECORDS (1u << 11)

// One 64-byte line per node and per record
struct node {
  struct node* next;
  double payload;
  double trail;
  uint64_t pad[5];
};

struct record {
  double value;
  uint64_t pad[7];
};

// Node n sits in slot (n * 0x2f1c3) mod 2^11, and slot s holds node (s * 0x6eb) mod 2^11 (0x6eb
// inverts the multiplier), so the nodes of a list land far apart. The tables are built by the
// compiler, so no line of them has been read before the walk.
#define SLOT_OF(n) ((((uint32_t)(n)) * 0x2f1c3u) & (SLOTS - 1))
#define NODE_AT(s) ((((uint32_t)(s)) * 0x6ebu) & (SLOTS - 1))
#define HAS_NEXT(n) ((n) < NODES && ((n) % LIST_NODES) != LIST_NODES - 1)

static struct node region[SLOTS];

#define NODE(s)                                                                      \
  {HAS_NEXT(NODE_AT(s)) ? &region[SLOT_OF(NODE_AT(s) + 1)] : (struct node*)0, \
   (double)(int32_t)(NODE_AT(s) * 0x9e37u % 4093u) / 7.0 - 250.0, 0.0, {0}},
#define RECORD(r) {(double)(int32_t)((r) * 0xfebu % 1021u) / 3.0 + 0.5, {0}},
#define HEAD(l) &region[SLOT_OF((l) * LIST_NODES)],

static struct node region[SLOTS] = {JC_REP2048(NODE, 0)};
static const struct record records[RECORDS] = {JC_REP2048(RECORD, 0)};
static struct node* const heads[LISTS] = {JC_REP512(HEAD, 0)};

static uint64_t fplist(void) {
  double sum = 0.0;
  double work = 1.0;
  float small = 1.0f;
  uint32_t count = 0;
  for (uint32_t list = 0; list < LISTS; list++) {
    for (struct node* node = heads[list]; node != 0; node = node->next) {
      // Work that needs the node, which misses
      sum = __builtin_fma(node->payload, 0.125, sum);
      count++;

      // Independent work on a record chosen by the count, with a divide and a square root
      const double value = records[(count * 0x2f1c3u) & (RECORDS - 1)].value;
      work = __builtin_fma(work, 0.999, value / 64.0);
      small = __builtin_fmaf(small, 0.5f, (float)__builtin_sqrt(value));

      // Leave an FP trail in the node, so that its line is written back
      node->trail = work - node->payload;
    }
  }

  union {
    double d;
    uint64_t u;
  } a = {sum}, b = {work}, c = {(double)small};
  uint64_t checksum = a.u ^ (b.u << 1) ^ (c.u << 2) ^ count;
  for (uint32_t s = 0; s < SLOTS; s += 97) {
    union {
      double d;
      uint64_t u;
    } trail = {region[s].trail};
    checksum = checksum * 31 + trail.u;
  }
  return checksum;
}

JC_KERNEL_MAIN(fplist)
