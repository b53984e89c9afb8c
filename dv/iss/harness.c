/* Runs the accesses listed in the case table and prints one result line per access */

#include <stdint.h>

#define CASE_TABLE 0x81000000UL
#define CASE_MAGIC 0x50474f4953530001ULL
#define UART_BASE 0x10000000UL
#define TEST_FINISHER 0x00100000UL

#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPRV (1ULL << 17)
#define MSTATUS_SUM (1ULL << 18)
#define MSTATUS_MXR (1ULL << 19)
#define MSTATUS_MPV (1ULL << 39)
#define MSTATUS_KEEP_MASK (~((3ULL << MSTATUS_MPP_SHIFT) | MSTATUS_MPRV | MSTATUS_SUM | \
                            MSTATUS_MXR | MSTATUS_MPV))
#define HSTATUS_SPVP (1ULL << 8)

enum access_kind { ACCESS_LOAD, ACCESS_STORE, ACCESS_AMO, ACCESS_EXEC };
enum probe_kind { PROBE_HLVX = 3, PROBE_HLV = 4, PROBE_HSV = 5 };

/* One access with the CSR values it runs under; the layout matches the generator */
struct access_case {
  uint64_t satp;
  uint64_t vsatp;
  uint64_t hgatp;
  uint64_t mstatus_bits;
  uint64_t vsstatus;
  uint64_t menvcfg;
  uint64_t henvcfg;
  uint64_t priv;
  uint64_t virt;
  uint64_t access;
  uint64_t hlvx;
  uint64_t vaddr;
  uint64_t readback;
  uint64_t value;
  uint64_t reserved[2];
};

struct case_header {
  uint64_t magic;
  uint64_t count;
  uint64_t reserved[6];
  struct access_case cases[];
};

struct trap_record {
  uint64_t valid;
  uint64_t cause;
  uint64_t tval;
  uint64_t tval2;
  uint64_t tinst;
};

extern volatile struct trap_record trap_record;
uint64_t probe_data(uint64_t vaddr, uint64_t mstatus, uint64_t kind, uint64_t value);
uint64_t probe_fetch(uint64_t vaddr, uint64_t mstatus, uint64_t virt, uint64_t priv);
void clear_mpv(void);

#define CSR_WRITE(csr, value) __asm__ volatile("csrw " #csr ", %0" : : "r"(value) : "memory")
#define CSR_READ(csr)                                              \
  ({                                                               \
    uint64_t value_;                                               \
    __asm__ volatile("csrr %0, " #csr : "=r"(value_) : : "memory"); \
    value_;                                                        \
  })

static void uart_putc(char c) {
  volatile uint8_t *uart = (volatile uint8_t *)UART_BASE;
  while (!(uart[5] & 0x20)) {
  }
  uart[0] = (uint8_t)c;
}

static void uart_puts(const char *text) {
  while (*text) {
    uart_putc(*text++);
  }
}

static void uart_hex(uint64_t value) {
  uart_putc(' ');
  for (int shift = 60; shift >= 0; shift -= 4) {
    uart_putc("0123456789abcdef"[(value >> shift) & 0xf]);
  }
}

static void flush_translations(void) {
  __asm__ volatile(
      "sfence.vma\n"
      "hfence.gvma\n"
      "hfence.vvma\n"
      :
      :
      : "memory");
}

static void run_case(uint64_t index, const struct access_case *c) {
  uint64_t mstatus;
  uint64_t hstatus;
  uint64_t result;
  uint64_t readback = 0;
  struct trap_record record;

  CSR_WRITE(0x30a, c->menvcfg);
  CSR_WRITE(0x60a, c->henvcfg);
  CSR_WRITE(satp, c->satp);
  CSR_WRITE(0x680, c->hgatp);
  CSR_WRITE(0x280, c->vsatp);
  CSR_WRITE(0x200, c->vsstatus);
  hstatus = CSR_READ(0x600) & ~HSTATUS_SPVP;
  CSR_WRITE(0x600, hstatus | (c->priv ? HSTATUS_SPVP : 0));
  flush_translations();

  mstatus = CSR_READ(mstatus) & MSTATUS_KEEP_MASK;
  mstatus |= c->mstatus_bits & (MSTATUS_SUM | MSTATUS_MXR);
  mstatus |= (c->priv & 1) << MSTATUS_MPP_SHIFT;

  /* Virtualized data accesses use the hypervisor load and store instructions,
     with hstatus.SPVP as their privilege, because mstatus.MPV cannot be set. */
  clear_mpv();
  if (c->access == ACCESS_EXEC) {
    mstatus &= ~MSTATUS_MPV;
    if (c->virt) {
      mstatus = (mstatus & ~(3ULL << MSTATUS_MPP_SHIFT)) | (1ULL << MSTATUS_MPP_SHIFT);
    }
    result = probe_fetch(c->vaddr, mstatus, c->virt, c->priv);
  } else if (c->hlvx) {
    result = probe_data(c->vaddr, mstatus, PROBE_HLVX, 0);
  } else if (c->virt) {
    result = probe_data(c->vaddr, mstatus, c->access == ACCESS_LOAD ? PROBE_HLV : PROBE_HSV,
                        c->value);
  } else {
    result = probe_data(c->vaddr, mstatus | MSTATUS_MPRV, c->access, c->value);
  }
  record.valid = trap_record.valid;
  record.cause = trap_record.cause;
  record.tval = trap_record.tval;
  record.tval2 = trap_record.tval2;
  record.tinst = trap_record.tinst;
  clear_mpv();
  if (!record.valid && c->readback) {
    readback = *(volatile uint64_t *)c->readback;
  }

  uart_puts("R");
  uart_hex(index);
  uart_hex(record.valid);
  uart_hex(record.valid ? record.cause : 0);
  uart_hex(record.valid ? record.tval : 0);
  uart_hex(record.valid ? record.tval2 : 0);
  uart_hex(record.valid ? record.tinst : 0);
  uart_hex(result);
  uart_hex(readback);
  uart_puts("\n");
}

void harness_main(void) {
  const struct case_header *header = (const struct case_header *)CASE_TABLE;

  uart_puts("HARNESS misa");
  uart_hex(CSR_READ(misa));
  uart_puts("\n");
  if (header->magic != CASE_MAGIC) {
    uart_puts("NO CASES\n");
  } else {
    for (uint64_t index = 0; index < header->count; index++) {
      run_case(index, &header->cases[index]);
    }
  }

  CSR_WRITE(satp, 0);
  CSR_WRITE(0x680, 0);
  uart_puts("END\n");
  *(volatile uint32_t *)TEST_FINISHER = 0x5555;
}
