#include <stdint.h>

/* found next to this file, so no include path is needed */
#if defined(__has_include)
#if __has_include("../../sw/include/slp_regs.h")
#include "../../sw/include/slp_regs.h"
#define SLP_REGS_HEADER 1
#endif
#endif

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  int defined;
  long long value;
} slp_regs_row_t;

/* Offsets are SLP_REG_<register>, every other value SLP_<name>; a name the
   header lacks compiles to a row marked undefined. */
#define ROW(label, macro) {label, 1, (long long)(macro)}
#define NONE(label) {label, 0, 0}

static const slp_regs_row_t rows[] = {
#ifdef SLP_REGS_HEADER
#ifdef SLP_REG_ID
    ROW("ID", SLP_REG_ID),
#else
    NONE("ID"),
#endif
#ifdef SLP_REG_CTRL
    ROW("CTRL", SLP_REG_CTRL),
#else
    NONE("CTRL"),
#endif
#ifdef SLP_REG_STATUS
    ROW("STATUS", SLP_REG_STATUS),
#else
    NONE("STATUS"),
#endif
#ifdef SLP_REG_IRQ_STATUS
    ROW("IRQ_STATUS", SLP_REG_IRQ_STATUS),
#else
    NONE("IRQ_STATUS"),
#endif
#ifdef SLP_REG_IRQ_ENABLE
    ROW("IRQ_ENABLE", SLP_REG_IRQ_ENABLE),
#else
    NONE("IRQ_ENABLE"),
#endif
#ifdef SLP_REG_DESC_BASE_LO
    ROW("DESC_BASE_LO", SLP_REG_DESC_BASE_LO),
#else
    NONE("DESC_BASE_LO"),
#endif
#ifdef SLP_REG_DESC_BASE_HI
    ROW("DESC_BASE_HI", SLP_REG_DESC_BASE_HI),
#else
    NONE("DESC_BASE_HI"),
#endif
#ifdef SLP_REG_DESC_TAIL
    ROW("DESC_TAIL", SLP_REG_DESC_TAIL),
#else
    NONE("DESC_TAIL"),
#endif
#ifdef SLP_REG_DESC_HEAD
    ROW("DESC_HEAD", SLP_REG_DESC_HEAD),
#else
    NONE("DESC_HEAD"),
#endif
#ifdef SLP_REG_CMPL_BASE_LO
    ROW("CMPL_BASE_LO", SLP_REG_CMPL_BASE_LO),
#else
    NONE("CMPL_BASE_LO"),
#endif
#ifdef SLP_REG_CMPL_BASE_HI
    ROW("CMPL_BASE_HI", SLP_REG_CMPL_BASE_HI),
#else
    NONE("CMPL_BASE_HI"),
#endif
#ifdef SLP_REG_CMPL_HEAD
    ROW("CMPL_HEAD", SLP_REG_CMPL_HEAD),
#else
    NONE("CMPL_HEAD"),
#endif
#ifdef SLP_REG_CMPL_TAIL
    ROW("CMPL_TAIL", SLP_REG_CMPL_TAIL),
#else
    NONE("CMPL_TAIL"),
#endif
#ifdef SLP_REG_TABLE_BASE_LO
    ROW("TABLE_BASE_LO", SLP_REG_TABLE_BASE_LO),
#else
    NONE("TABLE_BASE_LO"),
#endif
#ifdef SLP_REG_TABLE_BASE_HI
    ROW("TABLE_BASE_HI", SLP_REG_TABLE_BASE_HI),
#else
    NONE("TABLE_BASE_HI"),
#endif
#ifdef SLP_REG_WDOG_BASE
    ROW("WDOG_BASE", SLP_REG_WDOG_BASE),
#else
    NONE("WDOG_BASE"),
#endif
#ifdef SLP_REG_WDOG_PER_BYTE
    ROW("WDOG_PER_BYTE", SLP_REG_WDOG_PER_BYTE),
#else
    NONE("WDOG_PER_BYTE"),
#endif
#ifdef SLP_REG_WDOG_PER_BLOCK
    ROW("WDOG_PER_BLOCK", SLP_REG_WDOG_PER_BLOCK),
#else
    NONE("WDOG_PER_BLOCK"),
#endif
#ifdef SLP_REG_BUS_TIMEOUT
    ROW("BUS_TIMEOUT", SLP_REG_BUS_TIMEOUT),
#else
    NONE("BUS_TIMEOUT"),
#endif
#ifdef SLP_REG_JOB_COUNT
    ROW("JOB_COUNT", SLP_REG_JOB_COUNT),
#else
    NONE("JOB_COUNT"),
#endif
#ifdef SLP_ID_DEC
    ROW("ID_DEC", SLP_ID_DEC),
#else
    NONE("ID_DEC"),
#endif
#ifdef SLP_ID_ENC
    ROW("ID_ENC", SLP_ID_ENC),
#else
    NONE("ID_ENC"),
#endif
#ifdef SLP_CTRL_ENABLE
    ROW("CTRL_ENABLE", SLP_CTRL_ENABLE),
#else
    NONE("CTRL_ENABLE"),
#endif
#ifdef SLP_CTRL_SOFT_RESET
    ROW("CTRL_SOFT_RESET", SLP_CTRL_SOFT_RESET),
#else
    NONE("CTRL_SOFT_RESET"),
#endif
#ifdef SLP_CTRL_ABORT
    ROW("CTRL_ABORT", SLP_CTRL_ABORT),
#else
    NONE("CTRL_ABORT"),
#endif
#ifdef SLP_CTRL_TABLE_LOAD
    ROW("CTRL_TABLE_LOAD", SLP_CTRL_TABLE_LOAD),
#else
    NONE("CTRL_TABLE_LOAD"),
#endif
#ifdef SLP_CTRL_CMPL_ERR_CLEAR
    ROW("CTRL_CMPL_ERR_CLEAR", SLP_CTRL_CMPL_ERR_CLEAR),
#else
    NONE("CTRL_CMPL_ERR_CLEAR"),
#endif
#ifdef SLP_STATUS_BUSY
    ROW("STATUS_BUSY", SLP_STATUS_BUSY),
#else
    NONE("STATUS_BUSY"),
#endif
#ifdef SLP_STATUS_TABLES_VALID
    ROW("STATUS_TABLES_VALID", SLP_STATUS_TABLES_VALID),
#else
    NONE("STATUS_TABLES_VALID"),
#endif
#ifdef SLP_STATUS_TABLE_LOADING
    ROW("STATUS_TABLE_LOADING", SLP_STATUS_TABLE_LOADING),
#else
    NONE("STATUS_TABLE_LOADING"),
#endif
#ifdef SLP_STATUS_SOFT_RESET
    ROW("STATUS_SOFT_RESET", SLP_STATUS_SOFT_RESET),
#else
    NONE("STATUS_SOFT_RESET"),
#endif
#ifdef SLP_STATUS_BUS_HANG
    ROW("STATUS_BUS_HANG", SLP_STATUS_BUS_HANG),
#else
    NONE("STATUS_BUS_HANG"),
#endif
#ifdef SLP_STATUS_CMPL_ERR
    ROW("STATUS_CMPL_ERR", SLP_STATUS_CMPL_ERR),
#else
    NONE("STATUS_CMPL_ERR"),
#endif
#ifdef SLP_STATUS_RUNNING
    ROW("STATUS_RUNNING", SLP_STATUS_RUNNING),
#else
    NONE("STATUS_RUNNING"),
#endif
#ifdef SLP_STATUS_CMPL_ERR_SLOT
    ROW("STATUS_CMPL_ERR_SLOT", SLP_STATUS_CMPL_ERR_SLOT),
#else
    NONE("STATUS_CMPL_ERR_SLOT"),
#endif
#ifdef SLP_IRQ_JOB_DONE
    ROW("IRQ_JOB_DONE", SLP_IRQ_JOB_DONE),
#else
    NONE("IRQ_JOB_DONE"),
#endif
#ifdef SLP_IRQ_JOB_ERROR
    ROW("IRQ_JOB_ERROR", SLP_IRQ_JOB_ERROR),
#else
    NONE("IRQ_JOB_ERROR"),
#endif
#ifdef SLP_IRQ_CMPL_ERR
    ROW("IRQ_CMPL_ERR", SLP_IRQ_CMPL_ERR),
#else
    NONE("IRQ_CMPL_ERR"),
#endif
#ifdef SLP_IRQ_BUS_HANG
    ROW("IRQ_BUS_HANG", SLP_IRQ_BUS_HANG),
#else
    NONE("IRQ_BUS_HANG"),
#endif
#ifdef SLP_IRQ_TABLE_DONE
    ROW("IRQ_TABLE_DONE", SLP_IRQ_TABLE_DONE),
#else
    NONE("IRQ_TABLE_DONE"),
#endif
#ifdef SLP_IRQ_TABLE_ERROR
    ROW("IRQ_TABLE_ERROR", SLP_IRQ_TABLE_ERROR),
#else
    NONE("IRQ_TABLE_ERROR"),
#endif
#ifdef SLP_IRQ_SOFT_RESET_DONE
    ROW("IRQ_SOFT_RESET_DONE", SLP_IRQ_SOFT_RESET_DONE),
#else
    NONE("IRQ_SOFT_RESET_DONE"),
#endif
#ifdef SLP_DESC_BYTES
    ROW("DESC_BYTES", SLP_DESC_BYTES),
#else
    NONE("DESC_BYTES"),
#endif
#ifdef SLP_CMPL_BYTES
    ROW("CMPL_BYTES", SLP_CMPL_BYTES),
#else
    NONE("CMPL_BYTES"),
#endif
#ifdef SLP_JOB_RING
    ROW("JOB_RING", SLP_JOB_RING),
#else
    NONE("JOB_RING"),
#endif
#ifdef SLP_TABLE_HEADER_BYTES
    ROW("TABLE_HEADER_BYTES", SLP_TABLE_HEADER_BYTES),
#else
    NONE("TABLE_HEADER_BYTES"),
#endif
#ifdef SLP_INIT_BLOCK_BYTES
    ROW("INIT_BLOCK_BYTES", SLP_INIT_BLOCK_BYTES),
#else
    NONE("INIT_BLOCK_BYTES"),
#endif
#ifdef SLP_SAVED_SET_BYTES
    ROW("SAVED_SET_BYTES", SLP_SAVED_SET_BYTES),
#else
    NONE("SAVED_SET_BYTES"),
#endif
#ifdef SLP_CMPL_FLAG_WPP_SAVED
    ROW("CMPL_FLAG_WPP_SAVED", SLP_CMPL_FLAG_WPP_SAVED),
#else
    NONE("CMPL_FLAG_WPP_SAVED"),
#endif
#ifdef SLP_CMPL_FLAG_DEP_SAVED
    ROW("CMPL_FLAG_DEP_SAVED", SLP_CMPL_FLAG_DEP_SAVED),
#else
    NONE("CMPL_FLAG_DEP_SAVED"),
#endif
#ifdef SLP_ERR_ARITH_RANGE
    ROW("ERR_ARITH_RANGE", SLP_ERR_ARITH_RANGE),
#else
    NONE("ERR_ARITH_RANGE"),
#endif
#ifdef SLP_ERR_EGK_PREFIX
    ROW("ERR_EGK_PREFIX", SLP_ERR_EGK_PREFIX),
#else
    NONE("ERR_EGK_PREFIX"),
#endif
#ifdef SLP_ERR_LAST_POS
    ROW("ERR_LAST_POS", SLP_ERR_LAST_POS),
#else
    NONE("ERR_LAST_POS"),
#endif
#ifdef SLP_ERR_LEVEL_RANGE
    ROW("ERR_LEVEL_RANGE", SLP_ERR_LEVEL_RANGE),
#else
    NONE("ERR_LEVEL_RANGE"),
#endif
#ifdef SLP_ERR_SLICE_UNDERRUN
    ROW("ERR_SLICE_UNDERRUN", SLP_ERR_SLICE_UNDERRUN),
#else
    NONE("ERR_SLICE_UNDERRUN"),
#endif
#ifdef SLP_ERR_TRAILING
    ROW("ERR_TRAILING", SLP_ERR_TRAILING),
#else
    NONE("ERR_TRAILING"),
#endif
#ifdef SLP_ERR_TERM_VALUE
    ROW("ERR_TERM_VALUE", SLP_ERR_TERM_VALUE),
#else
    NONE("ERR_TERM_VALUE"),
#endif
#ifdef SLP_ERR_AXI_READ
    ROW("ERR_AXI_READ", SLP_ERR_AXI_READ),
#else
    NONE("ERR_AXI_READ"),
#endif
#ifdef SLP_ERR_AXI_WRITE
    ROW("ERR_AXI_WRITE", SLP_ERR_AXI_WRITE),
#else
    NONE("ERR_AXI_WRITE"),
#endif
#ifdef SLP_ERR_WATCHDOG
    ROW("ERR_WATCHDOG", SLP_ERR_WATCHDOG),
#else
    NONE("ERR_WATCHDOG"),
#endif
#ifdef SLP_ERR_BUS_TIMEOUT
    ROW("ERR_BUS_TIMEOUT", SLP_ERR_BUS_TIMEOUT),
#else
    NONE("ERR_BUS_TIMEOUT"),
#endif
#ifdef SLP_ERR_DESC
    ROW("ERR_DESC", SLP_ERR_DESC),
#else
    NONE("ERR_DESC"),
#endif
#ifdef SLP_ERR_TABLES_INVALID
    ROW("ERR_TABLES_INVALID", SLP_ERR_TABLES_INVALID),
#else
    NONE("ERR_TABLES_INVALID"),
#endif
#ifdef SLP_ERR_SNAPSHOT_INVALID
    ROW("ERR_SNAPSHOT_INVALID", SLP_ERR_SNAPSHOT_INVALID),
#else
    NONE("ERR_SNAPSHOT_INVALID"),
#endif
#ifdef SLP_ERR_RECORD_OVERFLOW
    ROW("ERR_RECORD_OVERFLOW", SLP_ERR_RECORD_OVERFLOW),
#else
    NONE("ERR_RECORD_OVERFLOW"),
#endif
#ifdef SLP_ERR_STREAM_OVERFLOW
    ROW("ERR_STREAM_OVERFLOW", SLP_ERR_STREAM_OVERFLOW),
#else
    NONE("ERR_STREAM_OVERFLOW"),
#endif
#ifdef SLP_ERR_REQUEST
    ROW("ERR_REQUEST", SLP_ERR_REQUEST),
#else
    NONE("ERR_REQUEST"),
#endif
#ifdef SLP_ERR_PARSER_ABORT
    ROW("ERR_PARSER_ABORT", SLP_ERR_PARSER_ABORT),
#else
    NONE("ERR_PARSER_ABORT"),
#endif
#ifdef SLP_ERR_HOST_ABORT
    ROW("ERR_HOST_ABORT", SLP_ERR_HOST_ABORT),
#else
    NONE("ERR_HOST_ABORT"),
#endif
#ifdef SLP_ERR_RECORD_FIELD
    ROW("ERR_RECORD_FIELD", SLP_ERR_RECORD_FIELD),
#else
    NONE("ERR_RECORD_FIELD"),
#endif
#ifdef SLP_ERR_RECORD_EMPTY
    ROW("ERR_RECORD_EMPTY", SLP_ERR_RECORD_EMPTY),
#else
    NONE("ERR_RECORD_EMPTY"),
#endif
#ifdef SLP_ERR_SIGN_PARITY
    ROW("ERR_SIGN_PARITY", SLP_ERR_SIGN_PARITY),
#else
    NONE("ERR_SIGN_PARITY"),
#endif
#ifdef SLP_ERR_RECORD_UNDERRUN
    ROW("ERR_RECORD_UNDERRUN", SLP_ERR_RECORD_UNDERRUN),
#else
    NONE("ERR_RECORD_UNDERRUN"),
#endif
#endif
    NONE("")};

int slp_regs_count(void) {
#ifdef SLP_REGS_HEADER
  return (int)(sizeof(rows) / sizeof(rows[0])) - 1;
#else
  return 0;
#endif
}

const char *slp_regs_name(int index) { return rows[index].name; }

int slp_regs_defined(int index) { return rows[index].defined; }

long long slp_regs_value(int index) { return rows[index].value; }

#ifdef __cplusplus
}
#endif
