#ifndef SMG_REGS_H
#define SMG_REGS_H

/* memory map (smg_core defaults) */
#define SMG_DMEM_BASE 0x00000000u
#define SMG_DMEM_SIZE 0x00040000u
#define SMG_PTCM_BASE 0x00080000u
#define SMG_PTCM_SIZE 0x00010000u
#define SMG_DEVICE_BASE 0x80000000u
#define SMG_DMEM_BANK(addr) (((addr) >> 16) & 0x3u)

/* system registers (MTS / MFS index) */
#define SMG_SR_STATUS 0x00u
#define SMG_SR_FPCR 0x01u
#define SMG_SR_FPSR 0x02u
#define SMG_SR_EPC 0x03u
#define SMG_SR_ECAUSE 0x04u
#define SMG_SR_EADDR 0x05u
#define SMG_SR_EVEC 0x06u
#define SMG_SR_IVBASE 0x07u
#define SMG_SR_RETI(level) (0x08u + (level))
#define SMG_SR_LC0 0x10u
#define SMG_SR_LC1 0x11u
#define SMG_SR_LS0 0x12u
#define SMG_SR_LS1 0x13u
#define SMG_SR_LE0 0x14u
#define SMG_SR_LE1 0x15u
#define SMG_SR_FLAGS 0x16u
#define SMG_SR_IEN0 0x20u
#define SMG_SR_IEN1 0x21u
#define SMG_SR_IMODE0 0x22u
#define SMG_SR_IMODE1 0x23u
#define SMG_SR_IPEND0 0x24u
#define SMG_SR_IPEND1 0x25u
#define SMG_SR_IPRIO(n) (0x28u + (n))
#define SMG_SR_ICCTL 0x30u
#define SMG_SR_ECCCTL 0x31u
#define SMG_SR_ECCSTAT 0x32u
#define SMG_SR_ECCADDR 0x33u
#define SMG_SR_DCCTL 0x34u
#define SMG_SR_CYCLE_LO 0x40u
#define SMG_SR_CYCLE_HI 0x41u
#define SMG_SR_LINES 0x42u
#define SMG_SR_INSTRS 0x43u
#define SMG_SR_STALL_IL 0x44u
#define SMG_SR_STALL_WAIT 0x45u
#define SMG_SR_STALL_FRZ 0x46u
#define SMG_SR_BANK_DMA 0x47u
#define SMG_SR_MISPRED 0x48u
#define SMG_SR_FMA_OPS 0x49u
#define SMG_SR_MAC_OPS 0x4Au
#define SMG_SR_HFMA_OPS 0x4Bu
#define SMG_SR_DC_REFILL 0x4Cu
#define SMG_SR_CORE_ID 0x7Fu

/* CORE_ID fields */
#define SMG_CORE_ID_FPU (1u << 0)
#define SMG_CORE_ID_ICACHE (1u << 1)
#define SMG_CORE_ID_BLOCKS4 (1u << 2)
#define SMG_CORE_ID_DCACHE (1u << 3)

/* DCCTL fields */
#define SMG_DCCTL_EN (1u << 0)
#define SMG_DCCTL_INV (1u << 1)

/* FLAGS nibbles (ZF and WF read 0 in the two-block build) */
#define SMG_FLAGS_XF_SHIFT 0
#define SMG_FLAGS_YF_SHIFT 4
#define SMG_FLAGS_JF_SHIFT 8
#define SMG_FLAGS_KF_SHIFT 12
#define SMG_FLAGS_ZF_SHIFT 16
#define SMG_FLAGS_WF_SHIFT 20
#define SMG_FLAG_EQ (1u << 0)
#define SMG_FLAG_LT (1u << 1)
#define SMG_FLAG_LE (1u << 2)
#define SMG_FLAG_UN (1u << 3)
#define SMG_FLAGS_GET(v, shift) (((v) >> (shift)) & 0xFu)

/* ICCTL fields */
#define SMG_ICCTL_INV (1u << 0)

/* ECCCTL fields */
#define SMG_ECCCTL_EN (1u << 0)
#define SMG_ECCCTL_SCRUB (1u << 1)
#define SMG_ECCCTL_INIT (1u << 2)
#define SMG_ECCCTL_ILOG_SHIFT 8
#define SMG_ECCCTL_ILOG_MASK (0x1Fu << SMG_ECCCTL_ILOG_SHIFT)
#define SMG_ECCCTL_ILOG_MIN 4u
#define SMG_ECCCTL_ILOG_MAX 16u
#define SMG_ECCCTL_ILOG_RESET 8u

/* ECCSTAT fields; CE and UE are cleared by writing 1, with their counts */
#define SMG_ECCSTAT_INIT_BUSY (1u << 0)
#define SMG_ECCSTAT_CE (1u << 1)
#define SMG_ECCSTAT_UE (1u << 2)
#define SMG_ECCSTAT_UECNT_SHIFT 8
#define SMG_ECCSTAT_UECNT_MASK (0xFFu << SMG_ECCSTAT_UECNT_SHIFT)
#define SMG_ECCSTAT_CECNT_SHIFT 16
#define SMG_ECCSTAT_CECNT_MASK (0xFFFFu << SMG_ECCSTAT_CECNT_SHIFT)

/* ECCADDR fields */
#define SMG_ECCADDR_WORD_SHIFT 2
#define SMG_ECCADDR_WORD_MASK (0xFFFFu << SMG_ECCADDR_WORD_SHIFT)
#define SMG_ECCADDR_SYN_SHIFT 18
#define SMG_ECCADDR_SYN_MASK (0x7Fu << SMG_ECCADDR_SYN_SHIFT)
#define SMG_ECCADDR_UE (1u << 31)
#define SMG_ECCADDR_OFFSET(v) ((v) & SMG_ECCADDR_WORD_MASK)
#define SMG_ECCADDR_SYN(v) (((v) >> SMG_ECCADDR_SYN_SHIFT) & 0x7Fu)

/* STATUS fields */
#define SMG_STATUS_IE (1u << 0)
#define SMG_STATUS_EXC (1u << 1)
#define SMG_STATUS_ACT_SHIFT 8
#define SMG_STATUS_ACT_MASK (0xFFu << SMG_STATUS_ACT_SHIFT)

/* FPCR fields */
#define SMG_FPCR_RM_MASK 0x7u
#define SMG_FPCR_RM_RNE 0u
#define SMG_FPCR_RM_RTZ 1u
#define SMG_FPCR_RM_RDN 2u
#define SMG_FPCR_RM_RUP 3u
#define SMG_FPCR_RM_RMM 4u
#define SMG_FPCR_EN_SHIFT 3

/* FP flags (FPSR bits, FPCR.EN bits from SMG_FPCR_EN_SHIFT) */
#define SMG_FP_NX (1u << 0)
#define SMG_FP_UF (1u << 1)
#define SMG_FP_OF (1u << 2)
#define SMG_FP_DZ (1u << 3)
#define SMG_FP_NV (1u << 4)

/* interrupt controller */
#define SMG_IRQ_SOURCES 64u
#define SMG_IRQ_LEVELS 8u
#define SMG_IPRIO_SHIFT(src) (4u * ((src) % 8u))
#define SMG_IPRIO_REG(src) SMG_SR_IPRIO((src) / 8u)
#define SMG_IRQ_VECTOR(ivbase, src) ((ivbase) + 16u * (src))

/* exception causes (ECAUSE bits 3:0), detail in bits 15:8 */
#define SMG_EXC_FETCH 1u
#define SMG_EXC_ILLEGAL 2u
#define SMG_EXC_WATCH 3u
#define SMG_EXC_MISALIGN 4u
#define SMG_EXC_ACCESS 5u
#define SMG_EXC_FP 6u
#define SMG_EXC_TRAP 7u
#define SMG_EXC_AXI 8u
#define SMG_EXC_MEMERR 9u
#define SMG_ECAUSE_CODE(v) ((v) & 0xFu)
#define SMG_ECAUSE_DETAIL(v) (((v) >> 8) & 0xFFu)

/* APB debug port (byte offsets) */
#define SMG_DBG_CTRL 0x000u
#define SMG_DBG_STATUS 0x004u
#define SMG_DBG_DPC 0x008u
#define SMG_DBG_DLEVEL 0x00Cu
#define SMG_DBG_BPADDR(n) (0x010u + 4u * (n))
#define SMG_DBG_BPCTRL 0x020u
#define SMG_DBG_WPLO(n) (0x030u + 8u * (n))
#define SMG_DBG_WPHI(n) (0x034u + 8u * (n))
#define SMG_DBG_WPCTRL 0x040u
#define SMG_DBG_REGSEL 0x050u
#define SMG_DBG_REGDATA 0x054u
#define SMG_DBG_MEMADDR 0x060u
#define SMG_DBG_MEMDATA 0x064u
#define SMG_DBG_PERF(n) (0x080u + 4u * (n))

#define SMG_DCTRL_HALT (1u << 0)
#define SMG_DCTRL_RESUME (1u << 1)
#define SMG_DCTRL_STEP (1u << 2)
#define SMG_DCTRL_HALT_ON_RESET (1u << 3)

#define SMG_DSTATUS_HALTED (1u << 0)
#define SMG_DSTATUS_REASON(v) (((v) >> 1) & 0x7u)
#define SMG_DSTATUS_CORE_RESET (1u << 8)
#define SMG_DSTATUS_IDLE (1u << 9)

#define SMG_REGSEL(file, index) (((index) & 0xFFu) << 8 | ((file) & 0xFu))
#define SMG_REGSEL_X 0u
#define SMG_REGSEL_Y 1u
#define SMG_REGSEL_J 2u
#define SMG_REGSEL_K 3u
#define SMG_REGSEL_BL 4u
#define SMG_REGSEL_XA 5u
#define SMG_REGSEL_YA 6u
#define SMG_REGSEL_SYS 7u

/* four-block build; REGDATA on these ends with PSLVERR with two blocks */
#define SMG_REGSEL_Z 8u
#define SMG_REGSEL_W 9u
#define SMG_REGSEL_ZA 10u
#define SMG_REGSEL_WA 11u

#endif
