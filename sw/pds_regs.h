/* Pipestone-DSP host register map. */
#ifndef PDS_REGS_H
#define PDS_REGS_H

#include <stdint.h>

/* WINDOWS */
#define PDS_REGS_BASE          0x00000u
#define PDS_DMA_BASE           0x00100u
#define PDS_DMA_COMMON_BASE    0x00200u
#define PDS_DBG_BASE           0x01000u
#define PDS_SHADOW_BASE        0x08000u
#define PDS_BANK0_BASE         0x10000u
#define PDS_BANK1_BASE         0x18000u
#define PDS_BANK_BYTES         0x08000u
#define PDS_VMEM_BASE          0x40000u
#define PDS_VMEM_BYTES         0x40000u

/* CONTROL AND STATUS */
#define PDS_ID                 0x000u
#define PDS_VERSION            0x004u
#define PDS_START              0x008u
#define PDS_STATUS             0x00Cu
#define PDS_ENTRY0             0x010u
#define PDS_ENTRY1             0x014u
#define PDS_NEXT               0x018u
#define PDS_PREEMPT            0x01Cu
#define PDS_IRQ_STATUS         0x020u
#define PDS_IRQ_ENABLE         0x024u
#define PDS_ERR_STATUS         0x028u
#define PDS_FAULT_PC           0x02Cu
#define PDS_REFUSED_ADDR       0x030u
#define PDS_CTX_STATUS         0x034u
#define PDS_DBG_CTRL           0x040u
#define PDS_BP(n)              (0x050u + 4u * (n))

#define PDS_ID_VALUE           0x50445350u

#define PDS_STATUS_RUNNING     (1u << 0)
#define PDS_STATUS_HALTED      (1u << 1)
#define PDS_STATUS_SLOT        (1u << 2)
#define PDS_STATUS_FAULTED     (1u << 3)
#define PDS_STATUS_PC(v)       (((v) >> 16) & 0x1FFFu)

#define PDS_IRQ_DONE           (1u << 0)
#define PDS_IRQ_FAULT          (1u << 1)
#define PDS_IRQ_HALTED         (1u << 2)
#define PDS_IRQ_HOST_REFUSED   (1u << 3)
#define PDS_IRQ_DMA_DONE       (1u << 4)
#define PDS_IRQ_DMA_ERROR      (1u << 5)
#define PDS_IRQ_DMA_REFUSED    (1u << 6)
#define PDS_IRQ_CSR_ERROR      (1u << 7)
#define PDS_IRQ_SWITCH_DONE    (1u << 8)

#define PDS_START_SLOT(k)      ((k) & 1u)
#define PDS_START_FRESH        (1u << 1)
#define PDS_NEXT_QUEUED        (1u << 1)
#define PDS_PREEMPT_REQUEST    (1u << 0)
#define PDS_CTX_IMAGE_VALID(k) (1u << (k))
#define PDS_CTX_SWITCHING      (1u << 2)

#define PDS_ERR_BANK_REFUSED   (1u << 0)
#define PDS_ERR_START_BUSY     (1u << 1)
#define PDS_ERR_UNMAPPED       (1u << 2)
#define PDS_ERR_PAGE_ARMED     (1u << 3)
#define PDS_ERR_LIVE_REFUSED   (1u << 4)
#define PDS_ERR_CAUSE(v)       (((v) >> 8) & 0xFu)

#define PDS_DBG_HALT           (1u << 0)
#define PDS_DBG_RESUME         (1u << 1)
#define PDS_DBG_STEP           (1u << 2)
#define PDS_DBG_ABORT          (1u << 3)

#define PDS_BP_ENABLE          (1u << 31)

/* FAULT CAUSES */
#define PDS_FAULT_SLOT_ORDER   1u
#define PDS_FAULT_BAD_SLOT     2u
#define PDS_FAULT_BAD_OP       3u
#define PDS_FAULT_RESERVED     4u
#define PDS_FAULT_S1_BRANCH    5u
#define PDS_FAULT_VRF_PORTS    6u
#define PDS_FAULT_DUP_DEST     7u
#define PDS_FAULT_EXT          8u
#define PDS_FAULT_TOO_LONG     9u

/* DEBUG WINDOW */
#define PDS_DBG_SREG(i)        (PDS_DBG_BASE + 0x000u + 4u * (i))
#define PDS_DBG_PREG(i)        (PDS_DBG_BASE + 0x080u + 4u * (i))
#define PDS_DBG_LOOP(l, w)     (PDS_DBG_BASE + 0x0C0u + 16u * (l) + 4u * (w))
#define PDS_DBG_VREG(v, w)     (PDS_DBG_BASE + 0x800u + 64u * (v) + 4u * (w))

/* SHADOW PAGES */
#define PDS_PAGE(k)            (PDS_SHADOW_BASE + 0x1000u * (k))
#define PDS_PAGE_FIELD(k, g, f) (PDS_PAGE(k) + 0x80u * (g) + 4u * (f))
#define PDS_PAGE_CTRL(k)       (PDS_PAGE(k) + 0xF00u)
#define PDS_PAGE_STATUS(k)     (PDS_PAGE(k) + 0xF04u)

#define PDS_PAGE_ARM           (1u << 0)
#define PDS_PAGE_WITHDRAW      (1u << 1)
#define PDS_PAGE_WRITTEN(v)    ((v) & 0x1FFu)
#define PDS_PAGE_OUTCOME(v)    (((v) >> 16) & 0x3u)
#define PDS_PAGE_REFUSED(v)    (((v) >> 20) & 0x1FFu)
#define PDS_PAGE_APPLIED       1u
#define PDS_PAGE_WITHDRAWN     2u

/* CONFIGURATION GROUPS */
#define PDS_CFG_FP             0u
#define PDS_CFG_STREAM(s)      (1u + (s))
#define PDS_CFG_DMA            5u
#define PDS_CFG_KERNEL         6u
#define PDS_CFG_CSR            7u
#define PDS_CFG_JACC           8u

/* CONTEXT AREAS */
#define PDS_CTX_AREA(k)        (0x3C000u + 0x2000u * (k))

/* DMA CHANNELS */
#define PDS_DMA_CH(c)          (PDS_DMA_BASE + 0x40u * (c))
#define PDS_DMA_AXI_ADDR       0x00u
#define PDS_DMA_VM_ADDR        0x04u
#define PDS_DMA_ROW_LEN        0x08u
#define PDS_DMA_ROWS           0x0Cu
#define PDS_DMA_AXI_PITCH      0x10u
#define PDS_DMA_VM_PITCH       0x14u
#define PDS_DMA_FLAGS          0x18u
#define PDS_DMA_PUSH           0x1Cu
#define PDS_DMA_STATUS         0x20u
#define PDS_DMA_ERR_ADDR       0x24u

#define PDS_DMA_FLAG_TO_AXI    (1u << 0)
#define PDS_DMA_FLAG_FENCE     (1u << 1)

#define PDS_DMA_STATUS_QUEUED(v)  ((v) & 0x3u)
#define PDS_DMA_STATUS_RUNNING    (1u << 2)
#define PDS_DMA_STATUS_ERROR      (1u << 3)
#define PDS_DMA_STATUS_RESULT(v)  (((v) >> 4) & 0x7u)
#define PDS_DMA_STATUS_DONE(v)    (((v) >> 8) & 0xFFu)

#define PDS_DMA_CTRL           (PDS_DMA_COMMON_BASE + 0x0u)
#define PDS_DMA_IDLE_STATUS    (PDS_DMA_COMMON_BASE + 0x4u)
#define PDS_DMA_CTRL_QUIESCE   (1u << 0)
#define PDS_DMA_IDLE           (1u << 0)

/* DMA PUSH RESULTS */
#define PDS_DMA_OK             0u
#define PDS_DMA_QFULL          1u
#define PDS_DMA_OVERLAP        2u
#define PDS_DMA_ALIGN          3u
#define PDS_DMA_CHAN_ERR       4u

#endif
