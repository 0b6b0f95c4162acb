// Sv39 and Sv48 cross-check program for the virt machine, run in M-mode
#include <stdint.h>

struct xc_pte {
  uint64_t address;
  uint64_t value;
};

struct xc_space {
  uint64_t mode;
  uint64_t asid;
  uint64_t root_ppn;
};

struct xc_access {
  uint64_t va;
  uint8_t space;
  uint8_t kind;
  uint8_t user;
  uint8_t sum;
  uint8_t mxr;
};

struct xc_result {
  uint64_t cause;
  uint64_t loaded;
};

#include "xcheck_case.h"

#define COUNT(array) (sizeof(array) / sizeof((array)[0]))

#define UART_BASE   0x10000000UL
#define UART_LSR    5
#define UART_THRE   0x20
#define TEST_DEVICE 0x100000UL
#define TEST_PASS   0x5555

#define SATP_MODE_LSB  60
#define SATP_ASID_LSB  44
#define KIND_LOAD      0
#define KIND_STORE     1
#define KIND_FETCH     2
#define MSTATUS_MPP    (3ULL << 11)
#define MSTATUS_MPP_S  (1ULL << 11)
#define MSTATUS_SUM    (1ULL << 18)
#define MSTATUS_MXR    (1ULL << 19)
#define CAUSE_ECALL_U  8
#define CAUSE_ECALL_S  9
#define PMP_TOR_RWX    0x0fULL

// Each 8-byte text slot is "lui a1, slot" then "ecall", so a fetch reports the
// slot it ran and a load of the slot reads it back in the same form
#define SLOT_LUI_A1    0x5b7ULL
#define SLOT_ECALL     (0x73ULL << 32)
#define SLOT_FIELD     0xfffff000ULL
#define NO_ADDRESS     (~0ULL)

// Store markers have bits above the physical address width set, so they never
// equal a word's own address.
#define MARKER 0xc0de000000000000ULL

#define csr_write(name, value) asm volatile("csrw " #name ", %0" : : "r"(value))
#define csr_set(name, bits)    asm volatile("csrs " #name ", %0" : : "r"(bits))
#define csr_clear(name, bits)  asm volatile("csrc " #name ", %0" : : "r"(bits))

extern struct xc_result xc_run(uint64_t va, uint64_t marker, uint64_t entry);
extern char stub_page[];
extern char xc_stub_load[];
extern char xc_stub_store[];

static void put_char(char c) {
  volatile uint8_t *uart = (volatile uint8_t *)UART_BASE;
  while (!(uart[UART_LSR] & UART_THRE)) {
  }
  uart[0] = (uint8_t)c;
}

static void put_string(const char *text) {
  while (*text) put_char(*text++);
}

static void put_decimal(uint64_t value) {
  char digits[20];
  int count = 0;
  do {
    digits[count++] = (char)('0' + value % 10);
    value /= 10;
  } while (value);
  while (count) put_char(digits[--count]);
}

static void put_hex(uint64_t value) {
  for (int shift = 60; shift >= 0; shift -= 4) put_char("0123456789abcdef"[(value >> shift) & 0xf]);
}

static void put_result(uint64_t index, const char *kind, uint64_t value, int hex) {
  put_string("X ");
  put_decimal(index);
  put_char(' ');
  put_string(kind);
  put_char(' ');
  if (hex) put_hex(value);
  else put_decimal(value);
  put_char('\n');
}

// Rewritten before every access, because it also undoes anything a walk
// might have changed
static void write_tables(void) {
  for (unsigned t = 0; t < COUNT(xc_table_ppns); t++) {
    volatile uint64_t *page = (volatile uint64_t *)(xc_table_ppns[t] << 12);
    for (unsigned word = 0; word < 512; word++) page[word] = 0;
  }
  for (unsigned p = 0; p < COUNT(xc_ptes); p++) *(volatile uint64_t *)xc_ptes[p].address = xc_ptes[p].value;
  asm volatile("fence rw, rw" ::: "memory");
}

// Data words hold their own address, text words their slot
static uint64_t own_word(uint64_t address) {
  if (address >= XC_TEXT_BASE && address < XC_TEXT_END)
    return SLOT_ECALL | ((address - XC_TEXT_BASE) / 8) << 12 | SLOT_LUI_A1;
  return address;
}

// Physical address of the word a load read or a fetch ran
static uint64_t word_address(uint64_t value) {
  uint64_t address;
  if ((value & ~SLOT_FIELD) == (SLOT_ECALL | SLOT_LUI_A1)) {
    address = XC_TEXT_BASE + ((value & SLOT_FIELD) >> 12) * 8;
    return address < XC_TEXT_END ? address : NO_ADDRESS;
  }
  return value >= XC_DATA_BASE && value < XC_DATA_END && value % 8 == 0 ? value : NO_ADDRESS;
}

static void fill_region(uint64_t base, uint64_t end) {
  for (uint64_t address = base; address < end; address += 8) *(volatile uint64_t *)address = own_word(address);
}

// Finds the word a store wrote and restores it
static int scan_region(uint64_t base, uint64_t end, uint64_t marker, uint64_t *found) {
  int hits = 0;
  for (uint64_t address = base; address < end; address += 8) {
    volatile uint64_t *word = (volatile uint64_t *)address;
    uint64_t own = own_word(address);
    if (*word != own) {
      if (*word == marker) {
        *found = address;
        hits++;
      }
      *word = own;
    }
  }
  return hits;
}

static int find_marker(uint64_t marker, uint64_t *found) {
  return scan_region(XC_DATA_BASE, XC_DATA_END, marker, found) +
         scan_region(XC_TEXT_BASE, XC_TEXT_END, marker, found);
}

static void run_access(unsigned index, const struct xc_access *access) {
  const struct xc_space *space = &xc_spaces[access->space];
  uint64_t marker = MARKER | index;
  uint64_t code_va = access->user ? XC_CODE_U_VA : XC_CODE_S_VA;
  char *stub = access->kind == KIND_STORE ? xc_stub_store : xc_stub_load;
  uint64_t target = access->kind == KIND_FETCH ? access->va : code_va + (uint64_t)(stub - stub_page);
  uint64_t status = 0;
  struct xc_result result;

  // Tables and translation
  write_tables();
  csr_write(satp, space->mode << SATP_MODE_LSB | space->asid << SATP_ASID_LSB | space->root_ppn);
  asm volatile("sfence.vma zero, zero" ::: "memory");
  asm volatile("fence.i" ::: "memory");

  // Target mode and status bits
  if (!access->user) status |= MSTATUS_MPP_S;
  if (access->sum) status |= MSTATUS_SUM;
  if (access->mxr) status |= MSTATUS_MXR;
  csr_clear(mstatus, MSTATUS_MPP | MSTATUS_SUM | MSTATUS_MXR);
  csr_set(mstatus, status);

  result = xc_run(access->va, marker, target);

  csr_write(satp, 0);
  asm volatile("sfence.vma zero, zero" ::: "memory");

  // Report
  if (result.cause != (access->user ? CAUSE_ECALL_U : CAUSE_ECALL_S)) {
    put_result(index, "CAUSE", result.cause, 0);
  } else if (access->kind != KIND_STORE) {
    // A fetch leaves the lui result in a1, a load the whole word
    uint64_t word = result.loaded;
    if (access->kind == KIND_FETCH) word = word & 0xfffULL ? NO_ADDRESS : word | SLOT_ECALL | SLOT_LUI_A1;
    uint64_t address = word_address(word);
    if (address != NO_ADDRESS) put_result(index, "PA", address, 1);
    else put_result(index, "LOST", 0, 0);
  } else {
    uint64_t found = 0;
    if (find_marker(marker, &found) == 1) put_result(index, "PA", found, 1);
    else put_result(index, "LOST", 0, 0);
  }
}

int main(void) {
  // PMP entry 1 opens RAM to S and U. A page-table read anywhere else then
  // fails its PMP check and raises the access fault that the testbench
  // memory gives with DECERR.
  csr_write(pmpaddr0, XC_RAM_BASE >> 2);
  csr_write(pmpaddr1, XC_RAM_END >> 2);
  csr_write(pmpcfg0, PMP_TOR_RWX << 8);

  fill_region(XC_DATA_BASE, XC_DATA_END);
  fill_region(XC_TEXT_BASE, XC_TEXT_END);
  for (unsigned i = 0; i < COUNT(xc_accesses); i++) run_access(i, &xc_accesses[i]);
  put_string("X DONE\n");

  *(volatile uint32_t *)TEST_DEVICE = TEST_PASS;
  return 0;
}
