#include <stdint.h>

#include "bg_tlb.h"

/* VIRT MACHINE
   Spike places its UART and CLINT at the same addresses. */
#define UART_BASE 0x10000000UL
#define UART_LSR 5
#define UART_LSR_THRE 0x20
#define TEST_DEVICE 0x100000UL
#define TEST_PASS 0x5555
#define TEST_FAIL 0x3333
#define CLINT_MTIMECMP 0x2004000UL
#define CLINT_MTIME 0x200bff8UL

/* MACHINE CSR FIELDS */
#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_SUM (1UL << 18)
#define MSTATUS_MXR (1UL << 19)
#define MIE_MTIE (1UL << 7)
#define PMP_NAPOT 0x18UL
#define PMP_RWX 0x07UL

/* CASE TABLE */
#define TABLE_MAGIC 0x3130554d45514742UL /* "BGQEMU01" */
#define FLAG_SUM 1UL
#define FLAG_MXR 2UL
#define TAG_SHIFT 48
#define TAG_MAGIC 0x7a6bUL

struct table_header {
  uint64_t magic;
  uint64_t case_count;
  uint64_t window_count;
  uint64_t deny_frame; /* PTE reads from this 4 KiB frame fail PMP, 0 for none */
  uint64_t watchdog_ticks;
  uint64_t reserved[3];
};

struct table_case {
  uint64_t satp;
  uint64_t entry; /* mepc: a probe, or the fetch address itself */
  uint64_t address;
  uint64_t tag;
  uint64_t page;
  uint64_t priv;
  uint64_t flags;
  uint64_t reserved;
};

struct table_window {
  uint64_t base;
  uint64_t size;
};

struct run {
  uint64_t mepc;
  uint64_t mstatus;
  uint64_t a1;
  uint64_t a2;
  uint64_t a3;
  uint64_t cause;
  uint64_t tval;
  uint64_t value;
  uint64_t epc;
  uint64_t status;
};

extern struct table_header bg_case_table;
extern void bg_enter(struct run *run);

/* UART */
static void put_char(char c) {
  volatile uint8_t *uart = (volatile uint8_t *)UART_BASE;
  while (!(uart[UART_LSR] & UART_LSR_THRE)) {
  }
  uart[0] = (uint8_t)c;
}

static void put_string(const char *text) {
  while (*text) put_char(*text++);
}

static void put_hex(uint64_t value) {
  static const char digits[] = "0123456789abcdef";
  int shift = 60;
  while (shift > 0 && !((value >> shift) & 0xf)) shift -= 4;
  for (; shift >= 0; shift -= 4) put_char(digits[(value >> shift) & 0xf]);
}

static void put_field(uint64_t value) {
  put_char(' ');
  put_hex(value);
}

#ifdef BG_SPIKE
/* HTIF
   Spike has no test device. The host polls tohost, and an odd value ends the
   run with the exit status in the upper bits. */
volatile uint64_t tohost __attribute__((aligned(64)));
volatile uint64_t fromhost __attribute__((aligned(64)));

static void finish(uint32_t code) {
  uint64_t status = code == TEST_PASS ? 0 : code >> 16;
  tohost = (status << 1) | 1;
  for (;;) {
  }
}
#else
static void finish(uint32_t code) {
  *(volatile uint32_t *)TEST_DEVICE = code;
  for (;;) {
  }
}
#endif

void bg_fatal(uint64_t cause, uint64_t epc, uint64_t tval) {
  put_string("F");
  put_field(cause);
  put_field(epc);
  put_field(tval);
  put_char('\n');
  finish((1u << 16) | TEST_FAIL);
}

/* PMP
   Entry 0 denies the chosen frame to S and U mode (and so to their page-table
   walks), entry 1 opens everything else. Without an entry that matches, QEMU
   denies every S and U access. */
static void pmp_setup(uint64_t deny_frame) {
  uint64_t everything = ~0UL >> 10;
  if (deny_frame) {
    uint64_t frame = (deny_frame >> 2) | 0x1ff;
    __asm__ volatile("csrw pmpaddr0, %0" ::"r"(frame));
    __asm__ volatile("csrw pmpaddr1, %0" ::"r"(everything));
    __asm__ volatile("csrw pmpcfg0, %0" ::"r"(PMP_NAPOT | ((PMP_NAPOT | PMP_RWX) << 8)));
  } else {
    __asm__ volatile("csrw pmpaddr0, %0" ::"r"(everything));
    __asm__ volatile("csrw pmpcfg0, %0" ::"r"(PMP_NAPOT | PMP_RWX));
  }
}

static void watchdog_arm(uint64_t ticks) {
  volatile uint64_t *mtime = (volatile uint64_t *)CLINT_MTIME;
  volatile uint64_t *mtimecmp = (volatile uint64_t *)CLINT_MTIMECMP;
  *mtimecmp = *mtime + ticks;
}

static void watchdog_disarm(void) { *(volatile uint64_t *)CLINT_MTIMECMP = ~0UL; }

static void satp_write(uint64_t satp) {
  __asm__ volatile("csrw satp, %0" ::"r"(satp) : "memory");
  bg_sfence_vma(BG_FENCE_ALL, 0, 0);
}

/* CASES */
static void run_case(uint64_t index, const struct table_case *entry, uint64_t ticks) {
  struct run run = {0};
  run.mepc = entry->entry;
  run.mstatus = entry->priv << MSTATUS_MPP_SHIFT;
  if (entry->flags & FLAG_SUM) run.mstatus |= MSTATUS_SUM;
  if (entry->flags & FLAG_MXR) run.mstatus |= MSTATUS_MXR;
  run.a1 = entry->address;
  run.a2 = entry->tag;
  run.a3 = entry->page;

  satp_write(entry->satp);
  watchdog_arm(ticks);
  bg_enter(&run);
  watchdog_disarm();
  satp_write(0);

  put_string("R");
  put_field(index);
  put_field(run.cause);
  put_field(run.tval);
  put_field(run.value);
  put_field(bg_cause_fault(run.cause));
  put_field(bg_satp_translates(entry->satp));
  put_char('\n');
}

/* STORE SCAN
   Every store writes a tag word, so the frames a store really reached can be
   listed after the run without trusting any translation. */
static void scan_window(const struct table_window *window) {
  for (uint64_t address = window->base; address < window->base + window->size; address += 8) {
    uint64_t word = *(volatile uint64_t *)address;
    if ((word >> TAG_SHIFT) == TAG_MAGIC) {
      put_string("S");
      put_field(address);
      put_field(word);
      put_char('\n');
    }
  }
}

void bg_main(void) {
  const struct table_header *header = &bg_case_table;
  const struct table_case *cases = (const struct table_case *)(header + 1);
  const struct table_window *windows =
      (const struct table_window *)(cases + header->case_count);

  if (header->magic != TABLE_MAGIC) {
    put_string("F bad case table\n");
    finish((2u << 16) | TEST_FAIL);
  }

  pmp_setup(header->deny_frame);
  watchdog_disarm();
  __asm__ volatile("csrw mie, %0" ::"r"(MIE_MTIE));

  for (uint64_t index = 0; index < header->case_count; index++)
    run_case(index, &cases[index], header->watchdog_ticks);

  for (uint64_t index = 0; index < header->window_count; index++) scan_window(&windows[index]);

  put_string("E\n");
  finish(TEST_PASS);
}
