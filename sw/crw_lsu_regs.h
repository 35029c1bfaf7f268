/* ============================================================================
 * crw_lsu_regs.h : PMP CSR numbers and pmpcfg fields
 * ============================================================================ */

#ifndef CRW_LSU_REGS_H
#define CRW_LSU_REGS_H

/* ---------------------------------------------------------------- geometry */
#define CRW_PMP_ENTRIES          16u
#define CRW_PMP_GRAIN_BYTES      4u
#define CRW_TCM_BASE             0x00000000u
#define CRW_TCM_SIZE             0x00020000u

/* ---------------------------------------------------------------- CSR numbers */
#define CRW_CSR_PMPCFG0          0x3A0u
#define CRW_CSR_PMPCFG1          0x3A1u
#define CRW_CSR_PMPCFG2          0x3A2u
#define CRW_CSR_PMPCFG3          0x3A3u

#define CRW_CSR_PMPADDR0         0x3B0u
#define CRW_CSR_PMPADDR1         0x3B1u
#define CRW_CSR_PMPADDR2         0x3B2u
#define CRW_CSR_PMPADDR3         0x3B3u
#define CRW_CSR_PMPADDR4         0x3B4u
#define CRW_CSR_PMPADDR5         0x3B5u
#define CRW_CSR_PMPADDR6         0x3B6u
#define CRW_CSR_PMPADDR7         0x3B7u
#define CRW_CSR_PMPADDR8         0x3B8u
#define CRW_CSR_PMPADDR9         0x3B9u
#define CRW_CSR_PMPADDR10        0x3BAu
#define CRW_CSR_PMPADDR11        0x3BBu
#define CRW_CSR_PMPADDR12        0x3BCu
#define CRW_CSR_PMPADDR13        0x3BDu
#define CRW_CSR_PMPADDR14        0x3BEu
#define CRW_CSR_PMPADDR15        0x3BFu

/* Entry n has its pmpaddr at CRW_CSR_PMPADDR(n) and its pmpcfg byte in byte
 * CRW_PMPCFG_BYTE(n) of CRW_CSR_PMPCFG(n). */
#define CRW_CSR_PMPCFG(n)        (CRW_CSR_PMPCFG0 + ((n) >> 2))
#define CRW_CSR_PMPADDR(n)       (CRW_CSR_PMPADDR0 + (n))
#define CRW_PMPCFG_BYTE(n)       ((n) & 3u)
#define CRW_PMPCFG_SHIFT(n)      (8u * CRW_PMPCFG_BYTE(n))

/* ---------------------------------------------------------------- pmpcfg byte */
/* Bit positions carry the names of the RTL include, masks end in _MASK. */
#define CRW_PMPCFG_R             0u
#define CRW_PMPCFG_W             1u
#define CRW_PMPCFG_X             2u
#define CRW_PMPCFG_A_LO          3u
#define CRW_PMPCFG_A_HI          4u
#define CRW_PMPCFG_L             7u

#define CRW_PMPCFG_R_MASK        (1u << CRW_PMPCFG_R)
#define CRW_PMPCFG_W_MASK        (1u << CRW_PMPCFG_W)
#define CRW_PMPCFG_X_MASK        (1u << CRW_PMPCFG_X)
#define CRW_PMPCFG_A_MASK        (3u << CRW_PMPCFG_A_LO)
#define CRW_PMPCFG_L_MASK        (1u << CRW_PMPCFG_L)

/* ---------------------------------------------------------------- address-matching mode */
#define CRW_PMP_OFF              0u
#define CRW_PMP_TOR              1u
#define CRW_PMP_NA4              2u
#define CRW_PMP_NAPOT            3u

#define CRW_PMPCFG_A(mode)       (((mode) & 3u) << CRW_PMPCFG_A_LO)

/* ---------------------------------------------------------------- pmpaddr encoding */
/* pmpaddr holds address bits [33:2]. A NAPOT region of size bytes (a power
 * of two, at least 8) at a base aligned to its size is written as below. */
#define CRW_PMPADDR_TOR(addr)        ((addr) >> 2)
#define CRW_PMPADDR_NA4(addr)        ((addr) >> 2)
#define CRW_PMPADDR_NAPOT(base, size) (((base) >> 2) | (((size) >> 3) - 1u))

/* ---------------------------------------------------------------- WARL behaviour */
/* A pmpcfg byte written with R=0 and W=1 is stored with W cleared (R=0, W=0).
 * Bits 6:5 of every pmpcfg byte read as zero. X is stored but has no effect,
 * because the block checks data accesses only. A locked entry ignores writes
 * to its pmpcfg byte and pmpaddr, and a locked TOR entry also ignores writes
 * to the pmpaddr of the entry below. A CSR number outside the registers above
 * is refused with an error and changes nothing. */
#define CRW_PMPCFG_RESERVED_MASK 0x60u

#endif
