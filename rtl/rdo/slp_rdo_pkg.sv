package slp_rdo_pkg;

  import slp_pkg::*;

  // items and results
  localparam int unsigned ItemDataW = 128;
  localparam int unsigned DecTagW = 16;
  localparam int unsigned LambdaW = 24;
  localparam int unsigned LambdaFracW = 8;
  localparam int unsigned DistW = 32;
  localparam int unsigned RateW = 32;
  localparam int unsigned CostW = 32;
  localparam int unsigned CandIdxW = 8;
  localparam int unsigned MaxCandidates = 256;
  localparam int unsigned CostEntryW = 16;
  localparam int unsigned CostFracW = 12;
  localparam int unsigned BypassCost = 4096;
  localparam int unsigned MaxBypassItem = 16;

  // context map sizes per standard
  localparam int unsigned AvcNumCtx = 399;

  // table image: transitions and cost rows
  localparam int unsigned CostTableOffset = 384;
  localparam int unsigned TermCostOffset = 640;
  localparam int unsigned RdoTableFirstBeat = MpsTransOffset / BeatBytes;
  localparam int unsigned RdoTableLastBeat = (TermCostOffset + 3) / BeatBytes;
  localparam int unsigned RdoTableBeats = RdoTableLastBeat - RdoTableFirstBeat + 1;
  localparam int unsigned InitBlockOffset = 1024;
  localparam int unsigned SetBeats = SnapBeats;
  localparam int unsigned SetBeatW = $clog2(SetBeats);

  // overlays
  localparam int unsigned NumOverlays = 3;
  localparam int unsigned OverlayW = 2;
  // tables indexed by an overlay number hold every code the number can take
  localparam int unsigned OverlaySlots = 2 ** OverlayW;

  typedef enum logic [3:0] {
    ItemSetup = 4'd0,
    ItemSave = 4'd1,
    ItemDecBegin = 4'd2,
    ItemCandBegin = 4'd3,
    ItemRegular = 4'd4,
    ItemBypass = 4'd5,
    ItemTerminate = 4'd6,
    ItemUnit = 4'd7,
    ItemResidual = 4'd8,
    ItemRecord = 4'd9,
    ItemCandEnd = 4'd10,
    ItemDecEnd = 4'd11
  } slp_rdo_op_e;

  typedef struct packed {
    slp_rdo_op_e op;
    logic [ItemDataW-1:0] data;
  } slp_rdo_req_t;

  typedef enum logic [1:0] {
    SrcInit  = 2'd0,
    SrcSaved = 2'd1,
    SrcKeep  = 2'd2
  } slp_rdo_src_e;

  // item payloads, each laid over the 128 data bits
  typedef struct packed {
    logic [73:0] reserved;
    logic [AddrW-1:0] addr;
    slp_rdo_src_e source;
    logic field_pic;
    logic sign_hiding;
    logic [1:0] init_type;
    logic [QpW-1:0] slice_qp;
    logic [1:0] standard;
  } slp_rdo_setup_t;

  typedef struct packed {
    logic [87:0] reserved;
    logic [AddrW-1:0] addr;
  } slp_rdo_save_t;

  typedef struct packed {
    logic [86:0] reserved;
    logic commit;
    logic [LambdaW-1:0] lambda;
    logic [DecTagW-1:0] tag;
  } slp_rdo_dec_t;

  typedef struct packed {
    logic [95:0] reserved;
    logic [DistW-1:0] distortion;
  } slp_rdo_cand_t;

  typedef struct packed {
    logic [117:0] reserved;
    logic value;
    logic [CtxW-1:0] ctx;
  } slp_rdo_regular_t;

  typedef struct packed {
    logic [106:0] reserved;
    logic [15:0]  value;
    logic [4:0]   count;
  } slp_rdo_bypass_t;

  typedef struct packed {
    logic [126:0] reserved;
    logic value;
  } slp_rdo_term_t;

  // left flags use the bit positions of the line buffer word: luma rows 0 to 3 of the
  // right column (blocks 5, 7, 13, 15), chroma AC blocks 1 and 3 of each component, DC flags
  typedef struct packed {
    logic [57:0] reserved;
    logic [26:0] own;
    logic [NbrFlagsW-1:0] left;
    logic [NbrFlagsW-1:0] above;
    slp_unit_t unit;
  } slp_rdo_unit_t;

  typedef struct packed {
    logic [96:0] reserved;
    slp_resid_t  resid;
  } slp_rdo_resid_t;

  // status codes of results and of the first-error register
  typedef enum logic [7:0] {
    RdoOk = 8'h00,
    RdoErrTables = 8'h01,
    RdoErrBase = 8'h02,
    RdoErrAxiRead = 8'h03,
    RdoErrAxiWrite = 8'h04,
    RdoErrBusTimeout = 8'h05,
    RdoErrAddress = 8'h06,
    RdoErrField = 8'h07,
    RdoErrClosed = 8'h08,
    RdoErrStray = 8'h09,
    RdoErrRecordOrder = 8'h0A,
    RdoErrCtxRange = 8'h0B,
    RdoErrRecordField = 8'h0C,
    RdoErrRecordEmpty = 8'h0D,
    RdoErrSignParity = 8'h0E,
    RdoErrNoValid = 8'h0F,
    RdoErrTableLoad = 8'h10
  } slp_rdo_err_e;

  typedef enum logic [1:0] {
    RspSetup = 2'd0,
    RspSave = 2'd1,
    RspCandidate = 2'd2,
    RspDecision = 2'd3
  } slp_rdo_rsp_e;

  typedef struct packed {
    slp_rdo_rsp_e kind;
    logic [DecTagW-1:0] tag;
    logic [CandIdxW-1:0] index;
    slp_rdo_err_e status;
    logic saturated;
    logic committed;
    logic [RateW-1:0] rate;
    logic [CostW-1:0] cost;
  } slp_rdo_rsp_t;

  // port to cost engine: one bin group, or the end of a candidate with no group
  typedef struct packed {
    slp_enc_bin_t bin;
    logic has_bins;
    logic last;
    logic [OverlayW-1:0] overlay;
  } slp_rdo_group_t;

  // source queue of the port: syntax groups, walk blocks and marks in request order
  typedef enum logic [2:0] {
    EntrySyntax = 3'd0,
    EntryBlock = 3'd1,
    EntryCandEnd = 3'd2,
    EntryDecBegin = 3'd3,
    EntryDecEnd = 3'd4
  } slp_rdo_entry_e;

  typedef struct packed {
    logic [DecTagW-1:0] tag;
    logic [LambdaW-1:0] lambda;
    logic commit;
    slp_rdo_err_e status;
  } slp_rdo_dec_info_t;

  // the data of an entry holds a bin group (syntax) or decision fields (marks)
  localparam int unsigned BinGroupW = $bits(slp_enc_bin_t);
  localparam int unsigned DecInfoW = $bits(slp_rdo_dec_info_t);
  localparam int unsigned EntryDataW = (BinGroupW > DecInfoW) ? BinGroupW : DecInfoW;

  typedef struct packed {
    slp_rdo_entry_e kind;
    logic last;
    logic [OverlayW-1:0] overlay;
    logic [EntryDataW-1:0] data;
  } slp_rdo_entry_t;

  // port to pick, in request order
  typedef enum logic [1:0] {
    MarkDecBegin = 2'd0,
    MarkCandEnd  = 2'd1,
    MarkDecEnd   = 2'd2
  } slp_rdo_mark_e;

  typedef struct packed {
    slp_rdo_mark_e kind;
    logic [DecTagW-1:0] tag;
    logic [LambdaW-1:0] lambda;
    logic commit;
    logic [DistW-1:0] distortion;
    logic [CandIdxW-1:0] index;
    logic [OverlayW-1:0] overlay;
    slp_rdo_err_e status;
  } slp_rdo_mark_t;

  // cost engine to pick, one per group with last set
  typedef struct packed {
    logic [RateW-1:0] rate;
    logic saturated;
  } slp_rdo_rate_t;

  // port to memory unit
  typedef enum logic {
    CmdSetup = 1'b0,
    CmdSave  = 1'b1
  } slp_rdo_cmd_e;

  typedef struct packed {
    slp_rdo_cmd_e kind;
    slp_rdo_src_e source;
    logic [1:0] standard;
    logic [1:0] init_type;
    logic [QpW-1:0] slice_qp;
    logic [AddrW-1:0] addr;
    slp_rdo_err_e err;
  } slp_rdo_cmd_t;

  // pick to store, applied at one clock edge: merge first, then clears
  typedef struct packed {
    logic merge;
    logic [OverlayW-1:0] merge_overlay;
    logic [NumOverlays-1:0] clear;
  } slp_rdo_store_cmd_t;

  // store read and write ports of the cost engine
  typedef struct packed {
    logic valid;
    logic [OverlayW-1:0] overlay;
    logic [CtxW-1:0] addr;
  } slp_rdo_rd_t;

  typedef struct packed {
    logic valid;
    logic [OverlayW-1:0] overlay;
    logic [CtxW-1:0] addr;
    logic [StateW-1:0] state;
  } slp_rdo_wr_t;

  // table beat from the memory unit to the cost rows; index counts beats from TABLE_BASE
  typedef struct packed {
    logic [5:0] index;
    logic [AxiDataW-1:0] data;
  } slp_rdo_tbl_beat_t;

  // cost rows: costs and successors of a pStateIdx, indexed by outcome (0 for the MPS)
  typedef struct packed {
    logic [1:0][CostEntryW-1:0] cost;
    logic [1:0][PStateW-1:0] next;
  } slp_rdo_cost_entry_t;

  typedef struct packed {
    slp_rdo_cost_entry_t [1:0] succ;
    slp_rdo_cost_entry_t own;
  } slp_rdo_cost_row_t;

  // base beat between the memory unit and the store: 16 states of set beat index
  typedef struct packed {
    logic [SetBeatW-1:0] index;
    logic [StatesPerBeat-1:0][StateW-1:0] states;
  } slp_rdo_base_beat_t;

  // error event towards the registers
  typedef struct packed {
    logic valid;
    slp_rdo_err_e code;
    logic [DecTagW-1:0] tag;
  } slp_rdo_err_ev_t;

  // bins costed in one cycle
  typedef struct packed {
    logic [1:0] regular;
    logic [4:0] bypass;
    logic terminate;
  } slp_rdo_bins_t;

  // why no group entered the cost engine in a cycle, first field lowest priority
  typedef struct packed {
    logic request;
    logic walk;
    logic overlay;
    logic merge;
    logic command;
    logic pick;
  } slp_rdo_stall_t;

  // register map
  localparam logic [ApbAddrW-1:0] RdoRegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RdoRegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RdoRegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RdoRegIrqStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RdoRegIrqEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] RdoRegTableBaseLo = 12'h014;
  localparam logic [ApbAddrW-1:0] RdoRegTableBaseHi = 12'h018;
  localparam logic [ApbAddrW-1:0] RdoRegBusTimeout = 12'h01C;
  localparam logic [ApbAddrW-1:0] RdoRegFirstError = 12'h020;
  localparam logic [ApbAddrW-1:0] RdoRegErrorCount = 12'h024;
  localparam logic [ApbAddrW-1:0] RdoRegDecisionCount = 12'h028;
  localparam logic [ApbAddrW-1:0] RdoRegCandidateCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RdoRegRegularCount = 12'h030;
  localparam logic [ApbAddrW-1:0] RdoRegBypassCount = 12'h034;
  localparam logic [ApbAddrW-1:0] RdoRegTermCount = 12'h038;

  localparam logic [ApbDataW-1:0] RdoIdValue = 32'h534C_0200;

  localparam int unsigned RdoCtrlTableLoad = 0;
  localparam int unsigned RdoCtrlCountClear = 1;

  localparam int unsigned RdoStatusBusy = 0;
  localparam int unsigned RdoStatusTablesValid = 1;
  localparam int unsigned RdoStatusTableLoading = 2;
  localparam int unsigned RdoStatusBaseValid = 3;
  localparam int unsigned RdoStatusBusHang = 4;

  localparam int unsigned RdoIrqTableDone = 0;
  localparam int unsigned RdoIrqTableError = 1;
  localparam int unsigned RdoIrqError = 2;
  localparam int unsigned RdoIrqBusHang = 3;
  localparam int unsigned RdoIrqW = 4;

  localparam int unsigned RdoFirstErrorValid = 8;
  localparam int unsigned RdoFirstErrorTagLsb = 16;

  // axi ids
  localparam logic [AxiIdW-1:0] RdoIdRead = 4'd1;
  localparam logic [AxiIdW-1:0] RdoIdWrite = 4'd11;

endpackage
