#ifndef SLP_RDO_REGS_H
#define SLP_RDO_REGS_H

#include <stdint.h>

#define SLP_RDO_BIT(n) (1u << (n))

/* register offsets */
#define SLP_RDO_REG_ID 0x000u
#define SLP_RDO_REG_CTRL 0x004u
#define SLP_RDO_REG_STATUS 0x008u
#define SLP_RDO_REG_IRQ_STATUS 0x00Cu
#define SLP_RDO_REG_IRQ_ENABLE 0x010u
#define SLP_RDO_REG_TABLE_BASE_LO 0x014u
#define SLP_RDO_REG_TABLE_BASE_HI 0x018u
#define SLP_RDO_REG_BUS_TIMEOUT 0x01Cu
#define SLP_RDO_REG_FIRST_ERROR 0x020u
#define SLP_RDO_REG_ERROR_COUNT 0x024u
#define SLP_RDO_REG_DECISION_COUNT 0x028u
#define SLP_RDO_REG_CANDIDATE_COUNT 0x02Cu
#define SLP_RDO_REG_REGULAR_COUNT 0x030u
#define SLP_RDO_REG_BYPASS_COUNT 0x034u
#define SLP_RDO_REG_TERM_COUNT 0x038u

#define SLP_RDO_ID 0x534C0200u

/* CTRL bits, write-1 commands that read 0 */
#define SLP_RDO_CTRL_TABLE_LOAD 0
#define SLP_RDO_CTRL_COUNT_CLEAR 1

/* STATUS bits */
#define SLP_RDO_STATUS_BUSY 0
#define SLP_RDO_STATUS_TABLES_VALID 1
#define SLP_RDO_STATUS_TABLE_LOADING 2
#define SLP_RDO_STATUS_BASE_VALID 3
#define SLP_RDO_STATUS_BUS_HANG 4

/* IRQ_STATUS and IRQ_ENABLE bits */
#define SLP_RDO_IRQ_TABLE_DONE 0
#define SLP_RDO_IRQ_TABLE_ERROR 1
#define SLP_RDO_IRQ_ERROR 2
#define SLP_RDO_IRQ_BUS_HANG 3
#define SLP_RDO_IRQ_ALL 0xFu

/* FIRST_ERROR fields; write VALID to clear the capture */
#define SLP_RDO_FIRST_ERROR_CODE(v) ((v) & 0xFFu)
#define SLP_RDO_FIRST_ERROR_VALID 8
#define SLP_RDO_FIRST_ERROR_TAG(v) (((v) >> 16) & 0xFFFFu)

/* reset values and the table image */
#define SLP_RDO_BUS_TIMEOUT_RESET 65536u
#define SLP_RDO_TABLE_ALIGN 16
#define SLP_RDO_SET_BYTES 512
#define SLP_RDO_SET_ALIGN 512
#define SLP_RDO_COST_TABLE_OFFSET 384
#define SLP_RDO_TERM_COST_OFFSET 640
#define SLP_RDO_INIT_BLOCK_OFFSET(standard, init_type, qp)                                  \
  (1024u + 512u * ((((uint32_t)(standard) & 1u) << 8) | (((uint32_t)(init_type) & 3u) << 6) | \
                   ((uint32_t)(qp) & 0x3Fu)))

/* regular bin cost entry, 16-bit little-endian in units of 1/4096 bit */
#define SLP_RDO_COST_OFFSET(state, lps) (SLP_RDO_COST_TABLE_OFFSET + 4u * (state) + 2u * (lps))
#define SLP_RDO_COST_ONE_BIT 4096u

/* result status codes (slp_rdo_err_e), also the FIRST_ERROR code */
#define SLP_RDO_OK 0x00
#define SLP_RDO_ERR_TABLES 0x01
#define SLP_RDO_ERR_BASE 0x02
#define SLP_RDO_ERR_AXI_READ 0x03
#define SLP_RDO_ERR_AXI_WRITE 0x04
#define SLP_RDO_ERR_BUS_TIMEOUT 0x05
#define SLP_RDO_ERR_ADDRESS 0x06
#define SLP_RDO_ERR_FIELD 0x07
#define SLP_RDO_ERR_CLOSED 0x08
#define SLP_RDO_ERR_STRAY 0x09
#define SLP_RDO_ERR_RECORD_ORDER 0x0A
#define SLP_RDO_ERR_CTX_RANGE 0x0B
#define SLP_RDO_ERR_RECORD_FIELD 0x0C
#define SLP_RDO_ERR_RECORD_EMPTY 0x0D
#define SLP_RDO_ERR_SIGN_PARITY 0x0E
#define SLP_RDO_ERR_NO_VALID 0x0F
#define SLP_RDO_ERR_TABLE_LOAD 0x10

/* request item op codes (slp_rdo_op_e) */
#define SLP_RDO_ITEM_SETUP 0
#define SLP_RDO_ITEM_SAVE 1
#define SLP_RDO_ITEM_DEC_BEGIN 2
#define SLP_RDO_ITEM_CAND_BEGIN 3
#define SLP_RDO_ITEM_REGULAR 4
#define SLP_RDO_ITEM_BYPASS 5
#define SLP_RDO_ITEM_TERMINATE 6
#define SLP_RDO_ITEM_UNIT 7
#define SLP_RDO_ITEM_RESIDUAL 8
#define SLP_RDO_ITEM_RECORD 9
#define SLP_RDO_ITEM_CAND_END 10
#define SLP_RDO_ITEM_DEC_END 11

/* setup state sources (slp_rdo_src_e) */
#define SLP_RDO_SRC_INIT 0
#define SLP_RDO_SRC_SAVED 1
#define SLP_RDO_SRC_KEEP 2

/* result kinds (slp_rdo_rsp_e) */
#define SLP_RDO_RSP_SETUP 0
#define SLP_RDO_RSP_SAVE 1
#define SLP_RDO_RSP_CANDIDATE 2
#define SLP_RDO_RSP_DECISION 3

#endif
