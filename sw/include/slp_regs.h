#ifndef SLP_REGS_H
#define SLP_REGS_H

#include <stdint.h>

#define SLP_BIT(n) (1u << (n))

/* register offsets */
#define SLP_REG_ID 0x000u
#define SLP_REG_CTRL 0x004u
#define SLP_REG_STATUS 0x008u
#define SLP_REG_IRQ_STATUS 0x00Cu
#define SLP_REG_IRQ_ENABLE 0x010u
#define SLP_REG_DESC_BASE_LO 0x014u
#define SLP_REG_DESC_BASE_HI 0x018u
#define SLP_REG_DESC_TAIL 0x01Cu
#define SLP_REG_DESC_HEAD 0x020u
#define SLP_REG_CMPL_BASE_LO 0x024u
#define SLP_REG_CMPL_BASE_HI 0x028u
#define SLP_REG_CMPL_HEAD 0x02Cu
#define SLP_REG_CMPL_TAIL 0x030u
#define SLP_REG_TABLE_BASE_LO 0x034u
#define SLP_REG_TABLE_BASE_HI 0x038u
#define SLP_REG_WDOG_BASE 0x03Cu
#define SLP_REG_WDOG_PER_BYTE 0x040u
#define SLP_REG_WDOG_PER_BLOCK 0x044u
#define SLP_REG_BUS_TIMEOUT 0x048u
#define SLP_REG_JOB_COUNT 0x04Cu

#define SLP_ID_DEC 0x534C0100u
#define SLP_ID_ENC 0x534C0101u

/* CTRL bits; all but ENABLE are write-1 commands */
#define SLP_CTRL_ENABLE 0
#define SLP_CTRL_SOFT_RESET 1
#define SLP_CTRL_ABORT 2
#define SLP_CTRL_TABLE_LOAD 3
#define SLP_CTRL_CMPL_ERR_CLEAR 4

/* STATUS bits */
#define SLP_STATUS_BUSY 0
#define SLP_STATUS_TABLES_VALID 1
#define SLP_STATUS_TABLE_LOADING 2
#define SLP_STATUS_SOFT_RESET 3
#define SLP_STATUS_BUS_HANG 4
#define SLP_STATUS_CMPL_ERR 5
#define SLP_STATUS_RUNNING 6
#define SLP_STATUS_CMPL_ERR_SLOT 8
#define SLP_STATUS_CMPL_ERR_SLOT_MASK 0xFu

/* IRQ_STATUS and IRQ_ENABLE bits */
#define SLP_IRQ_JOB_DONE 0
#define SLP_IRQ_JOB_ERROR 1
#define SLP_IRQ_CMPL_ERR 2
#define SLP_IRQ_BUS_HANG 3
#define SLP_IRQ_TABLE_DONE 4
#define SLP_IRQ_TABLE_ERROR 5
#define SLP_IRQ_SOFT_RESET_DONE 6
#define SLP_IRQ_ALL 0x7Fu

/* reset values */
#define SLP_WDOG_BASE_RESET 20000u
#define SLP_WDOG_PER_BYTE_RESET 64u
#define SLP_WDOG_PER_BLOCK_RESET 1024u
#define SLP_BUS_TIMEOUT_RESET 65536u

/* rings and the table image */
#define SLP_JOB_RING 16
#define SLP_RING_PTR_MASK 0x1Fu
#define SLP_DESC_BYTES 64
#define SLP_CMPL_BYTES 32
#define SLP_TABLE_HEADER_BYTES 1024
#define SLP_INIT_BLOCK_BYTES 512
#define SLP_SAVED_SET_BYTES 512
#define SLP_SAVED_SET_ALIGN 512
#define SLP_LPS_TABLE_OFFSET 0
#define SLP_MPS_TRANS_OFFSET 256
#define SLP_LPS_TRANS_OFFSET 320
#define SLP_QP_MAX 51

/* byte offset of the initial-state block of a job within the table image */
#define SLP_INIT_BLOCK_OFFSET(standard, init_type, qp)                                      \
  (SLP_TABLE_HEADER_BYTES +                                                                \
   SLP_INIT_BLOCK_BYTES * ((((uint32_t)(standard) & 1u) << 8) |                            \
                           (((uint32_t)(init_type) & 3u) << 6) | ((uint32_t)(qp) & 0x3Fu)))

/* error codes (completion record byte 2) */
#define SLP_ERR_NONE 0x00
#define SLP_ERR_ARITH_RANGE 0x01
#define SLP_ERR_EGK_PREFIX 0x02
#define SLP_ERR_LAST_POS 0x03
#define SLP_ERR_LEVEL_RANGE 0x04
#define SLP_ERR_SLICE_UNDERRUN 0x05
#define SLP_ERR_TRAILING 0x06
#define SLP_ERR_TERM_VALUE 0x07
#define SLP_ERR_AXI_READ 0x10
#define SLP_ERR_AXI_WRITE 0x11
#define SLP_ERR_WATCHDOG 0x12
#define SLP_ERR_BUS_TIMEOUT 0x13
#define SLP_ERR_DESC 0x20
#define SLP_ERR_TABLES_INVALID 0x21
#define SLP_ERR_SNAPSHOT_INVALID 0x22
#define SLP_ERR_RECORD_OVERFLOW 0x23
#define SLP_ERR_STREAM_OVERFLOW 0x24
#define SLP_ERR_REQUEST 0x25
#define SLP_ERR_PARSER_ABORT 0x27
#define SLP_ERR_HOST_ABORT 0x28
#define SLP_ERR_RECORD_FIELD 0x29
#define SLP_ERR_RECORD_EMPTY 0x2A
#define SLP_ERR_SIGN_PARITY 0x2B
#define SLP_ERR_RECORD_UNDERRUN 0x2C

/* job descriptor, 64 bytes, little-endian */
struct slp_desc {
  uint32_t ctrl;
  uint32_t slice_addr_lo;
  uint32_t slice_addr_hi; /* bits [7:0], the rest must be zero */
  uint32_t slice_len;
  uint32_t record_addr_lo;
  uint32_t record_addr_hi; /* bits [7:0], the rest must be zero */
  uint32_t record_len;
  uint32_t init_addr_lo; /* saved set read with INIT_SAVED, 512-byte aligned */
  uint32_t init_addr_hi; /* bits [7:0], the rest must be zero */
  uint32_t wpp_addr_lo;  /* wavefront save address, 512-byte aligned */
  uint32_t wpp_addr_hi;  /* bits [7:0], the rest must be zero */
  uint32_t dep_addr_lo;  /* dependent-slice save address, 512-byte aligned */
  uint32_t dep_addr_hi;  /* bits [7:0], the rest must be zero */
  uint32_t save;         /* SAVE_WPP [0], SAVE_DEP [1], the rest must be zero */
  uint32_t reserved[2];
};

#define SLP_STD_AVC 0u
#define SLP_STD_HEVC 1u

#define SLP_DESC_STANDARD_SHIFT 0
#define SLP_DESC_STANDARD_MASK 0x3u
#define SLP_DESC_INIT_TYPE_SHIFT 2
#define SLP_DESC_INIT_TYPE_MASK 0x3u
#define SLP_DESC_SLICE_QP_SHIFT 4
#define SLP_DESC_SLICE_QP_MASK 0x3Fu
#define SLP_DESC_FIELD_PIC_SHIFT 10
#define SLP_DESC_SIGN_HIDING_SHIFT 11
#define SLP_DESC_INIT_SAVED_SHIFT 12
#define SLP_DESC_ZERO_PREFIX_SHIFT 13
#define SLP_DESC_ZERO_PREFIX_MASK 0x3u
#define SLP_DESC_TAG_SHIFT 16
#define SLP_DESC_TAG_MASK 0xFFFFu

/* word 13 */
#define SLP_DESC_SAVE_WPP_SHIFT 0
#define SLP_DESC_SAVE_DEP_SHIFT 1

static inline uint32_t slp_desc_ctrl(uint32_t standard, uint32_t init_type, uint32_t slice_qp,
                                     uint32_t field_pic, uint32_t sign_hiding,
                                     uint32_t init_saved, uint32_t zero_prefix,
                                     uint32_t tag) {
  return ((standard & SLP_DESC_STANDARD_MASK) << SLP_DESC_STANDARD_SHIFT) |
         ((init_type & SLP_DESC_INIT_TYPE_MASK) << SLP_DESC_INIT_TYPE_SHIFT) |
         ((slice_qp & SLP_DESC_SLICE_QP_MASK) << SLP_DESC_SLICE_QP_SHIFT) |
         ((field_pic & 1u) << SLP_DESC_FIELD_PIC_SHIFT) |
         ((sign_hiding & 1u) << SLP_DESC_SIGN_HIDING_SHIFT) |
         ((init_saved & 1u) << SLP_DESC_INIT_SAVED_SHIFT) |
         ((zero_prefix & SLP_DESC_ZERO_PREFIX_MASK) << SLP_DESC_ZERO_PREFIX_SHIFT) |
         ((tag & SLP_DESC_TAG_MASK) << SLP_DESC_TAG_SHIFT);
}

/* completion record, 32 bytes, little-endian */
struct slp_cmpl {
  uint32_t info; /* tag [15:0], code [23:16], flags [31:24] */
  uint32_t err_pos;
  uint32_t stream_bytes;
  uint32_t record_bytes;
  uint32_t regular_bins;
  uint32_t bypass_bins;
  uint32_t term_blocks; /* terminate bins [15:0], residual blocks [31:16] */
  uint32_t cycles;
};

#define SLP_CMPL_TAG(info) ((info) & 0xFFFFu)
#define SLP_CMPL_CODE(info) (((info) >> 16) & 0xFFu)
#define SLP_CMPL_FLAGS(info) (((info) >> 24) & 0xFFu)
#define SLP_CMPL_TERM_BINS(term_blocks) ((term_blocks) & 0xFFFFu)
#define SLP_CMPL_BLOCKS(term_blocks) (((term_blocks) >> 16) & 0xFFFFu)

/* bits of the flags byte */
#define SLP_CMPL_FLAG_ERROR 0
#define SLP_CMPL_FLAG_OVERFLOW 1
#define SLP_CMPL_FLAG_NOT_RUN 2
#define SLP_CMPL_FLAG_WPP_SAVED 3
#define SLP_CMPL_FLAG_DEP_SAVED 4

#if defined(__STDC_VERSION__) && (__STDC_VERSION__ >= 201112L)
_Static_assert(sizeof(struct slp_desc) == SLP_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct slp_cmpl) == SLP_CMPL_BYTES, "completion record size");
#endif

#endif
