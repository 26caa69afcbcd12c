module slp_test_basic;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  import "DPI-C" function int slp_regs_count();
  import "DPI-C" function string slp_regs_name(input int index);
  import "DPI-C" function int slp_regs_defined(input int index);
  import "DPI-C" function longint slp_regs_value(input int index);

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "smoke": smoke();
      "regs": regs();
      "regs_header": regs_header();
      default: found = 0;
    endcase
  endtask

  // register identity, one small job of each standard
  task automatic smoke();
    logic [ApbDataW-1:0] id;
    slp_job script;

    tb_top.u_env.reg_read(RegId, id);
    check(id == (Encoder ? IdValueEnc : IdValueDec), $sformatf("ID reads %h", id));
    tb_top.u_env.start();
    tb_top.u_env.gen.max_mbs = 3;
    tb_top.u_env.gen.max_cus = 3;
    script = tb_top.u_env.gen.avc_job();
    tb_top.u_env.submit(tb_top.u_env.make_job(script));
    script = tb_top.u_env.gen.hevc_job();
    tb_top.u_env.submit(tb_top.u_env.make_job(script));
    tb_top.u_env.finish_all(200_000);
  endtask

  typedef struct {
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] reset;
    logic [ApbDataW-1:0] rw_mask;
  } reg_row_t;

  // reset values, writable bits, reserved bits and unlisted offsets
  task automatic regs();
    reg_row_t rows[$];
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] pattern;
    bit slverr;
    logic [ApbAddrW-1:0] unlisted[$];

    rows = '{
        '{RegId, Encoder ? IdValueEnc : IdValueDec, 32'h0},
        '{RegCtrl, 32'h0, 32'h0},
        '{RegStatus, 32'h0, 32'h0},
        '{RegIrqStatus, 32'h0, 32'h0},
        '{RegIrqEnable, 32'h0, 32'h7F},
        '{RegDescBaseLo, 32'h0, 32'hFFFF_FFC0},
        '{RegDescBaseHi, 32'h0, 32'hFF},
        '{RegDescTail, 32'h0, 32'h0},
        '{RegDescHead, 32'h0, 32'h0},
        '{RegCmplBaseLo, 32'h0, 32'hFFFF_FFE0},
        '{RegCmplBaseHi, 32'h0, 32'hFF},
        '{RegCmplHead, 32'h0, 32'h0},
        '{RegCmplTail, 32'h0, 32'h0},
        '{RegTableBaseLo, 32'h0, 32'hFFFF_FFF0},
        '{RegTableBaseHi, 32'h0, 32'hFF},
        '{RegWdogBase, WdogBaseReset, 32'hFFFF_FFFF},
        '{RegWdogPerByte, WdogPerByteReset, 32'hFFFF_FFFF},
        '{RegWdogPerBlock, WdogPerBlockReset, 32'hFFFF_FFFF},
        '{RegBusTimeout, BusTimeoutReset, 32'hFFFF_FFFF},
        '{RegJobCount, 32'h0, 32'h0}
    };

    foreach (rows[i]) begin
      tb_top.u_apb.read_status(rows[i].addr, value, slverr);
      check(!slverr, $sformatf("register %h: pslverr on a listed offset", rows[i].addr));
      check(value == rows[i].reset, $sformatf(
            "register %h resets to %h, expected %h", rows[i].addr, value, rows[i].reset));
    end

    // read-write fields and their reserved bits
    foreach (rows[i]) begin
      if (rows[i].rw_mask == 0) continue;
      for (int p = 0; p < 2; p++) begin
        pattern = (p == 0) ? 32'hFFFF_FFFF : 32'hA5C3_5A3C;
        tb_top.u_apb.write(rows[i].addr, pattern);
        tb_top.u_apb.read(rows[i].addr, value);
        check(value == (pattern & rows[i].rw_mask), $sformatf(
              "register %h: wrote %h, read %h, expected %h",
              rows[i].addr,
              pattern,
              value,
              pattern & rows[i].rw_mask
              ));
      end
      tb_top.u_apb.write(rows[i].addr, rows[i].reset);
    end

    // read-only registers ignore writes
    foreach (rows[i]) begin
      if (rows[i].rw_mask != 0 || rows[i].addr inside {RegCtrl, RegIrqStatus, RegDescTail,
                                                        RegCmplTail})
        continue;
      tb_top.u_apb.write_status(rows[i].addr, 32'hFFFF_FFFF, slverr);
      check(!slverr, $sformatf("write to read-only register %h got pslverr", rows[i].addr));
      tb_top.u_apb.read(rows[i].addr, value);
      check(value == rows[i].reset, $sformatf(
            "read-only register %h changed to %h by a write", rows[i].addr, value));
    end

    // W1S control bits read back 0; ENABLE is the only stored bit
    tb_top.u_apb.write(RegCtrl, 32'hFFFF_FFE0 | (32'(1) << CtrlEnable));
    tb_top.u_apb.read(RegCtrl, value);
    check(value == 32'h1, $sformatf("CTRL reads %h after writing ENABLE and reserved bits", value));
    tb_top.u_apb.write(RegCtrl, 32'h0);
    tb_top.u_apb.read(RegCtrl, value);
    check(value == 32'h0, $sformatf("CTRL reads %h after clearing ENABLE", value));

    // tail pointer: at most 16 descriptors ahead of the head, wider writes ignored
    tb_top.u_apb.write(RegDescTail, 32'd16);
    tb_top.u_apb.read(RegDescTail, value);
    check(value == 32'd16, $sformatf("DESC_TAIL reads %0d after writing 16", value));
    tb_top.u_apb.write(RegDescTail, 32'd17);
    tb_top.u_apb.read(RegDescTail, value);
    check(value == 32'd16, $sformatf("DESC_TAIL reads %0d after writing 17 (ring full)", value));
    tb_top.u_apb.write(RegDescTail, 32'd0);
    tb_top.u_apb.read(RegDescTail, value);
    check(value == 32'd0, $sformatf("DESC_TAIL reads %0d after writing 0", value));
    tb_top.u_apb.read(RegDescHead, value);
    check(value == 32'd0, $sformatf("DESC_HEAD moved to %0d while disabled", value));

    // completion tail and the W1C interrupt status
    tb_top.u_apb.write(RegCmplTail, 32'hFFFF_FFE0);
    tb_top.u_apb.read(RegCmplTail, value);
    check(value == 32'h0, $sformatf("CMPL_TAIL reads %h, reserved bits must read 0", value));
    tb_top.u_apb.write(RegCmplTail, 32'h3);
    tb_top.u_apb.read(RegCmplTail, value);
    check(value == 32'h0, $sformatf("CMPL_TAIL moved ahead of the head to %h", value));
    tb_top.u_apb.write(RegIrqStatus, 32'hFFFF_FFFF);
    tb_top.u_apb.read(RegIrqStatus, value);
    check(value == 32'h0, $sformatf("IRQ_STATUS reads %h with nothing pending", value));

    // unlisted offsets: pslverr, read zero, write nothing
    unlisted = '{12'h050, 12'h054, 12'h080, 12'h100, 12'h400, 12'h800, 12'hFFC};
    foreach (unlisted[i]) begin
      tb_top.u_apb.write_status(unlisted[i], 32'hDEAD_BEEF, slverr);
      check(slverr, $sformatf("write to unlisted offset %h without pslverr", unlisted[i]));
      tb_top.u_apb.read_status(unlisted[i], value, slverr);
      check(slverr, $sformatf("read of unlisted offset %h without pslverr", unlisted[i]));
      check(value == 0, $sformatf("unlisted offset %h reads %h", unlisted[i], value));
    end
    foreach (rows[i]) begin
      tb_top.u_apb.read(rows[i].addr, value);
      check(value == rows[i].reset, $sformatf(
            "register %h reads %h after the unlisted writes", rows[i].addr, value));
    end
  endtask

  // the register header of the software, compiled by the C side, against slp_pkg
  task automatic regs_header();
    longint unsigned expected[string];
    string name;
    int total;
    int seen;

    expected["ID"] = RegId;
    expected["CTRL"] = RegCtrl;
    expected["STATUS"] = RegStatus;
    expected["IRQ_STATUS"] = RegIrqStatus;
    expected["IRQ_ENABLE"] = RegIrqEnable;
    expected["DESC_BASE_LO"] = RegDescBaseLo;
    expected["DESC_BASE_HI"] = RegDescBaseHi;
    expected["DESC_TAIL"] = RegDescTail;
    expected["DESC_HEAD"] = RegDescHead;
    expected["CMPL_BASE_LO"] = RegCmplBaseLo;
    expected["CMPL_BASE_HI"] = RegCmplBaseHi;
    expected["CMPL_HEAD"] = RegCmplHead;
    expected["CMPL_TAIL"] = RegCmplTail;
    expected["TABLE_BASE_LO"] = RegTableBaseLo;
    expected["TABLE_BASE_HI"] = RegTableBaseHi;
    expected["WDOG_BASE"] = RegWdogBase;
    expected["WDOG_PER_BYTE"] = RegWdogPerByte;
    expected["WDOG_PER_BLOCK"] = RegWdogPerBlock;
    expected["BUS_TIMEOUT"] = RegBusTimeout;
    expected["JOB_COUNT"] = RegJobCount;
    expected["ID_DEC"] = IdValueDec;
    expected["ID_ENC"] = IdValueEnc;
    expected["CTRL_ENABLE"] = CtrlEnable;
    expected["CTRL_SOFT_RESET"] = CtrlSoftReset;
    expected["CTRL_ABORT"] = CtrlAbort;
    expected["CTRL_TABLE_LOAD"] = CtrlTableLoad;
    expected["CTRL_CMPL_ERR_CLEAR"] = CtrlCmplErrClear;
    expected["STATUS_BUSY"] = StatusBusy;
    expected["STATUS_TABLES_VALID"] = StatusTablesValid;
    expected["STATUS_TABLE_LOADING"] = StatusTableLoading;
    expected["STATUS_SOFT_RESET"] = StatusSoftReset;
    expected["STATUS_BUS_HANG"] = StatusBusHang;
    expected["STATUS_CMPL_ERR"] = StatusCmplErr;
    expected["STATUS_RUNNING"] = StatusRunning;
    expected["STATUS_CMPL_ERR_SLOT"] = StatusCmplErrSlotLsb;
    expected["IRQ_JOB_DONE"] = IrqJobDone;
    expected["IRQ_JOB_ERROR"] = IrqJobError;
    expected["IRQ_CMPL_ERR"] = IrqCmplErr;
    expected["IRQ_BUS_HANG"] = IrqBusHang;
    expected["IRQ_TABLE_DONE"] = IrqTableDone;
    expected["IRQ_TABLE_ERROR"] = IrqTableError;
    expected["IRQ_SOFT_RESET_DONE"] = IrqSoftResetDone;
    expected["DESC_BYTES"] = DescBytes;
    expected["CMPL_BYTES"] = CmplBytes;
    expected["JOB_RING"] = JobRing;
    expected["TABLE_HEADER_BYTES"] = TableHeaderBytes;
    expected["INIT_BLOCK_BYTES"] = InitBlockBytes;
    expected["SAVED_SET_BYTES"] = SnapBytes;
    expected["CMPL_FLAG_WPP_SAVED"] = CmplFlagWppSaved;
    expected["CMPL_FLAG_DEP_SAVED"] = CmplFlagDepSaved;
    expected["ERR_ARITH_RANGE"] = ErrArithRange;
    expected["ERR_EGK_PREFIX"] = ErrEgkPrefix;
    expected["ERR_LAST_POS"] = ErrLastPos;
    expected["ERR_LEVEL_RANGE"] = ErrLevelRange;
    expected["ERR_SLICE_UNDERRUN"] = ErrSliceUnderrun;
    expected["ERR_TRAILING"] = ErrTrailing;
    expected["ERR_TERM_VALUE"] = ErrTermValue;
    expected["ERR_AXI_READ"] = ErrAxiRead;
    expected["ERR_AXI_WRITE"] = ErrAxiWrite;
    expected["ERR_WATCHDOG"] = ErrWatchdog;
    expected["ERR_BUS_TIMEOUT"] = ErrBusTimeout;
    expected["ERR_DESC"] = ErrDesc;
    expected["ERR_TABLES_INVALID"] = ErrTablesInvalid;
    expected["ERR_SNAPSHOT_INVALID"] = ErrSnapshotInvalid;
    expected["ERR_RECORD_OVERFLOW"] = ErrRecordOverflow;
    expected["ERR_STREAM_OVERFLOW"] = ErrStreamOverflow;
    expected["ERR_REQUEST"] = ErrRequest;
    expected["ERR_PARSER_ABORT"] = ErrParserAbort;
    expected["ERR_HOST_ABORT"] = ErrHostAbort;
    expected["ERR_RECORD_FIELD"] = ErrRecordField;
    expected["ERR_RECORD_EMPTY"] = ErrRecordEmpty;
    expected["ERR_SIGN_PARITY"] = ErrSignParity;
    expected["ERR_RECORD_UNDERRUN"] = ErrRecordUnderrun;

    total = slp_regs_count();
    check(total > 0, "register header not found by the C side");
    seen = 0;
    for (int i = 0; i < total; i++) begin
      name = slp_regs_name(i);
      if (!expected.exists(name)) continue;
      if (slp_regs_defined(i) == 0) begin
        fail($sformatf("register header lacks %s", name));
        continue;
      end
      seen++;
      check(longint'(slp_regs_value(i)) == expected[name], $sformatf(
            "register header: %s is %h, slp_pkg has %h", name, slp_regs_value(i), expected[name]));
    end
    check(seen == expected.num(), $sformatf(
          "register header: %0d of %0d names compared", seen, expected.num()));
    note($sformatf("register header: %0d names agree with slp_pkg", seen));
  endtask

endmodule
