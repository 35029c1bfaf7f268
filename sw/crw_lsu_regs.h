/* ============================================================================
 * crw_lsu_regs.h : PMP, mseccfg and ECC CSR numbers and fields
 * ============================================================================ */

#ifndef CRW_LSU_REGS_H
#define CRW_LSU_REGS_H

/* ---------------------------------------------------------------- geometry */
#define CRW_PMP_ENTRIES          32u
#define CRW_PMP_GRAIN_BYTES      4u
#define CRW_TCM_BASE             0x00000000u
#define CRW_TCM_SIZE             0x00020000u

/* ---------------------------------------------------------------- CSR numbers */
#define CRW_CSR_PMPCFG0          0x3A0u
#define CRW_CSR_PMPCFG1          0x3A1u
#define CRW_CSR_PMPCFG2          0x3A2u
#define CRW_CSR_PMPCFG3          0x3A3u
#define CRW_CSR_PMPCFG4          0x3A4u
#define CRW_CSR_PMPCFG5          0x3A5u
#define CRW_CSR_PMPCFG6          0x3A6u
#define CRW_CSR_PMPCFG7          0x3A7u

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
#define CRW_CSR_PMPADDR16        0x3C0u
#define CRW_CSR_PMPADDR17        0x3C1u
#define CRW_CSR_PMPADDR18        0x3C2u
#define CRW_CSR_PMPADDR19        0x3C3u
#define CRW_CSR_PMPADDR20        0x3C4u
#define CRW_CSR_PMPADDR21        0x3C5u
#define CRW_CSR_PMPADDR22        0x3C6u
#define CRW_CSR_PMPADDR23        0x3C7u
#define CRW_CSR_PMPADDR24        0x3C8u
#define CRW_CSR_PMPADDR25        0x3C9u
#define CRW_CSR_PMPADDR26        0x3CAu
#define CRW_CSR_PMPADDR27        0x3CBu
#define CRW_CSR_PMPADDR28        0x3CCu
#define CRW_CSR_PMPADDR29        0x3CDu
#define CRW_CSR_PMPADDR30        0x3CEu
#define CRW_CSR_PMPADDR31        0x3CFu

/* Entries 32 to 63 read as zero and ignore writes. */
#define CRW_CSR_PMPCFG8          0x3A8u
#define CRW_CSR_PMPCFG15         0x3AFu
#define CRW_CSR_PMPADDR32        0x3D0u
#define CRW_CSR_PMPADDR63        0x3EFu

#define CRW_CSR_MSECCFG          0x747u
#define CRW_CSR_MSECCFGH         0x757u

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
/* While MML is clear, a pmpcfg byte written with R=0 and W=1 is stored with
 * W cleared (R=0, W=0). Under MML it is stored as written and marks a shared
 * region. Bits 6:5 of every pmpcfg byte read as zero. X is stored and matters
 * only through the shared-region encodings, because the block checks data
 * accesses only. Unless RLB is set, a locked entry ignores writes to its
 * pmpcfg byte and pmpaddr, and a locked TOR entry also ignores writes to the
 * pmpaddr of the entry below. With MML set and RLB clear, a pmpcfg byte with
 * LRWX = 1001, 1010, 1011 or 1101 is not written, while the other bytes of
 * the same write are. A CSR number outside the registers above is refused
 * with an error and changes nothing. */
#define CRW_PMPCFG_RESERVED_MASK 0x60u

/* ---------------------------------------------------------------- mseccfg */
/* MML and MMWP can be set but not cleared before reset. RLB can be written
 * while it is set or while no entry is locked, otherwise a write leaves it
 * clear. Every other bit of mseccfg and all of mseccfgh read as zero and
 * ignore writes. */
#define CRW_MSECCFG_MML          0u
#define CRW_MSECCFG_MMWP         1u
#define CRW_MSECCFG_RLB          2u

#define CRW_MSECCFG_MML_MASK     (1u << CRW_MSECCFG_MML)
#define CRW_MSECCFG_MMWP_MASK    (1u << CRW_MSECCFG_MMWP)
#define CRW_MSECCFG_RLB_MASK     (1u << CRW_MSECCFG_RLB)

/* ---------------------------------------------------------------- ECC CSR numbers */
/* Both harts reach the same ECC registers, except eccinj, of which each hart
 * has its own. A number from 0x7C6 to 0x7CF is refused with an error. Every
 * field resets to 0, except INTERVAL. Writes to read-only fields are ignored
 * without an error. */
#define CRW_CSR_ECCCTL           0x7C0u
#define CRW_CSR_ECCSCRUB         0x7C1u
#define CRW_CSR_ECCREC           0x7C2u
#define CRW_CSR_ECCADDR          0x7C3u
#define CRW_CSR_ECCCNT           0x7C4u
#define CRW_CSR_ECCINJ           0x7C5u

/* ---------------------------------------------------------------- eccctl */
#define CRW_ECCCTL_SCRUB         0u
#define CRW_ECCCTL_CEIE          1u
#define CRW_ECCCTL_UEIE          2u
#define CRW_ECCCTL_INIT          31u

#define CRW_ECCCTL_SCRUB_MASK    (1u << CRW_ECCCTL_SCRUB)
#define CRW_ECCCTL_CEIE_MASK     (1u << CRW_ECCCTL_CEIE)
#define CRW_ECCCTL_UEIE_MASK     (1u << CRW_ECCCTL_UEIE)
#define CRW_ECCCTL_INIT_MASK     (1u << CRW_ECCCTL_INIT)

/* SCRUB, CEIE and UEIE are read-write and INIT is write-1-to-set. Writing 1
 * to INIT starts the initialization of every TCM row with a zero codeword,
 * which takes CRW_ECC_INIT_CYCLES cycles from the cycle after the write.
 * INIT reads 1 until it has finished, and a write of 1 to INIT while it runs
 * is ignored, as is a write of 0. */
#define CRW_ECC_INIT_CYCLES      4096u

/* ---------------------------------------------------------------- eccscrub */
#define CRW_ECCSCRUB_INTERVAL_LO 0u
#define CRW_ECCSCRUB_PASSES_LO   16u

#define CRW_ECCSCRUB_INTERVAL_MASK  (0xFFFFu << CRW_ECCSCRUB_INTERVAL_LO)
#define CRW_ECCSCRUB_PASSES_MASK    (0xFFFFu << CRW_ECCSCRUB_PASSES_LO)
#define CRW_ECCSCRUB_INTERVAL_RESET 0x03FFu

/* INTERVAL is read-write and PASSES read-only. While SCRUB is set, a scrub
 * read falls due at every bank every INTERVAL + 1 cycles and is made in a
 * cycle in which the bank grants nothing. PASSES counts the times every bank
 * has read all its rows and stops at 0xFFFF. */
#define CRW_ECCSCRUB_INTERVAL(n) (((n) & 0xFFFFu) << CRW_ECCSCRUB_INTERVAL_LO)
#define CRW_ECCSCRUB_PASSES(v)   (((v) >> CRW_ECCSCRUB_PASSES_LO) & 0xFFFFu)

/* ---------------------------------------------------------------- eccrec */
#define CRW_ECCREC_VALID         0u
#define CRW_ECCREC_UE            1u
#define CRW_ECCREC_OVF           2u
#define CRW_ECCREC_AGENT_LO      3u
#define CRW_ECCREC_SYNDROME_LO   8u

#define CRW_ECCREC_VALID_MASK    (1u << CRW_ECCREC_VALID)
#define CRW_ECCREC_UE_MASK       (1u << CRW_ECCREC_UE)
#define CRW_ECCREC_OVF_MASK      (1u << CRW_ECCREC_OVF)
#define CRW_ECCREC_AGENT_MASK    (3u << CRW_ECCREC_AGENT_LO)
#define CRW_ECCREC_SYNDROME_MASK (0x7Fu << CRW_ECCREC_SYNDROME_LO)

#define CRW_ECCREC_AGENT(v)      (((v) >> CRW_ECCREC_AGENT_LO) & 3u)
#define CRW_ECCREC_SYNDROME(v)   (((v) >> CRW_ECCREC_SYNDROME_LO) & 0x7Fu)

/* Agents in the AGENT field */
#define CRW_ECC_AGENT_HART0      0u
#define CRW_ECC_AGENT_HART1      1u
#define CRW_ECC_AGENT_DMA        2u
#define CRW_ECC_AGENT_SCRUB      3u

/* VALID is write-1-to-clear and the other fields are read-only. A write
 * with VALID set clears the whole record and eccaddr. Errors applied to the
 * record in the cycle of that write, which were found by reads two cycles
 * earlier, are recorded after the clear. */
#define CRW_ECCREC_CLEAR         CRW_ECCREC_VALID_MASK

/* ---------------------------------------------------------------- eccaddr */
/* Read-only. Byte address of the recorded word in the TCM, bits 1:0 zero. */
#define CRW_ECCADDR_MASK         0x0001FFFCu

/* ---------------------------------------------------------------- ecccnt */
#define CRW_ECCCNT_CE_LO         0u
#define CRW_ECCCNT_UE_LO         16u

#define CRW_ECCCNT_CE_MASK       (0xFFFFu << CRW_ECCCNT_CE_LO)
#define CRW_ECCCNT_UE_MASK       (0xFFFFu << CRW_ECCCNT_UE_LO)

/* Both counts are read-write and stop at 0xFFFF. A write sets them, and
 * the errors applied in the cycle of the write are counted on top of the
 * written value. */
#define CRW_ECCCNT_CE(v)         (((v) >> CRW_ECCCNT_CE_LO) & 0xFFFFu)
#define CRW_ECCCNT_UE(v)         (((v) >> CRW_ECCCNT_UE_LO) & 0xFFFFu)

/* ---------------------------------------------------------------- eccinj */
#define CRW_ECCINJ_BIT_A_LO      0u
#define CRW_ECCINJ_BIT_B_LO      8u
#define CRW_ECCINJ_DOUBLE        16u
#define CRW_ECCINJ_DONE          30u
#define CRW_ECCINJ_ARM           31u

#define CRW_ECCINJ_BIT_A_MASK    (0x3Fu << CRW_ECCINJ_BIT_A_LO)
#define CRW_ECCINJ_BIT_B_MASK    (0x3Fu << CRW_ECCINJ_BIT_B_LO)
#define CRW_ECCINJ_DOUBLE_MASK   (1u << CRW_ECCINJ_DOUBLE)
#define CRW_ECCINJ_DONE_MASK     (1u << CRW_ECCINJ_DONE)
#define CRW_ECCINJ_ARM_MASK      (1u << CRW_ECCINJ_ARM)

/* BIT_A, BIT_B, DOUBLE and ARM are read-write, DONE is read-only. Codeword
 * bits 31:0 hold the data and bits 38:32 the check bits. A bit number above
 * 38 flips nothing. The armed flip applies to the next write grant of the
 * hart (a store word, a successful SC or an AMO) that writes a fresh
 * codeword, then ARM reads 0 and DONE reads 1. A write poisoned over an
 * uncorrectable word and an AMO to one leave it armed. Any write of eccinj
 * clears DONE. */
#define CRW_ECC_CODEWORD_BITS    39u
#define CRW_ECCINJ_SINGLE(a) \
  (CRW_ECCINJ_ARM_MASK | (((a) & 0x3Fu) << CRW_ECCINJ_BIT_A_LO))
#define CRW_ECCINJ_DOUBLE_FLIP(a, b) \
  (CRW_ECCINJ_SINGLE(a) | CRW_ECCINJ_DOUBLE_MASK | (((b) & 0x3Fu) << CRW_ECCINJ_BIT_B_LO))

#endif
