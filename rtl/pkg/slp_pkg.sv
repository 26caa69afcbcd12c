package slp_pkg;

  // bus widths
  localparam int unsigned AddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned ReadBurstsMax = 8;
  localparam int unsigned WriteBurstsMax = 8;

  // contexts and states
  localparam int unsigned CtxW = 9;
  localparam int unsigned NumCtx = 512;
  localparam int unsigned StateW = 7;
  localparam int unsigned PStateW = 6;
  localparam int unsigned NumPState = 64;
  localparam int unsigned LpsW = 8;
  localparam int unsigned RangeW = 9;
  localparam int unsigned InitStatesPerCycle = 8;
  localparam int unsigned StatesPerBeat = BeatBytes;

  // extended table row: a state's LPS ranges, those of both successors, and the successors
  typedef logic [3:0][LpsW-1:0] slp_lps_quad_t;

  typedef struct packed {
    slp_lps_quad_t lps;
    slp_lps_quad_t lps_mps;
    slp_lps_quad_t lps_lps;
    logic [PStateW-1:0] next_mps;
    logic [PStateW-1:0] next_lps;
  } slp_ext_row_t;

  // jobs
  localparam int unsigned JobRing = 16;
  localparam int unsigned RingPtrW = 5;
  localparam int unsigned JobTagW = 16;
  localparam int unsigned BlkTagW = 16;
  localparam int unsigned LenW = 32;
  localparam int unsigned QpW = 6;
  localparam int unsigned QpMax = 51;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBeats = DescBytes / BeatBytes;
  localparam int unsigned CmplBytes = 32;
  localparam int unsigned CmplBeats = CmplBytes / BeatBytes;
  localparam int unsigned TableHeaderBytes = 1024;
  localparam int unsigned TableHeaderBeats = TableHeaderBytes / BeatBytes;
  localparam int unsigned TableUsedBeats = 24;
  localparam int unsigned InitBlockBytes = 512;
  localparam int unsigned InitBlockBeats = InitBlockBytes / BeatBytes;
  localparam int unsigned LpsTableOffset = 0;
  localparam int unsigned MpsTransOffset = 256;
  localparam int unsigned LpsTransOffset = 320;

  // coefficients and records
  localparam int unsigned CoefW = 16;
  localparam int unsigned SbCoefs = 16;
  localparam int unsigned SbBeats = 2;
  localparam int unsigned MaxSubBlocks = 64;
  localparam int unsigned SbCountW = 7;
  localparam logic [3:0] RecordMagic = 4'hB;
  localparam int unsigned Log2SizeW = 3;

  // decoder error limits
  localparam int unsigned AvcEg0PrefixMax = 14;
  localparam int unsigned HevcRemPrefixMax = 17;
  localparam int signed LevelMin = -32768;
  localparam int signed LevelMax = 32767;

  // window and packer
  localparam int unsigned WindowW = 64;
  localparam int unsigned WindowCountW = 7;
  localparam int unsigned TakeMax = 24;
  localparam int unsigned TakeW = 5;
  localparam int unsigned PackW = 64;
  localparam int unsigned PackCountW = 7;

  // axi stream ids
  localparam logic [AxiIdW-1:0] IdDesc = 4'd0;
  localparam logic [AxiIdW-1:0] IdTable = 4'd1;
  localparam logic [AxiIdW-1:0] IdSliceRd = 4'd2;
  localparam logic [AxiIdW-1:0] IdRecordRd = 4'd3;
  localparam logic [AxiIdW-1:0] IdRecordWr = 4'd8;
  localparam logic [AxiIdW-1:0] IdSliceWr = 4'd9;
  localparam logic [AxiIdW-1:0] IdCmplWr = 4'd10;
  localparam logic [AxiIdW-1:0] IdSnapWr = 4'd11;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // register offsets
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] RegDescBaseLo = 12'h014;
  localparam logic [ApbAddrW-1:0] RegDescBaseHi = 12'h018;
  localparam logic [ApbAddrW-1:0] RegDescTail = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegDescHead = 12'h020;
  localparam logic [ApbAddrW-1:0] RegCmplBaseLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegCmplBaseHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegCmplHead = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegCmplTail = 12'h030;
  localparam logic [ApbAddrW-1:0] RegTableBaseLo = 12'h034;
  localparam logic [ApbAddrW-1:0] RegTableBaseHi = 12'h038;
  localparam logic [ApbAddrW-1:0] RegWdogBase = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegWdogPerByte = 12'h040;
  localparam logic [ApbAddrW-1:0] RegWdogPerBlock = 12'h044;
  localparam logic [ApbAddrW-1:0] RegBusTimeout = 12'h048;
  localparam logic [ApbAddrW-1:0] RegJobCount = 12'h04C;

  localparam logic [ApbDataW-1:0] IdValueDec = 32'h534C_0100;
  localparam logic [ApbDataW-1:0] IdValueEnc = 32'h534C_0101;

  // register fields
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlSoftReset = 1;
  localparam int unsigned CtrlAbort = 2;
  localparam int unsigned CtrlTableLoad = 3;
  localparam int unsigned CtrlCmplErrClear = 4;

  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusTablesValid = 1;
  localparam int unsigned StatusTableLoading = 2;
  localparam int unsigned StatusSoftReset = 3;
  localparam int unsigned StatusBusHang = 4;
  localparam int unsigned StatusCmplErr = 5;
  localparam int unsigned StatusRunning = 6;
  localparam int unsigned StatusCmplErrSlotLsb = 8;

  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqJobError = 1;
  localparam int unsigned IrqCmplErr = 2;
  localparam int unsigned IrqBusHang = 3;
  localparam int unsigned IrqTableDone = 4;
  localparam int unsigned IrqTableError = 5;
  localparam int unsigned IrqSoftResetDone = 6;
  localparam int unsigned IrqW = 7;

  localparam logic [31:0] WdogBaseReset = 32'd20000;
  localparam logic [31:0] WdogPerByteReset = 32'd64;
  localparam logic [31:0] WdogPerBlockReset = 32'd1024;
  localparam logic [31:0] BusTimeoutReset = 32'd65536;

  typedef enum logic [1:0] {
    StdAvc  = 2'd0,
    StdHevc = 2'd1
  } slp_std_e;

  typedef enum logic [7:0] {
    ErrNone = 8'h00,
    ErrArithRange = 8'h01,
    ErrEgkPrefix = 8'h02,
    ErrLastPos = 8'h03,
    ErrLevelRange = 8'h04,
    ErrSliceUnderrun = 8'h05,
    ErrTrailing = 8'h06,
    ErrTermValue = 8'h07,
    ErrAxiRead = 8'h10,
    ErrAxiWrite = 8'h11,
    ErrWatchdog = 8'h12,
    ErrBusTimeout = 8'h13,
    ErrDesc = 8'h20,
    ErrTablesInvalid = 8'h21,
    ErrSnapshotInvalid = 8'h22,
    ErrRecordOverflow = 8'h23,
    ErrStreamOverflow = 8'h24,
    ErrRequest = 8'h25,
    ErrParserAbort = 8'h27,
    ErrHostAbort = 8'h28,
    ErrRecordField = 8'h29,
    ErrRecordEmpty = 8'h2A,
    ErrSignParity = 8'h2B,
    ErrRecordUnderrun = 8'h2C
  } slp_err_e;

  // job descriptor, as read from memory (little-endian 32-bit words)
  typedef struct packed {
    logic [JobTagW-1:0] tag;
    logic reserved15;
    logic [1:0] zero_prefix;
    logic init_saved;
    logic sign_hiding;
    logic field_pic;
    logic [QpW-1:0] slice_qp;
    logic [1:0] init_type;
    logic [1:0] standard;
  } slp_desc_ctrl_t;

  typedef struct packed {
    logic [63:0] reserved;
    logic [29:0] save_rsvd;
    logic save_dep;
    logic save_wpp;
    logic [23:0] dep_addr_hi_rsvd;
    logic [7:0] dep_addr_hi;
    logic [31:0] dep_addr_lo;
    logic [23:0] wpp_addr_hi_rsvd;
    logic [7:0] wpp_addr_hi;
    logic [31:0] wpp_addr_lo;
    logic [23:0] init_addr_hi_rsvd;
    logic [7:0] init_addr_hi;
    logic [31:0] init_addr_lo;
    logic [LenW-1:0] record_len;
    logic [23:0] record_addr_hi_rsvd;
    logic [7:0] record_addr_hi;
    logic [31:0] record_addr_lo;
    logic [LenW-1:0] slice_len;
    logic [23:0] slice_addr_hi_rsvd;
    logic [7:0] slice_addr_hi;
    logic [31:0] slice_addr_lo;
    slp_desc_ctrl_t ctrl;
  } slp_desc_t;

  // saved context sets
  localparam int unsigned SnapKinds = 2;
  localparam int unsigned SnapBytes = NumCtx;
  localparam int unsigned SnapBeats = SnapBytes / BeatBytes;
  localparam int unsigned SavedAlignBits = 9;

  typedef enum logic {
    SnapWpp = 1'b0,
    SnapDep = 1'b1
  } slp_snap_e;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic last;
  } slp_snap_beat_t;

  // checked job configuration handed to the units at job start
  typedef struct packed {
    slp_std_e standard;
    logic [1:0] init_type;
    logic [QpW-1:0] slice_qp;
    logic field_pic;
    logic sign_hiding;
    logic init_saved;
    logic [1:0] zero_prefix;
    logic [JobTagW-1:0] tag;
    logic [AddrW-1:0] slice_addr;
    logic [LenW-1:0] slice_len;
    logic [AddrW-1:0] record_addr;
    logic [LenW-1:0] record_len;
    logic [AddrW-1:0] init_addr;
    logic [SnapKinds-1:0] save_en;
    logic [SnapKinds-1:0][AddrW-1:0] save_addr;
  } slp_job_cfg_t;

  // completion record (32 bytes)
  localparam int unsigned CmplFlagError = 0;
  localparam int unsigned CmplFlagOverflow = 1;
  localparam int unsigned CmplFlagNotRun = 2;
  localparam int unsigned CmplFlagWppSaved = 3;
  localparam int unsigned CmplFlagDepSaved = 4;

  typedef struct packed {
    logic [31:0] cycles;
    logic [15:0] blocks;
    logic [15:0] term_bins;
    logic [31:0] bypass_bins;
    logic [31:0] regular_bins;
    logic [31:0] record_bytes;
    logic [31:0] stream_bytes;
    logic [31:0] err_pos;
    logic [7:0] flags;
    slp_err_e code;
    logic [JobTagW-1:0] tag;
  } slp_cmpl_t;

  // job statistics collected from the units
  typedef struct packed {
    logic [31:0] regular_bins;
    logic [31:0] bypass_bins;
    logic [15:0] term_bins;
    logic [15:0] blocks;
    logic [31:0] stream_bytes;
    logic [31:0] record_bytes;
  } slp_job_stats_t;

  // coefficient record header beat
  typedef struct packed {
    logic [63:0] bitmap;
    logic [15:0] reserved48;
    logic [BlkTagW-1:0] blk_tag;
    logic reserved31;
    logic [SbCountW-1:0] sb_count;
    logic [4:0] reserved19;
    logic [1:0] scan_idx;
    logic [1:0] c_idx;
    logic [3:0] blk_idx;
    logic [2:0] size_or_cat;
    logic reserved7;
    logic tq_bypass;
    logic cbf;
    logic standard;
    logic [3:0] magic;
  } slp_rec_hdr_t;

  // syntax port
  typedef enum logic [3:0] {
    SynBegin = 4'd0,
    SynRegular = 4'd1,
    SynBypass = 4'd2,
    SynTerminate = 4'd3,
    SynUnit = 4'd4,
    SynResidual = 4'd5,
    SynRaw = 4'd6,
    SynSnapshot = 4'd7,
    SynAbort = 4'd8
  } slp_syn_op_e;

  typedef enum logic [1:0] {
    TermEndOfSlice = 2'd0,
    TermPcm = 2'd1,
    TermMustEnd = 2'd2
  } slp_term_e;

  typedef enum logic [1:0] {
    RspOk = 2'd0,
    RspAborted = 2'd1,
    RspEnded = 2'd2
  } slp_rsp_status_e;

  typedef struct packed {
    logic [8:0] mb_x;
    logic left_avail;
    logic above_avail;
    logic intra;
    logic ipcm;
    logic skip;
    logic intra16x16;
    logic [5:0] cbp;
  } slp_unit_t;

  typedef struct packed {
    logic [2:0] cat;
    logic [3:0] blk_idx;
    logic [1:0] c_idx;
    logic [Log2SizeW-1:0] log2_size;
    logic [1:0] scan_idx;
    logic tq_bypass;
    logic [BlkTagW-1:0] blk_tag;
  } slp_resid_t;

  typedef struct packed {
    slp_syn_op_e op;
    logic [15:0] tag;
    logic [CtxW-1:0] ctx;
    logic [4:0] count;
    logic [15:0] value;
    slp_term_e term;
    logic align;
    logic reinit;
    slp_unit_t unit;
    slp_resid_t resid;
    slp_err_e abort_code;
    slp_snap_e snap;
    logic save_end;
  } slp_syn_req_t;

  typedef struct packed {
    slp_syn_op_e op;
    slp_rsp_status_e status;
    logic [15:0] value;
    logic cbf;
    logic [SbCountW-1:0] sb_count;
  } slp_syn_rsp_t;

  // field ranges of a residual request; an H.264 block also needs a unit before it
  /* verilator lint_off UNUSEDSIGNAL */
  // the block tag and the bypass flag take no part in the check
  function automatic logic resid_out_of_range(input slp_resid_t resid, input logic hevc,
                                              input logic unit_seen);
    logic bad;
    if (hevc) begin
      bad = (resid.log2_size < 3'd2) || (resid.log2_size > 3'd5) || (resid.c_idx == 2'd3) ||
          (resid.scan_idx == 2'd3);
    end else begin
      bad = (resid.cat > 3'd4) || !unit_seen;
      if (resid.cat >= 3'd3) begin
        bad = bad || (resid.c_idx == 2'd0) || (resid.c_idx == 2'd3);
      end
      if (resid.cat == 3'd4) begin
        bad = bad || (resid.blk_idx > 4'd3);
      end
    end
    return bad;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // record bytes of a decoder block: the header and two beats for each listed sub-block
  function automatic logic [LenW-1:0] block_record_bytes(input logic [SbCountW-1:0] sb_count);
    return LenW'(16) + (LenW'(sb_count) << 5);
  endfunction

  // decoder bin request from the walks and the syntax front end
  typedef enum logic [1:0] {
    BinRegular = 2'd0,
    BinBypass = 2'd1,
    BinTerminate = 2'd2,
    BinRaw = 2'd3
  } slp_bin_kind_e;

  typedef enum logic [1:0] {
    SelNone = 2'd0,
    SelLast = 2'd1,
    SelAny  = 2'd2
  } slp_ctx_sel_e;

  typedef enum logic [1:0] {
    NextNone  = 2'd0,
    NextIndex = 2'd1,
    NextSame  = 2'd2
  } slp_next_e;

  typedef enum logic {
    CondAlways = 1'b0,
    CondOnes   = 1'b1
  } slp_cond_e;

  typedef struct packed {
    slp_bin_kind_e kind;
    slp_cond_e cond;
    slp_ctx_sel_e sel;
    logic [1:0][CtxW-1:0] ctx_a;
    slp_next_e [1:0][1:0] next;
    logic [1:0][CtxW-1:0] ctx_b;
    logic [2:0] count;
    logic [15:0][2:0] commit;
    slp_term_e term;
    logic [4:0] raw_count;
    logic raw_align;
    logic raw_reinit;
  } slp_bin_req_t;

  typedef struct packed {
    logic dropped;
    logic [2:0] count;
    logic [15:0] value;
  } slp_bin_res_t;

  // encoder bin request, values known
  typedef struct packed {
    slp_bin_kind_e kind;
    logic [4:0] count;
    logic [1:0][CtxW-1:0] ctx;
    logic [15:0] value;
    slp_term_e term;
    logic raw_align;
    logic raw_reinit;
  } slp_enc_bin_t;

  // context store ports
  typedef struct packed {
    logic valid;
    logic [CtxW-1:0] addr;
  } slp_ctx_rd_t;

  typedef struct packed {
    logic valid;
    logic [CtxW-1:0] addr;
    logic [StateW-1:0] state;
  } slp_ctx_wr_t;

  typedef enum logic [1:0] {
    IdleEmpty = 2'd0,
    IdleLoading = 2'd1,
    IdleTable = 2'd2,
    IdleSnapshot = 2'd3
  } slp_idle_e;

  // one cause per cycle of a running job, first field lowest priority
  typedef struct packed {
    logic syntax;
    logic walk;
    logic init;
    logic memory;
    logic forward;
    logic window;
    logic issue;
  } slp_stall_t;

  // error event from a unit
  typedef struct packed {
    logic valid;
    slp_err_e code;
  } slp_err_ev_t;

  localparam int unsigned ErrSrcN = 6;
  localparam int unsigned ErrSrcJob = 0;
  localparam int unsigned ErrSrcBits = 1;
  localparam int unsigned ErrSrcArith = 2;
  localparam int unsigned ErrSrcPort = 3;
  localparam int unsigned ErrSrcAvc = 4;
  localparam int unsigned ErrSrcHevc = 5;

  // idle flags of the engine units
  typedef struct packed {
    logic bits;
    logic arith;
    logic port;
    logic avc;
    logic hevc;
  } slp_unit_idle_t;

  // H.264 context offsets (ctxIdxOffset of the standard)
  localparam int unsigned AvcCbfOffset = 85;
  localparam int unsigned AvcSigFrameOffset = 105;
  localparam int unsigned AvcLastFrameOffset = 166;
  localparam int unsigned AvcAbsOffset = 227;
  localparam int unsigned AvcSigFieldOffset = 277;
  localparam int unsigned AvcLastFieldOffset = 338;

  // H.265 packed context map
  localparam int unsigned HevcSaoMerge = 0;
  localparam int unsigned HevcSaoType = 1;
  localparam int unsigned HevcSplitCu = 2;
  localparam int unsigned HevcTqBypass = 5;
  localparam int unsigned HevcSkip = 6;
  localparam int unsigned HevcPredMode = 9;
  localparam int unsigned HevcPartMode = 10;
  localparam int unsigned HevcPrevIntraLuma = 14;
  localparam int unsigned HevcIntraChroma = 15;
  localparam int unsigned HevcRqtRootCbf = 16;
  localparam int unsigned HevcMergeFlag = 17;
  localparam int unsigned HevcMergeIdx = 18;
  localparam int unsigned HevcInterPredIdc = 19;
  localparam int unsigned HevcRefIdx = 24;
  localparam int unsigned HevcMvpFlag = 26;
  localparam int unsigned HevcSplitTransform = 27;
  localparam int unsigned HevcCbfLuma = 30;
  localparam int unsigned HevcCbfChroma = 32;
  localparam int unsigned HevcMvdGt0 = 37;
  localparam int unsigned HevcMvdGt1 = 38;
  localparam int unsigned HevcCuQpDelta = 39;
  localparam int unsigned HevcTransformSkip = 41;
  localparam int unsigned HevcLastX = 43;
  localparam int unsigned HevcLastY = 61;
  localparam int unsigned HevcCsbf = 79;
  localparam int unsigned HevcSig = 83;
  localparam int unsigned HevcGt1 = 125;
  localparam int unsigned HevcGt2 = 149;
  localparam int unsigned HevcNumCtx = 155;

  // read stream beat: count bytes from byte lane lo upward, in stream order
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [3:0] lo;
    logic [4:0] count;
    logic last;
    logic err;
  } slp_rd_beat_t;

  // record beat from a decoder walk; hdr closes the block
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic hdr;
  } slp_rec_beat_t;

  // slice byte beat from the encoder packer, bytes 0..count-1 in order
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [4:0] count;
    logic last;
  } slp_byte_beat_t;

  // bits from the encoder engine to the packer, first bit in data[63]
  typedef struct packed {
    logic [PackW-1:0] data;
    logic [PackCountW-1:0] count;
    logic align;
    logic last;
  } slp_pack_t;

  // neighbor line buffer
  localparam int unsigned NbrFlagsW = 11;
  localparam int unsigned NbrCols = 512;

  typedef struct packed {
    logic rd;
    logic wr;
    logic [8:0] col;
    logic [NbrFlagsW-1:0] flags;
  } slp_nbr_req_t;

  // AXI read and write command of a stream; slot is the job's ring index,
  // or SlotNone for a table load
  localparam int unsigned SlotW = 5;
  localparam logic [SlotW-1:0] SlotNone = 5'h10;
  localparam int unsigned RdStreams = 4;
  localparam int unsigned RdDesc = 0;
  localparam int unsigned RdTable = 1;
  localparam int unsigned RdSlice = 2;
  localparam int unsigned RdRecord = 3;
  localparam int unsigned WrStreams = 4;
  localparam int unsigned WrRecord = 0;
  localparam int unsigned WrSlice = 1;
  localparam int unsigned WrCmpl = 2;
  localparam int unsigned WrSnap = 3;

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [LenW-1:0]  len;
    logic [SlotW-1:0] slot;
  } slp_stream_cmd_t;

  // error response charged to the slot of its transaction
  typedef struct packed {
    logic valid;
    logic [1:0] stream;
    logic [SlotW-1:0] slot;
  } slp_bus_err_t;

  // one read and one write error report per cycle
  typedef struct packed {
    slp_bus_err_t rd;
    slp_bus_err_t wr;
  } slp_bus_errs_t;

endpackage
