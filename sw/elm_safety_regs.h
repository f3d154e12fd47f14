/*
 * elm_safety_regs.h: custom machine-mode CSRs of the Elmwood-CPU safety unit.
 *
 * Addresses and fields as doc/registers.rst and doc/units/safety.rst define them. The registers
 * are CSRs in the custom machine-level read/write range 0x7C0-0x7FF, reached with the Zicsr
 * instructions from M mode only; every other privilege level, a write to a read-only register
 * and an address 0x7CB-0x7FF raise an illegal-instruction exception.
 */
#ifndef ELM_SAFETY_REGS_H
#define ELM_SAFETY_REGS_H

/* ---- Addresses ------------------------------------------------------------------------------ */
#define ELM_CSR_MSAFESTAT 0x7C0 /* RO  status */
#define ELM_CSR_MSAFECLR  0x7C1 /* WO  clear command, reads 0 */
#define ELM_CSR_MSAFESEL  0x7C2 /* RW  record select */
#define ELM_CSR_MSAFEINFO 0x7C3 /* RO  selected record: valid, severity, source, syndrome, count */
#define ELM_CSR_MSAFEADDR 0x7C4 /* RO  selected record: address */
#define ELM_CSR_MSAFEINJ  0x7C5 /* RW  fault-injection control */
#define ELM_CSR_MSAFEBTO  0x7C6 /* RW  bus response timeout (core cycles, 0 = off) */
#define ELM_CSR_MSAFEWDT  0x7C7 /* RW  watchdog timeout (reference cycles, 0 = off) */
#define ELM_CSR_MSAFECTL  0x7C8 /* RW  control */
#define ELM_CSR_MSAFEINJX 0x7C9 /* RW  integer register-file injection */
#define ELM_CSR_MSAFEINJF 0x7CA /* RW  FP register-file injection */

#define ELM_SAFETY_NUM_RECORDS 8

/* ---- msafestat ------------------------------------------------------------------------------ */
#define ELM_MSAFESTAT_REC_VALID_MASK 0xFFull           /* [7:0] valid bit of record k */
#define ELM_MSAFESTAT_OVERFLOW       (1ull << 8)       /* an event found no free record */
#define ELM_MSAFESTAT_MERGED         (1ull << 9)       /* an event joined a waiting event of
                                                          its source (counted in its record) */
#define ELM_MSAFESTAT_DROPPED        ELM_MSAFESTAT_MERGED /* same bit (merged) */
#define ELM_MSAFESTAT_WDT_EXPIRED    (1ull << 10)      /* the commit watchdog expired */
#define ELM_MSAFESTAT_HW_ERR_PENDING (1ull << 11)      /* hardware-error exception requested */
#define ELM_MSAFESTAT_FAULT_CORR     (1ull << 12)      /* fault_corrected_o */
#define ELM_MSAFESTAT_FAULT_UNCORR   (1ull << 13)      /* fault_uncorrected_o */
#define ELM_MSAFESTAT_FAULT_FATAL    (1ull << 14)      /* fault_fatal_o */
#define ELM_MSAFESTAT_SAFE_REQ       (1ull << 15)      /* safe state requested */
#define ELM_MSAFESTAT_SAFE_GRANT     (1ull << 16)      /* safe_state_grant_o */
#define ELM_MSAFESTAT_FATAL_LATCHED  (1ull << 17)      /* fatal safe-state request latched */

/* ---- msafeclr (write 1 to clear) ------------------------------------------------------------ */
#define ELM_MSAFECLR_REC(k)    (1ull << (k))          /* free record k */
#define ELM_MSAFECLR_REC_ALL   0xFFull
#define ELM_MSAFECLR_OVERFLOW  (1ull << 8)
#define ELM_MSAFECLR_MERGED    (1ull << 9)
#define ELM_MSAFECLR_DROPPED   ELM_MSAFECLR_MERGED    /* same bit (merged) */
#define ELM_MSAFECLR_WDT       (1ull << 10)

/* ---- msafesel ------------------------------------------------------------------------------- */
#define ELM_MSAFESEL_MASK 0x7ull

/* ---- msafeinfo ------------------------------------------------------------------------------ */
#define ELM_MSAFEINFO_VALID       (1ull << 0)
#define ELM_MSAFEINFO_SEV_SHIFT   2
#define ELM_MSAFEINFO_SEV_MASK    0x3ull
#define ELM_MSAFEINFO_SRC_SHIFT   8
#define ELM_MSAFEINFO_SRC_MASK    0x1Full
#define ELM_MSAFEINFO_SYN_SHIFT   16
#define ELM_MSAFEINFO_SYN_MASK    0xFFull
#define ELM_MSAFEINFO_COUNT_SHIFT 32
#define ELM_MSAFEINFO_COUNT_MASK  0xFFFFull           /* saturates at 65535 */

/* ---- msafeaddr ------------------------------------------------------------------------------ */
#define ELM_MSAFEADDR_MASK 0x00FFFFFFFFFFFFFFull       /* [55:0] */

/* ---- msafeinj ------------------------------------------------------------------------------- */
#define ELM_MSAFEINJ_ARM        (1ull << 0)
#define ELM_MSAFEINJ_DOUBLE     (1ull << 1)
#define ELM_MSAFEINJ_FIRED      (1ull << 2)            /* read only */
#define ELM_MSAFEINJ_ARRAY_SHIFT 8
#define ELM_MSAFEINJ_ARRAY_MASK  0xFull
#define ELM_MSAFEINJ_BIT0_SHIFT  16
#define ELM_MSAFEINJ_BIT1_SHIFT  24
/* msafeinjx / msafeinjf: the msafeinj fields, with the physical register in place of the array */
#define ELM_MSAFEINJR_REG_SHIFT  8
#define ELM_MSAFEINJR_REG_MASK   0xFFull
#define ELM_MSAFEINJ_BIT_MASK    0xFFull

/* ---- msafebto, msafewdt, msafectl ----------------------------------------------------------- */
#define ELM_MSAFEBTO_MASK         0xFFFFull
#define ELM_MSAFEWDT_MASK         0xFFFFFFFFull
#define ELM_MSAFEWDT_MIN          16u                  /* 1..15 are stored as 16 */
#define ELM_MSAFECTL_FATAL_SAFE   (1ull << 0)          /* a fatal event requests safe state */

/* ---- Severities (msafeinfo.SEV) ------------------------------------------------------------- */
#define ELM_SAFETY_SEV_NONE        0
#define ELM_SAFETY_SEV_CORRECTED   1
#define ELM_SAFETY_SEV_UNCORRECTED 2
#define ELM_SAFETY_SEV_FATAL       3

/* ---- Source IDs (msafeinfo.SRC); 0..15 are also the injection array IDs --------------------- */
#define ELM_SAFETY_SRC_IC_TAG      0  /* I-cache tag parity (injection hook built) */
#define ELM_SAFETY_SRC_IC_DATA     1  /* I-cache data parity (injection hook built) */
#define ELM_SAFETY_SRC_DC_TAG      2  /* D-cache tag parity */
#define ELM_SAFETY_SRC_DC_DATA     3  /* D-cache data SECDED */
#define ELM_SAFETY_SRC_ITLB        4  /* instruction micro-TLB (injection hook built) */
#define ELM_SAFETY_SRC_DTLB        5  /* data micro-TLB (injection hook built) */
#define ELM_SAFETY_SRC_L2TLB       6  /* L2 TLB (injection hook built) */
#define ELM_SAFETY_SRC_WALK_CACHE  7  /* walk cache (injection hook built) */
#define ELM_SAFETY_SRC_INT_PRF     8  /* integer register-file parity (msafeinjx) */
#define ELM_SAFETY_SRC_FP_PRF      9  /* FP register-file parity (msafeinjf) */
#define ELM_SAFETY_SRC_ROB         10
#define ELM_SAFETY_SRC_BUS_TIMEOUT 16 /* address: AxADDR; syndrome {0, write, port[1:0], id[3:0]} */
#define ELM_SAFETY_SRC_BUS_WR_ERR  17 /* SLVERR/DECERR on a write-back */
#define ELM_SAFETY_SRC_WATCHDOG    18

/* Stored word widths of the arrays with an injection hook (bit positions count check bits). */
#define ELM_SAFETY_IC_DATA_BITS 168
#define ELM_SAFETY_IC_TAG_BITS  46
/* MMU arrays: the next entry written takes the flip. Micro-TLB and L2 TLB word: D 0, U 1, X 2,
 * W 3, R 4, PPN 5-48, level 49-50, G 51, ASID 52-67, VPN 68-94, check bits 95-101. Walk cache
 * word: PPN 0-43, G 44, ASID 45-60, VPN[26:9] 61-78, kind 79, check bits 80-86. Records: address
 * the entry index (L2 TLB: set * ways + way), syndrome the 7-bit check-code syndrome. */
#define ELM_SAFETY_TLB_BITS        102
#define ELM_SAFETY_TLB_CHECK_LSB   95
#define ELM_SAFETY_WC_BITS         87
#define ELM_SAFETY_WC_CHECK_LSB    80

/* ---- Access ------------------------------------------------------------------------------- */
#define ELM_SAFETY_STR_(x) #x
#define ELM_SAFETY_STR(x)  ELM_SAFETY_STR_(x)

/* Read, write, set and clear bits of a safety CSR given by its address macro. */
#define ELM_SAFETY_CSR_READ(csr)                                                       \
  ({                                                                                   \
    unsigned long elm_v_;                                                              \
    __asm__ volatile("csrr %0, " ELM_SAFETY_STR(csr) : "=r"(elm_v_));                  \
    elm_v_;                                                                            \
  })
#define ELM_SAFETY_CSR_WRITE(csr, val)                                                 \
  __asm__ volatile("csrw " ELM_SAFETY_STR(csr) ", %0" : : "r"((unsigned long)(val)))
#define ELM_SAFETY_CSR_SET(csr, bits)                                                  \
  __asm__ volatile("csrs " ELM_SAFETY_STR(csr) ", %0" : : "r"((unsigned long)(bits)))
#define ELM_SAFETY_CSR_CLEAR(csr, bits)                                                \
  __asm__ volatile("csrc " ELM_SAFETY_STR(csr) ", %0" : : "r"((unsigned long)(bits)))

#endif /* ELM_SAFETY_REGS_H */
