// status codes of the rate-distortion block's results and FIRST_ERROR
typedef enum int unsigned {
  RdoCodeOk = 0,
  RdoCodeTables = 1,
  RdoCodeBase = 2,
  RdoCodeAxiRead = 3,
  RdoCodeAxiWrite = 4,
  RdoCodeBusTimeout = 5,
  RdoCodeAddress = 6,
  RdoCodeField = 7,
  RdoCodeClosed = 8,
  RdoCodeStray = 9,
  RdoCodeRecordOrder = 10,
  RdoCodeCtxRange = 11,
  RdoCodeRecordField = 12,
  RdoCodeRecordEmpty = 13,
  RdoCodeSignParity = 14,
  RdoCodeNoValid = 15,
  RdoCodeTableLoad = 16
} slp_rdo_code_e;

// item operations, numbered as on the request stream
typedef enum int unsigned {
  RdoOpSetup = 0,
  RdoOpSave = 1,
  RdoOpDecBegin = 2,
  RdoOpCandBegin = 3,
  RdoOpRegular = 4,
  RdoOpBypass = 5,
  RdoOpTerminate = 6,
  RdoOpUnit = 7,
  RdoOpResidual = 8,
  RdoOpRecord = 9,
  RdoOpCandEnd = 10,
  RdoOpDecEnd = 11
} slp_rdo_op_code_e;

typedef enum int unsigned {
  RdoKindSetup = 0,
  RdoKindSave = 1,
  RdoKindCandidate = 2,
  RdoKindDecision = 3
} slp_rdo_kind_e;

localparam int unsigned RdoSrcInit = 0;
localparam int unsigned RdoSrcSaved = 1;
localparam int unsigned RdoSrcKeep = 2;
localparam int unsigned RdoMaxCandidates = 256;
localparam int unsigned RdoMaxBypass = 16;
localparam longint unsigned RdoSatLimit = 64'hFFFF_FFFF;

typedef struct {
  slp_rdo_kind_e kind;
  int unsigned tag;
  int unsigned index;
  slp_rdo_code_e status;
  bit saturated;
  bit committed;
  longint unsigned rate;
  longint unsigned cost;
} slp_rdo_result_t;

function automatic string rdo_result_image(slp_rdo_result_t r);
  return $sformatf(
      "%s tag %0d index %0d status %s saturated %0d committed %0d rate %0d cost %0d",
      r.kind.name(),
      r.tag,
      r.index,
      r.status.name(),
      r.saturated,
      r.committed,
      r.rate,
      r.cost
  );
endfunction

// One request item with its payload fields decoded. Fields that the operation does not
// use keep their defaults.
class slp_rdo_item;
  int unsigned op;
  int unsigned standard;
  int unsigned slice_qp;
  int unsigned init_type;
  bit sign_hiding;
  bit field_pic;
  int unsigned source;
  longint unsigned addr;
  int unsigned tag;
  int unsigned lambda;
  bit commit;
  longint unsigned distortion;
  int unsigned ctx;
  int unsigned count;
  int unsigned value;
  slp_unit_t unit;
  logic [NbrFlagsW-1:0] above;
  logic [NbrFlagsW-1:0] left;
  logic [26:0] own;
  slp_resid_t resid;
  slp_beat_t record;

  function new(int unsigned op = RdoOpCandEnd);
    this.op = op;
  endfunction

  static function slp_rdo_item setup(int unsigned standard, int unsigned init_type,
                                     int unsigned slice_qp, int unsigned source = RdoSrcInit,
                                     longint unsigned addr = 0, bit sign_hiding = 0,
                                     bit field_pic = 0);
    slp_rdo_item item;
    item = new(RdoOpSetup);
    item.standard = standard;
    item.init_type = init_type;
    item.slice_qp = slice_qp;
    item.source = source;
    item.addr = addr;
    item.sign_hiding = sign_hiding;
    item.field_pic = field_pic;
    return item;
  endfunction

  static function slp_rdo_item save(longint unsigned addr);
    slp_rdo_item item;
    item = new(RdoOpSave);
    item.addr = addr;
    return item;
  endfunction

  static function slp_rdo_item dec_begin(int unsigned tag, int unsigned lambda, bit commit);
    slp_rdo_item item;
    item = new(RdoOpDecBegin);
    item.tag = tag;
    item.lambda = lambda;
    item.commit = commit;
    return item;
  endfunction

  static function slp_rdo_item cand_begin(longint unsigned distortion);
    slp_rdo_item item;
    item = new(RdoOpCandBegin);
    item.distortion = distortion;
    return item;
  endfunction

  static function slp_rdo_item regular(int unsigned ctx, bit value);
    slp_rdo_item item;
    item = new(RdoOpRegular);
    item.ctx = ctx;
    item.value = value;
    return item;
  endfunction

  static function slp_rdo_item bypass(int unsigned count, int unsigned value);
    slp_rdo_item item;
    item = new(RdoOpBypass);
    item.count = count;
    item.value = value & 32'hFFFF;
    return item;
  endfunction

  static function slp_rdo_item terminate(bit value);
    slp_rdo_item item;
    item = new(RdoOpTerminate);
    item.value = value;
    return item;
  endfunction

  static function slp_rdo_item unit_item(slp_unit_t unit, logic [NbrFlagsW-1:0] above,
                                         logic [NbrFlagsW-1:0] left, logic [26:0] own = '0);
    slp_rdo_item item;
    item = new(RdoOpUnit);
    item.unit = unit;
    item.above = above;
    item.left = left;
    item.own = own;
    return item;
  endfunction

  static function slp_rdo_item residual(slp_resid_t resid);
    slp_rdo_item item;
    item = new(RdoOpResidual);
    item.resid = resid;
    return item;
  endfunction

  static function slp_rdo_item record_beat(slp_beat_t beat);
    slp_rdo_item item;
    item = new(RdoOpRecord);
    item.record = beat;
    return item;
  endfunction

  static function slp_rdo_item cand_end();
    slp_rdo_item item;
    item = new(RdoOpCandEnd);
    return item;
  endfunction

  static function slp_rdo_item dec_end();
    slp_rdo_item item;
    item = new(RdoOpDecEnd);
    return item;
  endfunction

  // a residual item and its records
  static function void block_items(slp_block blk, ref slp_rdo_item items[$]);
    slp_beat_t beats[$];
    items.push_back(residual(blk.resid()));
    blk.records(beats);
    foreach (beats[i]) items.push_back(record_beat(beats[i]));
  endfunction

  function string image();
    case (op)
      RdoOpSetup:
      return $sformatf(
          "setup std %0d init %0d qp %0d src %0d addr %h sdh %0d field %0d",
          standard,
          init_type,
          slice_qp,
          source,
          addr,
          sign_hiding,
          field_pic
      );
      RdoOpSave: return $sformatf("save addr %h", addr);
      RdoOpDecBegin: return $sformatf("decision tag %0d lambda %0d commit %0d", tag, lambda, commit);
      RdoOpCandBegin: return $sformatf("candidate D %0d", distortion);
      RdoOpRegular: return $sformatf("regular ctx %0d value %0d", ctx, value);
      RdoOpBypass: return $sformatf("bypass count %0d value %h", count, value);
      RdoOpTerminate: return $sformatf("terminate %0d", value);
      RdoOpUnit: return $sformatf("unit %p above %h left %h own %h", unit, above, left, own);
      RdoOpResidual: return $sformatf("residual %p", resid);
      RdoOpRecord: return $sformatf("record %h", record);
      RdoOpCandEnd: return "candidate end";
      RdoOpDecEnd: return "decision end";
      default: return $sformatf("op %0d", op);
    endcase
  endfunction
endclass

// H.264 neighbor flags of a unit item from the blocks of a coded macroblock: the bottom row
// for the macroblock below it, the right column for the one on its right. I_PCM sets every
// flag, skip clears them, and a block whose cbp bit or Intra16x16 mode leaves it uncoded
// reads 0.
function automatic logic [NbrFlagsW-1:0] avc_nbr_flags(slp_unit_t unit, slp_block blocks[$],
                                                       bit right_column);
  logic [NbrFlagsW-1:0] flags;
  int unsigned luma_row[4] = '{10, 11, 14, 15};
  int unsigned luma_col[4] = '{5, 7, 13, 15};
  int unsigned chroma_row[2] = '{2, 3};
  int unsigned chroma_col[2] = '{1, 3};
  bit luma[16];
  bit luma_dc;
  bit chroma_dc[2];
  bit chroma_ac[2][4];
  int unsigned plane;

  if (unit.ipcm) return '1;
  foreach (luma[i]) luma[i] = 0;
  luma_dc = 0;
  chroma_dc = '{0, 0};
  foreach (chroma_ac[p, b]) chroma_ac[p][b] = 0;
  if (!unit.skip) begin
    foreach (blocks[i]) begin
      plane = (blocks[i].c_idx == 2) ? 1 : 0;
      case (blocks[i].cat)
        0: luma_dc = unit.intra16x16 && blocks[i].nonzero_count() != 0;
        1, 2:
        luma[blocks[i].blk_idx%16] = unit.cbp[blocks[i].blk_idx/4] && blocks[i].nonzero_count() != 0;
        3: chroma_dc[plane] = unit.cbp[5:4] != 0 && blocks[i].nonzero_count() != 0;
        default:
        chroma_ac[plane][blocks[i].blk_idx%4] = unit.cbp[5:4] == 2 && blocks[i].nonzero_count() != 0;
      endcase
    end
  end
  flags = '0;
  for (int unsigned k = 0; k < 4; k++) flags[k] = luma[right_column ? luma_col[k] : luma_row[k]];
  for (int unsigned k = 0; k < 2; k++) begin
    flags[4+k] = chroma_ac[0][right_column ? chroma_col[k] : chroma_row[k]];
    flags[6+k] = chroma_ac[1][right_column ? chroma_col[k] : chroma_row[k]];
  end
  flags[8] = luma_dc;
  flags[9] = chroma_dc[0];
  flags[10] = chroma_dc[1];
  return flags;
endfunction

// Transaction-level model of slp_rdo: the expected result stream of any item stream, the
// base set after every item, the register counters and the first error. Each candidate
// is coded by the model's own encoder walks from the base, and its bin trace is then
// costed with the table image's cost section and transitions.
class slp_rdo_model;
  // table image as memory holds it at TABLE_BASE, and the rows of the last good load
  byte unsigned image[];
  bit tables_valid;
  int unsigned cost_row[NumPState][2];
  int unsigned term_row[2];
  int unsigned next_mps[NumPState];
  int unsigned next_lps[NumPState];

  // sets in memory, written by saves or preloaded by the test; other bytes read 0
  byte unsigned memory[longint unsigned];

  // bus outcome of the next setup read or save write, set by a test that injects it
  slp_rdo_code_e next_read_outcome;
  slp_rdo_code_e next_write_outcome;
  bit bus_hang;

  // base and configuration
  slp_bank_t base;
  bit base_valid;
  slp_std_e standard;
  bit sign_hiding;
  bit field_pic;

  // open decision
  bit dec_open;
  int unsigned dec_tag;
  int unsigned dec_lambda;
  bit dec_commit;
  slp_rdo_code_e dec_status;
  int unsigned cand_count;
  int best_index;
  longint unsigned best_rate;
  longint unsigned best_cost;
  bit best_saturated;
  slp_bank_t best_bank;

  // open candidate
  bit cand_open;
  slp_rdo_code_e cand_status;
  longint unsigned cand_distortion;
  slp_coder coder;
  slp_avc_walk avc;
  slp_hevc_walk hevc;
  bit unit_seen;
  bit block_open;
  slp_resid_t block_resid;
  slp_beat_t block_records[$];
  int unsigned records_left;

  // outputs
  slp_rdo_result_t expected[$];
  longint unsigned results;

  // the last candidate that ended, for checks and messages
  slp_bin_t last_trace[$];
  slp_bank_t last_bank;
  longint unsigned last_rate;

  // registers
  longint unsigned error_count;
  longint unsigned decision_count;
  longint unsigned candidate_count;
  longint unsigned regular_count;
  longint unsigned bypass_count;
  longint unsigned term_count;
  bit first_valid;
  slp_rdo_code_e first_code;
  int unsigned first_tag;
  bit irq_error;
  bit irq_table_error;
  bit irq_table_done;
  bit irq_bus_hang;

  // Bins of candidates that end with an error, of which the design costs any number up to
  // all, so a counter lies between its count and its count plus its slack.
  longint unsigned regular_slack;
  longint unsigned bypass_slack;
  longint unsigned term_slack;

  function new();
    avc = new();
    hevc = new();
    reset();
  endfunction

  // the pin reset; memory and the image keep their contents
  function void reset();
    tables_valid = 0;
    bus_hang = 0;
    next_read_outcome = RdoCodeOk;
    next_write_outcome = RdoCodeOk;
    base = '0;
    base_valid = 0;
    standard = StdAvc;
    sign_hiding = 0;
    field_pic = 0;
    dec_open = 0;
    cand_open = 0;
    block_open = 0;
    expected.delete();
    results = 0;
    clear_counts();
    first_valid = 0;
    first_code = RdoCodeOk;
    first_tag = 0;
    irq_error = 0;
    irq_table_error = 0;
    irq_table_done = 0;
    irq_bus_hang = 0;
  endfunction

  function void clear_counts();
    error_count = 0;
    decision_count = 0;
    candidate_count = 0;
    regular_count = 0;
    bypass_count = 0;
    term_count = 0;
    regular_slack = 0;
    bypass_slack = 0;
    term_slack = 0;
  endfunction

  // tables
  function void set_image(byte unsigned bytes[]);
    image = bytes;
  endfunction

  function int unsigned image_byte(int unsigned offset);
    return (offset < image.size()) ? int'(image[offset]) : 0;
  endfunction

  function int unsigned image_cost(int unsigned offset);
    return image_byte(offset) | (image_byte(offset + 1) << 8);
  endfunction

  // CTRL.TABLE_LOAD: the rows from bytes 256 to 643, or invalid tables after a bus error
  // or a bus timeout, which also hangs the bus
  function void table_load(bit bus_ok = 1, bit timed_out = 0);
    tables_valid = 0;
    if (!bus_ok || timed_out) begin
      irq_table_error = 1;
      if (timed_out) begin
        bus_hang = 1;
        irq_bus_hang = 1;
      end
      event_error(RdoCodeTableLoad, 0);
      return;
    end
    for (int unsigned s = 0; s < NumPState; s++) begin
      next_mps[s] = image_byte(MpsTransOffset + s) % NumPState;
      next_lps[s] = image_byte(LpsTransOffset + s) % NumPState;
      for (int unsigned outcome = 0; outcome < 2; outcome++)
      cost_row[s][outcome] = image_cost(RateCostOffset + 4 * s + 2 * outcome);
    end
    for (int unsigned v = 0; v < 2; v++) term_row[v] = image_cost(RateTermOffset + 2 * v);
    tables_valid = 1;
    irq_table_done = 1;
  endfunction

  // a load command refused while busy or after a bus hang
  function void table_load_rejected();
    irq_table_error = 1;
    event_error(RdoCodeTableLoad, 0);
  endfunction

  function void preload_set(longint unsigned addr, byte unsigned bytes[$]);
    foreach (bytes[i]) memory[addr+i] = bytes[i];
  endfunction

  function byte unsigned memory_byte(longint unsigned addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  function void set_bytes(input longint unsigned addr, output byte unsigned bytes[$]);
    bytes.delete();
    for (int unsigned c = 0; c < NumCtx; c++) bytes.push_back(memory_byte(addr + c));
  endfunction

  // events and results
  function void event_error(slp_rdo_code_e code, int unsigned tag);
    error_count++;
    irq_error = 1;
    if (!first_valid) begin
      first_valid = 1;
      first_code = code;
      first_tag = tag;
    end
  endfunction

  function void send(slp_rdo_kind_e kind, int unsigned tag, int unsigned index,
                     slp_rdo_code_e status, bit saturated, bit committed, longint unsigned rate,
                     longint unsigned cost);
    slp_rdo_result_t r;
    r.kind = kind;
    r.tag = tag;
    r.index = index;
    r.status = status;
    r.saturated = saturated;
    r.committed = committed;
    r.rate = rate;
    r.cost = cost;
    expected.push_back(r);
    results++;
    if (kind == RdoKindDecision) decision_count++;
    if (kind == RdoKindCandidate) candidate_count++;
    if (status != RdoCodeOk) event_error(status, tag);
  endfunction

  function void stray();
    if (dec_open) begin
      if (dec_status == RdoCodeOk) dec_status = RdoCodeStray;
      event_error(RdoCodeStray, dec_tag);
    end else begin
      event_error(RdoCodeStray, 0);
    end
  endfunction

  // rate of a bin trace from a set; bins after a failure are not in the trace
  function void cost_trace(input slp_bank_t start, input slp_bin_t trace[$],
                           output longint unsigned rate, output slp_bank_t final_bank);
    logic [StateW-1:0] state;
    int unsigned p_state;
    bit mps;
    rate = 0;
    final_bank = start;
    foreach (trace[k]) begin
      case (trace[k].kind)
        BinRegular: begin
          state = final_bank[trace[k].ctx];
          p_state = 32'(state[5:0]);
          mps = state[6];
          if (trace[k].value == mps) begin
            rate += cost_row[p_state][0];
            p_state = next_mps[p_state];
          end else begin
            rate += cost_row[p_state][1];
            if (p_state == 0) mps = !mps;
            p_state = next_lps[p_state];
          end
          final_bank[trace[k].ctx] = {mps, 6'(p_state)};
        end
        BinBypass: rate += CostUnit;
        default: rate += term_row[trace[k].value];
      endcase
    end
  endfunction

  function void count_bins(slp_bin_t trace[$], bit failed);
    foreach (trace[k]) begin
      case (trace[k].kind)
        BinRegular: if (failed) regular_slack++; else regular_count++;
        BinBypass: if (failed) bypass_slack++; else bypass_count++;
        default: if (failed) term_slack++; else term_count++;
      endcase
    end
  endfunction

  // candidates
  function void fail_candidate(slp_rdo_code_e code);
    if (cand_status == RdoCodeOk) cand_status = code;
  endfunction

  function void begin_candidate(longint unsigned distortion);
    cand_open = 1;
    cand_distortion = distortion;
    cand_status = RdoCodeOk;
    if (dec_status == RdoCodeTables || dec_status == RdoCodeBase) cand_status = dec_status;
    coder = new(1);
    coder.keep_trace = 1;
    coder.ctx = base;
    coder.start();
    unit_seen = 0;
    block_open = 0;
    block_records.delete();
  endfunction

  // the candidate ends with its status, or with closed_code if the item closing it is not
  // its candidate end
  function void end_candidate(slp_rdo_code_e closed_code = RdoCodeOk);
    longint unsigned rate;
    longint unsigned cost;
    longint unsigned scaled;
    slp_bank_t final_bank;
    bit saturated;
    int unsigned index;

    if (closed_code != RdoCodeOk) fail_candidate(closed_code);
    else if (block_open) fail_candidate(RdoCodeRecordOrder);

    count_bins(coder.bin_trace, cand_status != RdoCodeOk);
    last_trace = coder.bin_trace;
    cost_trace(base, coder.bin_trace, rate, final_bank);
    last_bank = final_bank;
    last_rate = rate;
    index = cand_count;
    cand_count++;
    cand_open = 0;
    block_open = 0;

    if (cand_status != RdoCodeOk) begin
      send(RdoKindCandidate, dec_tag, index, cand_status, 0, 0, 0, 0);
      return;
    end

    saturated = 0;
    if (rate > RdoSatLimit) begin
      rate = RdoSatLimit;
      saturated = 1;
    end
    scaled = (rate * longint'(dec_lambda)) >> 20;
    cost = cand_distortion + scaled;
    if (cost > RdoSatLimit) begin
      cost = RdoSatLimit;
      saturated = 1;
    end
    send(RdoKindCandidate, dec_tag, index, RdoCodeOk, saturated, 0, rate, cost);
    if (best_index < 0 || cost < best_cost) begin
      best_index = index;
      best_rate = rate;
      best_cost = cost;
      best_saturated = saturated;
      best_bank = final_bank;
    end
  endfunction

  // decisions
  function void begin_decision(slp_rdo_item item);
    dec_open = 1;
    dec_tag = item.tag & 16'hFFFF;
    dec_lambda = item.lambda & 24'hFF_FFFF;
    dec_commit = item.commit;
    dec_status = RdoCodeOk;
    if (!tables_valid) dec_status = RdoCodeTables;
    else if (!base_valid) dec_status = RdoCodeBase;
    cand_count = 0;
    best_index = -1;
  endfunction

  function void end_decision(slp_rdo_code_e closed_code = RdoCodeOk);
    slp_rdo_code_e status;
    bit commit;

    if (cand_open) begin
      end_candidate(RdoCodeClosed);
      if (dec_status == RdoCodeOk) dec_status = RdoCodeClosed;
    end
    if (closed_code != RdoCodeOk && dec_status == RdoCodeOk) dec_status = closed_code;
    status = dec_status;
    if (status == RdoCodeOk && best_index < 0) status = RdoCodeNoValid;
    commit = dec_commit && status == RdoCodeOk;
    if (commit) base = best_bank;
    if (best_index >= 0)
      send(RdoKindDecision, dec_tag, best_index, status, best_saturated, commit, best_rate,
           best_cost);
    else send(RdoKindDecision, dec_tag, 0, status, 0, 0, 0, 0);
    dec_open = 0;
  endfunction

  // setup and save
  function void setup(slp_rdo_item item);
    bit reads;
    bit range_ok;
    longint unsigned offset;

    range_ok = item.standard <= 1 && item.slice_qp <= QpMax && item.source <= RdoSrcKeep
        && item.init_type <= ((item.standard == 0) ? 3 : 2)
        && !(item.standard == 1 && item.field_pic) && !(item.standard == 0 && item.sign_hiding);
    reads = item.source != RdoSrcKeep;
    if (!range_ok) begin
      send(RdoKindSetup, 0, 0, RdoCodeField, 0, 0, 0, 0);
      return;
    end
    if (item.source == RdoSrcSaved && item.addr % InitBlockBytes != 0) begin
      send(RdoKindSetup, 0, 0, RdoCodeAddress, 0, 0, 0, 0);
      return;
    end
    if (!tables_valid) begin
      send(RdoKindSetup, 0, 0, RdoCodeTables, 0, 0, 0, 0);
      return;
    end

    standard = slp_std_e'(item.standard);
    sign_hiding = item.sign_hiding;
    field_pic = item.field_pic;
    if (!reads) begin
      send(RdoKindSetup, 0, 0, RdoCodeOk, 0, 0, 0, 0);
      return;
    end
    if (bus_hang) begin
      send(RdoKindSetup, 0, 0, RdoCodeBusTimeout, 0, 0, 0, 0);
      return;
    end
    if (next_read_outcome != RdoCodeOk) begin
      base_valid = 0;
      if (next_read_outcome == RdoCodeBusTimeout) begin
        bus_hang = 1;
        irq_bus_hang = 1;
      end
      send(RdoKindSetup, 0, 0, next_read_outcome, 0, 0, 0, 0);
      next_read_outcome = RdoCodeOk;
      return;
    end

    if (item.source == RdoSrcInit) begin
      offset = init_block_offset(slp_std_e'(item.standard), item.init_type, item.slice_qp);
      for (int unsigned c = 0; c < NumCtx; c++) base[c] = StateW'(image_byte(int'(offset) + c));
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) base[c] = StateW'(memory_byte(item.addr + c));
    end
    base_valid = 1;
    send(RdoKindSetup, 0, 0, RdoCodeOk, 0, 0, 0, 0);
  endfunction

  function void save(slp_rdo_item item);
    if (item.addr % InitBlockBytes != 0) begin
      send(RdoKindSave, 0, 0, RdoCodeAddress, 0, 0, 0, 0);
      return;
    end
    if (!base_valid) begin
      send(RdoKindSave, 0, 0, RdoCodeBase, 0, 0, 0, 0);
      return;
    end
    if (bus_hang) begin
      send(RdoKindSave, 0, 0, RdoCodeBusTimeout, 0, 0, 0, 0);
      return;
    end
    if (next_write_outcome != RdoCodeOk) begin
      if (next_write_outcome == RdoCodeBusTimeout) begin
        bus_hang = 1;
        irq_bus_hang = 1;
      end
      send(RdoKindSave, 0, 0, next_write_outcome, 0, 0, 0, 0);
      next_write_outcome = RdoCodeOk;
      return;
    end
    for (int unsigned c = 0; c < NumCtx; c++) memory[item.addr+c] = {1'b0, base[c]};
    send(RdoKindSave, 0, 0, RdoCodeOk, 0, 0, 0, 0);
  endfunction

  // items inside an open candidate whose status is still good
  function void unit(slp_rdo_item item);
    slp_avc_mb_t left;
    slp_avc_mb_t above;
    slp_unit_t current;

    if (standard != StdAvc) return;
    current = item.unit;
    current.mb_x = '0;
    avc.cur = '{default: 0};
    avc.cur.valid = 1;
    avc.cur.unit = current;
    avc.cur.luma = item.own[15:0];
    avc.cur.luma_dc = item.own[16];
    avc.cur.chroma_dc = {item.own[18], item.own[17]};
    avc.cur.chroma_ac[0] = item.own[22:19];
    avc.cur.chroma_ac[1] = item.own[26:23];

    // neighbors that pass every flag through: coded, not skipped, every cbp bit set
    left = '{default: 0};
    left.valid = 1;
    left.unit.intra16x16 = 1;
    left.unit.cbp = 6'h2F;
    above = left;
    for (int unsigned k = 0; k < 4; k++) begin
      left.luma[slp_avc_walk::luma_blk(3, k)] = item.left[k];
      above.luma[slp_avc_walk::luma_blk(k, 3)] = item.above[k];
    end
    for (int unsigned p = 0; p < 2; p++) begin
      left.chroma_ac[p][1] = item.left[4+2*p];
      left.chroma_ac[p][3] = item.left[5+2*p];
      above.chroma_ac[p][2] = item.above[4+2*p];
      above.chroma_ac[p][3] = item.above[5+2*p];
      left.chroma_dc[p] = item.left[9+p];
      above.chroma_dc[p] = item.above[9+p];
    end
    left.luma_dc = item.left[8];
    above.luma_dc = item.above[8];
    avc.left = left;
    avc.line[0] = above;
    unit_seen = 1;
  endfunction

  function void residual(slp_rdo_item item);
    slp_resid_t resid;
    resid = slp_model::normalize(standard, item.resid);
    if (!slp_model::resid_ok(standard, resid) || (standard == StdAvc && !unit_seen)) begin
      fail_candidate(RdoCodeField);
      return;
    end
    block_open = 1;
    block_resid = resid;
    block_records.delete();
    records_left = 1;
  endfunction

  function void record(slp_rdo_item item);
    slp_beat_t header[$];
    slp_block blk;
    slp_err_e err;
    int unsigned rp;

    if (!block_open) begin
      fail_candidate(RdoCodeRecordOrder);
      return;
    end
    block_records.push_back(item.record);
    records_left--;

    // header fields are judged as soon as the header arrives
    if (block_records.size() == 1) begin
      header.push_back(item.record);
      rp = 0;
      blk = slp_model::read_record(standard, block_resid, header, rp, err);
      if (err == ErrRecordField) begin
        fail_candidate(RdoCodeRecordField);
        block_open = 0;
        return;
      end
      records_left = SbBeats * int'(item.record[30:24]);
    end
    if (records_left != 0) return;

    block_open = 0;
    rp = 0;
    blk = slp_model::read_record(standard, block_resid, block_records, rp, err);
    if (err == ErrRecordField) begin
      fail_candidate(RdoCodeRecordField);
      return;
    end
    if (err != ErrNone) begin
      fail_candidate(RdoCodeRecordEmpty);
      empty_block_slack();
      return;
    end
    if (standard == StdAvc) void'(avc.residual(coder, blk, field_pic));
    else hevc.residual(coder, blk, sign_hiding);
    if (coder.failed)
      fail_candidate((coder.err == ErrSignParity) ? RdoCodeSignParity : RdoCodeRecordEmpty);
  endfunction

  // The walk may cost the bins of a block that come before its first empty listed
  // sub-block. They are the bins that do not depend on that sub-block, found as the
  // common prefix of two walks with different single coefficients filled into it.
  function void empty_block_slack();
    slp_beat_t filled[$];
    slp_block blk;
    slp_err_e err;
    slp_coder scratch;
    slp_avc_mb_t saved;
    slp_bin_t walked[2][$];
    slp_bin_t prefix[$];
    int unsigned rp;
    int unsigned slot;

    for (int unsigned fill = 0; fill < 2; fill++) begin
      filled = block_records;
      slot = (fill == 0) ? 0 : ((standard == StdAvc && block_resid.cat == 3) ? 3 : 15);
      if (standard == StdAvc && fill == 0 && (block_resid.cat == 1 || block_resid.cat == 4))
        slot = 1;
      for (int unsigned b = 1; b + 1 < filled.size(); b += SbBeats) begin
        if (filled[b] == '0 && filled[b+1] == '0) filled[b+slot/8][16*(slot%8)+:16] = 16'd1;
      end
      rp = 0;
      blk = slp_model::read_record(standard, block_resid, filled, rp, err);
      if (err != ErrNone) return;
      scratch = new(1);
      scratch.keep_trace = 1;
      scratch.ctx = coder.ctx;
      scratch.start();
      saved = avc.cur;
      if (standard == StdAvc) void'(avc.residual(scratch, blk, field_pic));
      else hevc.residual(scratch, blk, sign_hiding);
      avc.cur = saved;
      walked[fill] = scratch.bin_trace;
    end
    for (int unsigned k = 0; k < walked[0].size(); k++) begin
      if (k >= walked[1].size() || walked[0][k] != walked[1][k]) break;
      prefix.push_back(walked[0][k]);
    end
    count_bins(prefix, 1);
  endfunction

  function void candidate_item(slp_rdo_item item);
    int unsigned map_size;

    if (cand_status != RdoCodeOk) return;
    if (block_open && item.op != RdoOpRecord) begin
      fail_candidate(RdoCodeRecordOrder);
      return;
    end
    map_size = (standard == StdAvc) ? AvcNumCtx : HevcNumCtx;
    case (item.op)
      RdoOpRegular: begin
        if (item.ctx >= map_size) fail_candidate(RdoCodeCtxRange);
        else void'(coder.regular(item.ctx, item.value[0]));
      end
      RdoOpBypass: begin
        if (item.count == 0 || item.count > RdoMaxBypass) fail_candidate(RdoCodeField);
        else for (int unsigned j = 0; j < item.count; j++) void'(coder.bypass(item.value[j]));
      end
      RdoOpTerminate: begin
        coder.trace(BinTerminate, 0, item.value[0]);
        coder.term_bins++;
      end
      RdoOpUnit: unit(item);
      RdoOpResidual: residual(item);
      default: record(item);
    endcase
  endfunction

  // one item on the request stream
  function void item(slp_rdo_item item);
    case (item.op)
      RdoOpSetup, RdoOpSave: begin
        if (dec_open) end_decision(RdoCodeClosed);
        if (item.op == RdoOpSetup) setup(item);
        else save(item);
      end
      RdoOpDecBegin: begin
        if (dec_open) end_decision(RdoCodeClosed);
        begin_decision(item);
      end
      RdoOpCandBegin: begin
        if (!dec_open) stray();
        else if (cand_open) begin
          end_candidate(RdoCodeClosed);
          if (cand_count >= RdoMaxCandidates) stray();
          else begin_candidate(item.distortion & 32'hFFFF_FFFF);
        end else if (cand_count >= RdoMaxCandidates) stray();
        else begin_candidate(item.distortion & 32'hFFFF_FFFF);
      end
      RdoOpCandEnd: begin
        if (!cand_open) stray();
        else end_candidate();
      end
      RdoOpDecEnd: begin
        if (!dec_open) stray();
        else end_decision();
      end
      RdoOpRegular, RdoOpBypass, RdoOpTerminate, RdoOpUnit, RdoOpResidual, RdoOpRecord: begin
        if (!cand_open) stray();
        else candidate_item(item);
      end
      default: stray();
    endcase
  endfunction

  function void items(slp_rdo_item list[$]);
    foreach (list[i]) item(list[i]);
  endfunction

  // the base as a save writes it
  function void base_bytes(output byte unsigned bytes[$]);
    bytes.delete();
    for (int unsigned c = 0; c < NumCtx; c++) bytes.push_back({1'b0, base[c]});
  endfunction
endclass
