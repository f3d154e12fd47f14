// MMU array fault injection (msafeinj array IDs 4-7: instruction micro-TLB, data micro-TLB, L2
// TLB, walk cache), single- and double-bit, under Sv39 in S mode. Written from doc/units/mmu.rst
// ("Error protection and fault injection"), doc/units/safety.rst and doc/registers.rst: the next
// entry written into the armed array is stored with the chosen bits of its stored word inverted;
// the check code finds it the first time the entry is read, the entry is invalidated and the
// translation is read again (from the L2 TLB or by a walk), so the access completes with the
// right result; one corrected record names the source, the entry and the code syndrome (the XOR
// of the columns of the flipped bits).
//
// Each injection starts from empty structures (SFENCE.VMA x0, x0; the kernel's 1 GiB page is
// translated again before the injection is armed), arms through an M-mode service, maps a page
// at a fresh virtual address, and then makes the armed array write a new entry: a load (data
// micro-TLB, walk cache) or a fetch (instruction micro-TLB) of that page, or a load whose walk
// fills the L2 TLB followed by a fetch of the same page, which probes that set. Checks: the
// value loaded or returned by the fetched code, FIRED set and ARM clear, exactly one record of
// the source with severity corrected, count 1, the syndrome and an entry index inside the
// array, and no uncorrected, fatal or hardware-error state. Spike has no model of the safety
// CSRs: the program is self-checking, runs with the Spike comparison off, and ends at once on
// Spike (marchid nonzero; this core reads 0).
#include "elm_vm.h"
#include "../../../sw/elm_safety.c"

#define VA_BASE 0x100000000ull  // root index 4: one 2 MiB region per trial
#define DATA_FLAGS (PTE_R | PTE_W | PTE_AD)
#define CODE_FLAGS (PTE_R | PTE_X | PTE_AD)
#define CODE_VALUE 0x2a5
#define DATA_VALUE 0x0123456789abcdefull

// M-mode services (a7 of an ECALL from S mode).
#define SVC_INJECT 0x100  // a0 array, a1 BIT0, a2 DOUBLE, a3 BIT1
#define SVC_STATE 0x101   // a0 = msafeinj, a1 = msafestat
#define SVC_FIND 0x102    // a0 source: a0 = record index or -1, the record in m_rec
#define SVC_CLEAR 0x103   // free every record, clear the flags

// Stored-word widths (entry bits, then 7 check bits; doc/units/mmu.rst, "Stored words").
#define TLB_DATA_BITS 95
#define WC_DATA_BITS 80
#define CHECK_BITS 7

// Largest entry index per array (Application sizes; Management's are smaller).
#define ITLB_MAX 16
#define DTLB_MAX 32
#define L2TLB_MAX 1024
#define WC_MAX 16

static struct elm_safety_record m_rec;
static unsigned trial;

static int m_service(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)tval;
  if (cause != CAUSE_ECALL_S) {
    return 0;
  }
  switch (regs[REG_A7]) {
    case SVC_INJECT:
      elm_safety_inject((unsigned)regs[REG_A0], (unsigned)regs[REG_A1], (int)regs[12],
                        (unsigned)regs[13]);
      break;
    case SVC_STATE:
      regs[REG_A0] = ELM_SAFETY_CSR_READ(ELM_CSR_MSAFEINJ);
      regs[REG_A1] = elm_safety_status();
      break;
    case SVC_FIND:
      regs[REG_A0] = (uint64_t)(int64_t)elm_safety_find_record((unsigned)regs[REG_A0], &m_rec);
      break;
    case SVC_CLEAR:
      elm_safety_clear(ELM_MSAFECLR_REC_ALL, ELM_MSAFECLR_OVERFLOW | ELM_MSAFECLR_MERGED);
      break;
    default:
      return 0;
  }
  CSRW(mepc, epc + 4);
  return 1;
}

static uint64_t svc(uint64_t fn, uint64_t a0, uint64_t a1, uint64_t a2, uint64_t a3,
                    uint64_t *out1)
{
  register uint64_t r0 __asm__("a0") = a0;
  register uint64_t r1 __asm__("a1") = a1;
  register uint64_t r2 __asm__("a2") = a2;
  register uint64_t r3 __asm__("a3") = a3;
  register uint64_t r7 __asm__("a7") = fn;
  __asm__ volatile("ecall" : "+r"(r0), "+r"(r1) : "r"(r2), "r"(r3), "r"(r7) : "memory");
  if (out1) {
    *out1 = r1;
  }
  return r0;
}

// Column of stored-word bit i of the code: data bits take, in order, the 7-bit values with at
// least two bits set; check bit j has the column 1 << j.
static unsigned column(unsigned i, unsigned data_bits)
{
  if (i >= data_bits) {
    return 1u << (i - data_bits);
  }
  unsigned n = 0;
  for (unsigned v = 3; v < 128; v++) {
    if (__builtin_popcount(v) >= 2) {
      if (n == i) {
        return v;
      }
      n++;
    }
  }
  return 0;
}

static uint64_t *root;
static uint64_t *data_page;
static uint64_t *code_page;

// A fresh 2 MiB region per trial, whose page is mapped (to the data page or the code page) only
// after the injection is armed: a speculative access that runs ahead of the arming ECALL finds
// no translation and can write no entry, so the first entry written for the page is the
// injected one. SFENCE.VMA of the page orders the PTE store before the access.
static uint64_t next_alias(void)
{
  uint64_t va = VA_BASE + (uint64_t)trial * MEGA_SIZE + ((uint64_t)trial & 7) * PAGE_SIZE;
  trial++;
  return va;
}

static void map_alias(uint64_t va, uint64_t *frame, uint64_t flags)
{
  vm_map(root, va, (uint64_t)(uintptr_t)frame, 0, flags);
  vm_sfence_va(va);
}

// The page of a finished trial is unmapped: a later speculative access to it (a jump predicted
// to its old target) faults and fills nothing, so it cannot take a later injection.
static void unmap_alias(uint64_t va)
{
  *vm_pte(root, va, 0) = 0;
  vm_sfence_va(va);
}

// Empty TLBs and walk cache, then translate the kernel page again before arming (so that the
// next entry written belongs to the access under test).
static void fresh_structures(void)
{
  vm_sfence_all();
  __asm__ volatile("" ::: "memory");
  (void)*(volatile uint64_t *)(uintptr_t)&data_page[1];
}

// The record of one injection, checked and freed.
static void check_record(unsigned src, unsigned syndrome, uint64_t max_index, uint64_t code)
{
  uint64_t stat;
  uint64_t inj = svc(SVC_STATE, 0, 0, 0, 0, &stat);
  vm_check((inj & ELM_MSAFEINJ_FIRED) != 0, code + 1);
  vm_check((inj & ELM_MSAFEINJ_ARM) == 0, code + 2);
  int64_t k = (int64_t)svc(SVC_FIND, src, 0, 0, 0, 0);
  vm_check(k >= 0, code + 3);
  vm_check(m_rec.valid && m_rec.source == src, code + 4);
  vm_check(m_rec.severity == ELM_SAFETY_SEV_CORRECTED, code + 5);
  vm_check(m_rec.count == 1, code + 6);
  vm_check(m_rec.syndrome == syndrome, code + 7);
  vm_check(m_rec.addr < max_index, code + 8);
  // Only this record; nothing uncorrected, fatal or pending.
  vm_check((stat & ELM_MSAFESTAT_REC_VALID_MASK) == (1ull << k), code + 9);
  vm_check((stat & (ELM_MSAFESTAT_OVERFLOW | ELM_MSAFESTAT_MERGED | ELM_MSAFESTAT_HW_ERR_PENDING |
                    ELM_MSAFESTAT_FAULT_UNCORR | ELM_MSAFESTAT_FAULT_FATAL |
                    ELM_MSAFESTAT_SAFE_REQ)) == 0,
           code + 10);
  svc(SVC_CLEAR, 0, 0, 0, 0, 0);
  svc(SVC_STATE, 0, 0, 0, 0, &stat);
  vm_check((stat & ELM_MSAFESTAT_REC_VALID_MASK) == 0, code + 11);
}

static void arm(unsigned array, unsigned bit0, int dbl, unsigned bit1)
{
  svc(SVC_INJECT, array, bit0, (uint64_t)dbl, bit1, 0);
}

static unsigned syndrome_of(unsigned bit0, int dbl, unsigned bit1, unsigned data_bits)
{
  unsigned s = column(bit0, data_bits);
  if (dbl) {
    s ^= column(bit1, data_bits);
  }
  return s;
}

// Data micro-TLB (ID 5): the refill of a load's page.
static void trial_dtlb(unsigned bit0, int dbl, unsigned bit1, uint64_t code)
{
  uint64_t va = next_alias();
  fresh_structures();
  arm(ELM_SAFETY_SRC_DTLB, bit0, dbl, bit1);
  map_alias(va, data_page, DATA_FLAGS);
  VM_EXPECT_VALUE(vm_ld(va + 16), DATA_VALUE, code);
  VM_EXPECT_VALUE(vm_ld(va + 24), ~DATA_VALUE, code + 12);
  unmap_alias(va);
  check_record(ELM_SAFETY_SRC_DTLB, syndrome_of(bit0, dbl, bit1, TLB_DATA_BITS), DTLB_MAX, code);
}

// Instruction micro-TLB (ID 4): the refill of a fetch's page.
static void trial_itlb(unsigned bit0, int dbl, unsigned bit1, uint64_t code)
{
  uint64_t va = next_alias();
  fresh_structures();
  arm(ELM_SAFETY_SRC_ITLB, bit0, dbl, bit1);
  map_alias(va, code_page, CODE_FLAGS);
  VM_EXPECT_VALUE(vm_exec(va), CODE_VALUE, code);
  VM_EXPECT_VALUE(vm_exec(va), CODE_VALUE, code + 12);
  unmap_alias(va);
  check_record(ELM_SAFETY_SRC_ITLB, syndrome_of(bit0, dbl, bit1, TLB_DATA_BITS), ITLB_MAX, code);
}

// L2 TLB (ID 6): the fill of a load's walk, read by the probe of the fetch of that page (the
// instruction micro-TLB does not hold it).
static void trial_l2tlb(unsigned bit0, int dbl, unsigned bit1, uint64_t code)
{
  uint64_t va = next_alias();
  fresh_structures();
  arm(ELM_SAFETY_SRC_L2TLB, bit0, dbl, bit1);
  map_alias(va, code_page, CODE_FLAGS);
  VM_EXPECT_VALUE(vm_lw(va), code_page[0] & 0xffffffffull, code);
  VM_EXPECT_VALUE(vm_exec(va), CODE_VALUE, code + 12);
  VM_EXPECT_VALUE(vm_exec(va), CODE_VALUE, code + 13);
  unmap_alias(va);
  check_record(ELM_SAFETY_SRC_L2TLB, syndrome_of(bit0, dbl, bit1, TLB_DATA_BITS), L2TLB_MAX, code);
}

// Walk cache (ID 7): the level-2 pointer that a load's walk from the root reads.
static void trial_wc(unsigned bit0, int dbl, unsigned bit1, uint64_t code)
{
  uint64_t va = next_alias();
  fresh_structures();
  arm(ELM_SAFETY_SRC_WALK_CACHE, bit0, dbl, bit1);
  map_alias(va, data_page, DATA_FLAGS);
  VM_EXPECT_VALUE(vm_ld(va + 16), DATA_VALUE, code);
  VM_EXPECT_VALUE(vm_ld(va + 24), ~DATA_VALUE, code + 12);
  unmap_alias(va);
  check_record(ELM_SAFETY_SRC_WALK_CACHE, syndrome_of(bit0, dbl, bit1, WC_DATA_BITS), WC_MAX, code);
}

VM_S_HOOK_FIXUP

static void s_main(void)
{
  root = vm_alloc();
  data_page = vm_alloc();
  code_page = vm_alloc();
  vm_map_kernel(root);
  data_page[2] = DATA_VALUE;
  data_page[3] = ~DATA_VALUE;
  vm_code_page(code_page, CODE_VALUE);
  CSRW(satp, VM_SATP(1, root));
  vm_sfence_all();
  // The code's check columns: c(0) = 0x03, c(1) = 0x05, c(2) = 0x06, c(3) = 0x07, c(4) = 0x09.
  vm_check(column(0, 95) == 0x03 && column(2, 95) == 0x06 && column(4, 95) == 0x09, 0x10);
  vm_check(column(95, 95) == 0x01 && column(101, 95) == 0x40, 0x11);
  // Single-bit errors: an entry bit (PPN, VPN, ASID) and a check bit; double-bit errors.
  trial_dtlb(12, 0, 0, 0x100);
  trial_dtlb(97, 0, 0, 0x120);
  trial_dtlb(20, 1, 80, 0x140);
  trial_itlb(7, 0, 0, 0x200);
  trial_itlb(30, 1, 99, 0x220);
  trial_l2tlb(70, 0, 0, 0x300);
  trial_l2tlb(6, 1, 55, 0x320);
  trial_wc(10, 0, 0, 0x400);
  trial_wc(84, 0, 0, 0x420);
  trial_wc(50, 1, 62, 0x440);
  vm_check(vm_traps == 0, 0x12);
  vm_s_exit(0);
}

static uint64_t read_marchid(void)
{
  uint64_t v;
  __asm__ volatile("csrr %0, marchid" : "=r"(v));
  return v;
}

int main(void)
{
  if (read_marchid() != 0) {
    return 0;
  }
  elm_safety_clear(ELM_MSAFECLR_REC_ALL, ELM_MSAFECLR_OVERFLOW | ELM_MSAFECLR_MERGED);
  vm_m_hook = m_service;
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
