// Fence latency of one hart beside the other hart's slow store fills
#include <stdint.h>

#ifndef JC_HART
#define JC_HART 0
#endif

// Bound on the growth of each median and longest wait, in cycles, and the kinds it applies to
#ifndef FISO_BOUND
#define FISO_BOUND 300
#endif
#ifndef FISO_BOUND_KINDS
#define FISO_BOUND_KINDS 0x1f
#endif

// Samples per kind and phase, and timer interrupts to take beside the stores
#define SAMPLES 15
#ifndef FISO_IRQ_PULSES
#define FISO_IRQ_PULSES 96
#endif
#define IRQ_PULSES FISO_IRQ_PULSES

// Shared control words and hart 0's data lines, in two sets of the L1D (0x30 and 0x31)
#define SHARED_BASE 0x82000000ul
#define PHASE_ADDR (SHARED_BASE + 0x000)
#define ROUNDS_ADDR (SHARED_BASE + 0x040)
#define FLAG_ADDR (SHARED_BASE + 0x080)
#ifndef FISO_DATA_LINES
#define FISO_DATA_LINES 32
#endif
#define DATA_LINES FISO_DATA_LINES
#define DATA_ADDR(n) (SHARED_BASE + 0x10c00 + ((n) >> 1) * 0x1000ul + ((n) & 1) * 0x40ul)

// Hart 1's own lines, away from those two sets
#define SAMPLE_BASE 0x81200000ul
#define CODE_BUF 0x81200800ul
#define ROOT0 0x81201000ul
#define ROOT1 0x81202000ul
#define MARK_OFFSET 0x01203000ul
#define PAGE0 0x80000000ul
#define PAGE1 0xc0000000ul
#define VA_BASE 0x40000000ul
#define MARK_VALUE0 0x5a5a000000000000ul
#define MARK_VALUE1 0x5a5a000000000001ul

// Medians and longest waits in I/O space, printed by the testbench
#define REPORT_BASE 0x0200e000ul

#define KINDS 5
#define K_FENCE 0
#define K_FENCE_RW 1
#define K_FENCE_I 2
#define K_SFENCE 3
#define K_SATP 4

#define LEAF(page) ((((page) >> 12) << 10) | 0xc3ul)
#define SATP(root) ((8ul << 60) | (1ul << 44) | ((root) >> 12))
#define LI_A0(imm) ((((imm) & 0xfff) << 20) | 0x513)
#define RET 0x00008067

#define WORD(addr) (*(volatile uint64_t *)(addr))
#define INSN(addr) (*(volatile uint32_t *)(addr))

// Both programs name the shared region for the reference model
__asm__(".globl jc_shared\n.set jc_shared, 0x82000000\n.globl jc_shared_end\n.set jc_shared_end, 0x82100000\n");

#if JC_HART == 0

// Store to cold lines, with a fence and a flag per round in the message-passing form, or
// give nothing but the start signal in the idle form
int main(void) {
  uint64_t round = 1;
  while (WORD(PHASE_ADDR) == 0) {
  }
#ifdef FISO_IDLE
  WORD(ROUNDS_ADDR) = 2;
  while (WORD(PHASE_ADDR) == 1) {
  }
  return 0;
#endif
  while (WORD(PHASE_ADDR) == 1) {
    WORD(DATA_ADDR(round % DATA_LINES)) = round;
#ifdef FISO_MP
    if (round % 3 == 0)
      __asm__ volatile("fence w, w" ::: "memory");
    else if (round % 3 == 1)
      __asm__ volatile("fence rw, rw" ::: "memory");
    else
      __asm__ volatile("fence" ::: "memory");
    WORD(FLAG_ADDR) = round;
#endif
    WORD(ROUNDS_ADDR) = round;
    round++;
  }
  return 0;
}

#else

// Wait for the timer pulse to end, count it and return 97 cycles later per pulse taken,
// modulo 1,024. Without the delay the loop resumes at nearly the same distance before every
// rise, so the rises would keep missing the short FENCE.I.
__asm__(
    "  .text\n"
    "  .align 2\n"
    "  .globl fiso_trap\n"
    "fiso_trap:\n"
    "  csrw mscratch, t0\n"
    "  la t0, fiso_save\n"
    "  sd t1, 0(t0)\n"
    "  csrr t1, mcause\n"
    "  bgez t1, 2f\n"
    "  andi t1, t1, 0x3f\n"
    "  addi t1, t1, -7\n"
    "  bnez t1, 2f\n"
    "1:\n"
    "  csrr t1, mip\n"
    "  andi t1, t1, 0x80\n"
    "  bnez t1, 1b\n"
    "  ld t1, 8(t0)\n"
    "  addi t1, t1, 1\n"
    "  sd t1, 8(t0)\n"
    "  sd t2, 16(t0)\n"
    "  li t2, 97\n"
    "  mul t1, t1, t2\n"
    "  andi t1, t1, 0x3ff\n"
    "  csrr t2, cycle\n"
    "  add t1, t1, t2\n"
    "3:\n"
    "  csrr t2, cycle\n"
    "  bltu t2, t1, 3b\n"
    "  ld t2, 16(t0)\n"
    "  ld t1, 0(t0)\n"
    "  csrr t0, mscratch\n"
    "  mret\n"
    "2:\n"
    "  csrr a0, mcause\n"
    "  andi a0, a0, 0x3f\n"
    "  ori a0, a0, 0x400\n"
    "  j jc_exit\n"
    "  .data\n"
    "  .align 6\n"
    "  .globl fiso_save\n"
    "fiso_save:\n"
    "  .dword 0, 0, 0\n"
    "  .text\n");

extern volatile uint64_t fiso_save[3];
extern char fiso_trap[];

#define SAMPLE(phase, kind, n) WORD(SAMPLE_BASE + (((phase) * KINDS + (kind)) * SAMPLES + (n)) * 8)

// Count the cycles of one instruction between two cycle reads
#define TIMED(insn)                                                                                  \
  ({                                                                                                 \
    uint64_t start_, end_;                                                                           \
    __asm__ volatile("csrr %0, cycle\n\t" insn "\n\tcsrr %1, cycle" : "=&r"(start_), "=&r"(end_) : : \
                     "memory");                                                                      \
    end_ - start_;                                                                                   \
  })

#define TIMED_ARG(insn, arg)                                                                         \
  ({                                                                                                 \
    uint64_t start_, end_;                                                                           \
    __asm__ volatile("csrr %0, cycle\n\t" insn "\n\tcsrr %1, cycle"                                  \
                     : "=&r"(start_), "=&r"(end_)                                                    \
                     : "r"(arg)                                                                      \
                     : "memory");                                                                    \
    end_ - start_;                                                                                   \
  })

static inline uint64_t load_translated(uint64_t va) {
  uint64_t value;
  __asm__ volatile("li t0, 0x20000\n\tcsrs mstatus, t0\n\tld %0, 0(%1)\n\tcsrc mstatus, t0"
                   : "=&r"(value)
                   : "r"(va)
                   : "t0", "memory");
  return value;
}

static inline long call_code(void) {
  register long result __asm__("a0");
  __asm__ volatile("jalr ra, 0(%1)" : "=r"(result) : "r"(CODE_BUF) : "ra", "memory");
  return result;
}

// Check that the data line is at least as new as the flag read before the fence
static inline int data_ok(uint64_t flag) {
  uint64_t data;
  if (flag == 0) return 1;
  data = WORD(DATA_ADDR(flag % DATA_LINES));
  return data >= flag && (data - flag) % DATA_LINES == 0;
}

static uint64_t longest(int phase, int kind) {
  uint64_t most = 0;
  for (int i = 0; i < SAMPLES; i++)
    if (SAMPLE(phase, kind, i) > most) most = SAMPLE(phase, kind, i);
  return most;
}

static uint64_t median(int phase, int kind) {
  uint64_t sorted[SAMPLES];
  for (int i = 0; i < SAMPLES; i++) {
    uint64_t value = SAMPLE(phase, kind, i);
    int j = i;
    while (j > 0 && sorted[j - 1] > value) {
      sorted[j] = sorted[j - 1];
      j--;
    }
    sorted[j] = value;
  }
  return sorted[SAMPLES / 2];
}

// Run one round of the fences, returning 0x200 plus the kind that saw a wrong value
static int fence_round(int phase, int n, uint64_t iteration) {
  uint64_t flag;
  uint64_t j = iteration & 1;
  uint64_t root = j ? ROOT1 : ROOT0;
  uint64_t wait;

#ifndef FISO_IRQ
  flag = WORD(FLAG_ADDR);
  SAMPLE(phase, K_FENCE, n) = TIMED("fence");
  if (!data_ok(flag)) return 0x200 + K_FENCE;

  flag = WORD(FLAG_ADDR);
  SAMPLE(phase, K_FENCE_RW, n) = TIMED("fence rw, rw");
  if (!data_ok(flag)) return 0x200 + K_FENCE_RW;
#endif

  // Time FENCE.I over an instruction just written
#ifndef FISO_NO_FENCE_I
  INSN(CODE_BUF) = LI_A0(iteration & 0x7ff);
  SAMPLE(phase, K_FENCE_I, n) = TIMED("fence.i");
#ifdef FISO_IRQ
  // Run 15 more back to back, which have no store to drain, so that more rises meet one
  __asm__ volatile(".rept 15\n\tfence.i\n\t.endr" ::: "memory");
#endif
  if (call_code() != (long)(iteration & 0x7ff)) return 0x200 + K_FENCE_I;
#endif

#ifndef FISO_IRQ
  // Time a satp write to a root whose leaf maps the page of its own mark
  WORD(root + 8) = LEAF(j ? PAGE1 : PAGE0);
  wait = TIMED_ARG("csrw satp, %2", SATP(root));
  SAMPLE(phase, K_SATP, n) = wait;
  if (load_translated(VA_BASE + MARK_OFFSET) != (j ? MARK_VALUE1 : MARK_VALUE0)) return 0x200 + K_SATP;

  // Move the leaf to the other page and time SFENCE.VMA, by address in half the rounds
  WORD(root + 8) = LEAF(j ? PAGE0 : PAGE1);
  if (iteration & 2)
    wait = TIMED_ARG("sfence.vma %2", VA_BASE + MARK_OFFSET);
  else
    wait = TIMED("sfence.vma");
  SAMPLE(phase, K_SFENCE, n) = wait;
  if (load_translated(VA_BASE + MARK_OFFSET) != (j ? MARK_VALUE0 : MARK_VALUE1)) return 0x200 + K_SFENCE;
#else
  (void)flag;
  (void)root;
  (void)wait;
#endif
  return 0;
}

int main(void) {
  uint64_t iteration = 1;
  uint64_t failed = 0;
  int status;

  // Write the marks, page tables, code buffer and sample lines once before timing
  WORD(PAGE0 + MARK_OFFSET) = MARK_VALUE0;
  WORD(PAGE1 + MARK_OFFSET) = MARK_VALUE1;
  for (int i = 0; i < 512; i++) {
    WORD(ROOT0 + 8 * i) = 0;
    WORD(ROOT1 + 8 * i) = 0;
  }
  INSN(CODE_BUF + 4) = RET;
  for (int i = 0; i < 2 * KINDS * SAMPLES; i++) WORD(SAMPLE_BASE + 8 * i) = 0;

  // Give the translated loads an S-mode view: PMP entry 0 over everything, MPP set to S
  __asm__ volatile(
      "li t0, -1\n\tcsrw pmpaddr0, t0\n\tli t0, 0x1f\n\tcsrw pmpcfg0, t0\n\t"
      "li t0, 0x1800\n\tcsrc mstatus, t0\n\tli t0, 0x800\n\tcsrs mstatus, t0" ::
          : "t0", "memory");

#ifdef FISO_IRQ
  // Enable the timer interrupt from here on
  __asm__ volatile("csrw mtvec, %0\n\tli t0, 0x80\n\tcsrs mie, t0\n\tcsrsi mstatus, 8" ::"r"(fiso_trap)
                   : "t0", "memory");
#endif
  __asm__ volatile("fence" ::: "memory");

  // Time the fences while hart 0 waits
  for (int n = 0; n < SAMPLES; n++, iteration++) {
    status = fence_round(0, n, iteration);
    if (status) return status;
  }

  // Time them again once hart 0's first rounds of stores have begun
  WORD(PHASE_ADDR) = 1;
  while (WORD(ROUNDS_ADDR) < 2) {
  }
#ifdef FISO_IRQ
  fiso_save[1] = 0;
#endif
  for (int n = 0; n < SAMPLES; n++, iteration++) {
    status = fence_round(1, n, iteration);
    if (status) return status;
  }
#ifdef FISO_IRQ
  while (fiso_save[1] < IRQ_PULSES) {
    status = fence_round(1, 0, iteration++);
    if (status) return status;
  }
  // Report the count at once, so that the testbench judges no pulse that rises from here on
  __asm__ volatile("csrci mstatus, 8" ::: "memory");
  WORD(REPORT_BASE + 0xa0) = fiso_save[1];
#endif
  WORD(PHASE_ADDR) = 2;

  // Report every median and longest wait, then judge the growth of each
  for (int kind = 0; kind < KINDS; kind++) {
    uint64_t before = median(0, kind);
    uint64_t during = median(1, kind);
    uint64_t most_before = longest(0, kind);
    uint64_t most_during = longest(1, kind);
    WORD(REPORT_BASE + 16 * kind) = before;
    WORD(REPORT_BASE + 16 * kind + 8) = during;
    WORD(REPORT_BASE + 0x50 + 16 * kind) = most_before;
    WORD(REPORT_BASE + 0x50 + 16 * kind + 8) = most_during;
    if (((FISO_BOUND_KINDS >> kind) & 1) && during > before + FISO_BOUND) failed |= 1ul << kind;
    if (((FISO_BOUND_KINDS >> kind) & 1) && most_during > most_before + FISO_BOUND) failed |= 0x100ul << kind;
  }
  return failed ? (int)(0x1000 | failed) : 0;
}

#endif
