#ifndef BG_IOMMU_H
#define BG_IOMMU_H

#include <stdint.h>

/* REGISTER OFFSETS
   Every register is 32 bits wide and is accessed as a whole word. Unlisted
   offsets in the 4 KiB window read 0 and ignore writes. Every register resets
   to 0, so both devices start in mode Off. */
#define BG_IOMMU_STATUS 0x000
#define BG_IOMMU_IRQ_ENABLE 0x004
#define BG_IOMMU_IRQ_STATUS 0x008
#define BG_IOMMU_CMD_VADDR_LO 0x010
#define BG_IOMMU_CMD_VADDR_HI 0x014
#define BG_IOMMU_CMD_PSCID 0x018
#define BG_IOMMU_CMD 0x01c
#define BG_IOMMU_FQ_STATUS 0x020
#define BG_IOMMU_FQ_HEAD_INFO 0x024
#define BG_IOMMU_FQ_HEAD_ADDR_LO 0x028
#define BG_IOMMU_FQ_HEAD_ADDR_HI 0x02c
#define BG_IOMMU_FQ_POP 0x030

#define BG_IOMMU_DEV_BASE 0x040
#define BG_IOMMU_DEV_STRIDE 0x010
#define BG_IOMMU_DEV_MODE(device) (BG_IOMMU_DEV_BASE + BG_IOMMU_DEV_STRIDE * (device) + 0x0)
#define BG_IOMMU_DEV_CTX_LO(device) (BG_IOMMU_DEV_BASE + BG_IOMMU_DEV_STRIDE * (device) + 0x4)
#define BG_IOMMU_DEV_CTX_HI(device) (BG_IOMMU_DEV_BASE + BG_IOMMU_DEV_STRIDE * (device) + 0x8)

/* DEVICES */
#define BG_IOMMU_DISPLAY 0
#define BG_IOMMU_CAMERA 1
#define BG_IOMMU_NUM_DEVICES 2

/* STATUS */
#define BG_IOMMU_STATUS_CMD_BUSY (1u << 0)
#define BG_IOMMU_STATUS_CMD_ERROR (1u << 1) /* write 1 to clear */
#define BG_IOMMU_STATUS_DEV_BUSY(device) (1u << (2 + (device)))

/* IRQ_ENABLE AND IRQ_STATUS
   irq is the OR of the enabled status bits. FQ_NOT_EMPTY follows the queue
   and clears when the last record is popped. */
#define BG_IOMMU_IRQ_FQ_NOT_EMPTY (1u << 0)
#define BG_IOMMU_IRQ_FQ_OVERFLOW (1u << 1) /* write 1 to clear */
#define BG_IOMMU_IRQ_CMD_DONE (1u << 2)    /* write 1 to clear */
#define BG_IOMMU_IRQ_ALL 0x7u

/* CMD
   The same forms as SFENCE.VMA, with the PSCID in place of the ASID. */
#define BG_IOMMU_CMD_USE_VADDR (1u << 0)
#define BG_IOMMU_CMD_USE_PSCID (1u << 1)
#define BG_IOMMU_CMD_VADDR_HI_MASK 0x7fu
#define BG_IOMMU_CMD_PSCID_MASK 0xffffu

#define BG_IOMMU_INVAL_ALL 0u
#define BG_IOMMU_INVAL_PSCID BG_IOMMU_CMD_USE_PSCID
#define BG_IOMMU_INVAL_VADDR BG_IOMMU_CMD_USE_VADDR
#define BG_IOMMU_INVAL_VADDR_PSCID (BG_IOMMU_CMD_USE_VADDR | BG_IOMMU_CMD_USE_PSCID)

/* FQ_STATUS */
#define BG_IOMMU_FQ_COUNT_MASK 0xfu
#define BG_IOMMU_FQ_OVERFLOW (1u << 8) /* write 1 to clear, same flag as IRQ_STATUS */
#define BG_IOMMU_FQ_DEPTH 8

/* FQ_HEAD_INFO */
#define BG_IOMMU_FQ_CAUSE_MASK 0xfffu
#define BG_IOMMU_FQ_DEVICE (1u << 16) /* set for the camera */
#define BG_IOMMU_FQ_WRITE (1u << 17)  /* set for an AW */
#define BG_IOMMU_FQ_ID_SHIFT 24
#define BG_IOMMU_FQ_ID_MASK 0xffu
#define BG_IOMMU_FQ_ADDR_HI_MASK 0x7fu

/* DEV_MODE */
#define BG_IOMMU_MODE_MASK 0x3u
#define BG_IOMMU_MODE_OFF 0
#define BG_IOMMU_MODE_BARE 1
#define BG_IOMMU_MODE_SV39 2
#define BG_IOMMU_MODE_RESERVED 3 /* acts as Off */
#define BG_IOMMU_DEV_PRIV_S (1u << 4) /* accesses are S-mode, U-mode when clear */
#define BG_IOMMU_DEV_SUM (1u << 5)

/* DEVICE CONTEXT
   The satp format. The MODE field is stored and read back but the block
   ignores it, because DEV_MODE selects translation. */
#define BG_IOMMU_CTX_MODE_SHIFT 60
#define BG_IOMMU_CTX_MODE_SV39 8
#define BG_IOMMU_CTX_PSCID_SHIFT 44
#define BG_IOMMU_CTX_PSCID_MASK 0xffffULL
#define BG_IOMMU_CTX_PPN_MASK 0xfffffffffffULL /* 44 bits */

/* FAULT CAUSES
   The RISC-V IOMMU codes. An AR with AxPROT[2] set is an execute access. */
#define BG_IOMMU_CAUSE_EXEC_ACCESS 1
#define BG_IOMMU_CAUSE_READ_ACCESS 5
#define BG_IOMMU_CAUSE_WRITE_ACCESS 7
#define BG_IOMMU_CAUSE_EXEC_PAGE 12
#define BG_IOMMU_CAUSE_READ_PAGE 13
#define BG_IOMMU_CAUSE_WRITE_PAGE 15
#define BG_IOMMU_CAUSE_DISALLOWED 256      /* device mode Off */
#define BG_IOMMU_CAUSE_TYPE_DISALLOWED 260 /* INCR burst crosses a 4 KiB page */

/* ACCESS */
static inline uint32_t bg_iommu_read(volatile uint32_t *base, unsigned offset) {
  return base[offset / 4];
}

static inline void bg_iommu_write(volatile uint32_t *base, unsigned offset, uint32_t value) {
  base[offset / 4] = value;
}

static inline uint64_t bg_iommu_ctx_make(unsigned pscid, uint64_t root_ppn) {
  return ((uint64_t)BG_IOMMU_CTX_MODE_SV39 << BG_IOMMU_CTX_MODE_SHIFT) |
         (((uint64_t)pscid & BG_IOMMU_CTX_PSCID_MASK) << BG_IOMMU_CTX_PSCID_SHIFT) |
         (root_ppn & BG_IOMMU_CTX_PPN_MASK);
}

/* DEVICE SETUP
   The low word waits in a shadow register and the whole context takes effect
   on the high write, so the low word is always written first. Transactions
   accepted after a write use the new setting. A driver that changes the
   context of a device with DMA running, or unmaps one of its pages, follows
   it with an invalidation. */
static inline void bg_iommu_set_context(volatile uint32_t *base, unsigned device,
                                        uint64_t context) {
  bg_iommu_write(base, BG_IOMMU_DEV_CTX_LO(device), (uint32_t)context);
  bg_iommu_write(base, BG_IOMMU_DEV_CTX_HI(device), (uint32_t)(context >> 32));
}

static inline void bg_iommu_set_mode(volatile uint32_t *base, unsigned device, unsigned mode,
                                     int supervisor, int sum) {
  uint32_t value = mode & BG_IOMMU_MODE_MASK;
  if (supervisor) value |= BG_IOMMU_DEV_PRIV_S;
  if (sum) value |= BG_IOMMU_DEV_SUM;
  bg_iommu_write(base, BG_IOMMU_DEV_MODE(device), value);
}

/* INVALIDATION
   One command runs at a time. A CMD write while CMD_BUSY is set is ignored
   and sets CMD_ERROR, so wait for CMD_BUSY to clear first. The operands are
   taken when CMD is written. A command completes once no DMA access
   translated before it is in flight, and then CMD_BUSY clears and CMD_DONE
   is set. */
static inline void bg_iommu_invalidate_start(volatile uint32_t *base, unsigned form,
                                             uint64_t vaddr, unsigned pscid) {
  while (bg_iommu_read(base, BG_IOMMU_STATUS) & BG_IOMMU_STATUS_CMD_BUSY) {
  }
  bg_iommu_write(base, BG_IOMMU_CMD_VADDR_LO, (uint32_t)vaddr);
  bg_iommu_write(base, BG_IOMMU_CMD_VADDR_HI, (uint32_t)(vaddr >> 32) & BG_IOMMU_CMD_VADDR_HI_MASK);
  bg_iommu_write(base, BG_IOMMU_CMD_PSCID, pscid & BG_IOMMU_CMD_PSCID_MASK);
  bg_iommu_write(base, BG_IOMMU_CMD, form & BG_IOMMU_INVAL_VADDR_PSCID);
}

static inline void bg_iommu_invalidate(volatile uint32_t *base, unsigned form, uint64_t vaddr,
                                       unsigned pscid) {
  bg_iommu_invalidate_start(base, form, vaddr, pscid);
  while (bg_iommu_read(base, BG_IOMMU_STATUS) & BG_IOMMU_STATUS_CMD_BUSY) {
  }
}

/* FAULT QUEUE
   Records are read in order of arrival through the head registers and
   removed with a write to FQ_POP. A record that finds the queue full is lost
   and sets the overflow flag. */
struct bg_iommu_fault {
  unsigned cause;
  unsigned device;
  unsigned write;
  unsigned id;
  uint64_t addr;
};

static inline int bg_iommu_fault_pop(volatile uint32_t *base, struct bg_iommu_fault *fault) {
  uint32_t info;
  if ((bg_iommu_read(base, BG_IOMMU_FQ_STATUS) & BG_IOMMU_FQ_COUNT_MASK) == 0) return 0;
  info = bg_iommu_read(base, BG_IOMMU_FQ_HEAD_INFO);
  fault->cause = info & BG_IOMMU_FQ_CAUSE_MASK;
  fault->device = (info & BG_IOMMU_FQ_DEVICE) ? BG_IOMMU_CAMERA : BG_IOMMU_DISPLAY;
  fault->write = (info & BG_IOMMU_FQ_WRITE) != 0;
  fault->id = (info >> BG_IOMMU_FQ_ID_SHIFT) & BG_IOMMU_FQ_ID_MASK;
  fault->addr = ((uint64_t)(bg_iommu_read(base, BG_IOMMU_FQ_HEAD_ADDR_HI) &
                            BG_IOMMU_FQ_ADDR_HI_MASK) << 32) |
                bg_iommu_read(base, BG_IOMMU_FQ_HEAD_ADDR_LO);
  bg_iommu_write(base, BG_IOMMU_FQ_POP, 0);
  return 1;
}

#endif
