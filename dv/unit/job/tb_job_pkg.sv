package tb_job_pkg;
  import slp_pkg::*;

  // how the engine model runs one job, keyed by tag
  typedef struct {
    int unsigned run_cycles;
    int unsigned out_count;
    bit hang;
    bit record_lag;
    bit wait_always;
    bit snap_wpp;
    bit snap_dep;
    int unsigned snap_cycle;
    bit overflow;
    int unsigned needed_bytes;
    slp_err_e unit_err;
    int unsigned unit_err_src;
    int unsigned unit_err_cycle;
    bit unit_err_take;
    slp_err_e unit_err2;
    int unsigned unit_err2_src;
    logic [31:0] regular_bins;
    logic [31:0] bypass_bins;
    logic [15:0] term_bins;
    int unsigned blocks;
  } plan_t;

  // what the engine model drove for one job
  typedef struct {
    bit started;
    bit aborted;
    int unsigned cycles;
    logic [31:0] stream_bytes;
    logic [31:0] record_bytes;
    logic [31:0] err_pos;
    slp_job_stats_t stats;
    bit overflow;
    bit [SnapKinds-1:0] saved;
  } drove_t;

  // descriptor faults injected by the test
  typedef enum int {
    FaultNone,
    FaultStandard,
    FaultInitType,
    FaultQp,
    FaultZeroPrefix,
    FaultRecordAlign,
    FaultRecordLen,
    FaultFieldPic,
    FaultSignHiding,
    FaultSliceLen,
    FaultReserved15,
    FaultReservedWord,
    FaultSliceHiRsvd,
    FaultInitAlign,
    FaultSaveAlign
  } fault_e;

  localparam int NumFaults = 15;


  function automatic plan_t empty_plan();
    plan_t p;
    p.run_cycles = 0;
    p.out_count = 0;
    p.hang = 1'b0;
    p.record_lag = 1'b0;
    p.wait_always = 1'b0;
    p.snap_wpp = 1'b0;
    p.snap_dep = 1'b0;
    p.snap_cycle = 4;
    p.overflow = 1'b0;
    p.needed_bytes = 0;
    p.unit_err = ErrNone;
    p.unit_err_src = 0;
    p.unit_err_cycle = 0;
    p.unit_err_take = 1'b0;
    p.unit_err2 = ErrNone;
    p.unit_err2_src = 0;
    p.regular_bins = '0;
    p.bypass_bins = '0;
    p.term_bins = '0;
    p.blocks = 0;
    return p;
  endfunction

  function automatic logic [7:0] fill_byte(input logic [39:0] addr);
    logic [39:0] x;
    x = addr ^ (addr >> 7) ^ (addr >> 13) ^ (addr >> 29);
    return x[7:0] ^ 8'h5A;
  endfunction

  function automatic logic [7:0] init_byte(input int unsigned block, input int unsigned index);
    return 8'((block * 37 + index * 11 + (index >> 4)) & 8'h7F);
  endfunction

  function automatic logic [7:0] header_byte(input int unsigned index);
    return 8'((index * 29 + 3) ^ (index >> 3));
  endfunction

  // byte of a saved set taken by a job, bit 7 clear as the context store writes it
  function automatic logic [7:0] set_byte(input logic [15:0] tag, input int unsigned kind,
                                          input int unsigned index);
    return {1'b0, 7'(tag * 5 + kind * 71 + index * 3 + (index >> 6))};
  endfunction

  function automatic logic [7:0] out_byte(input logic [15:0] tag, input int unsigned index);
    return 8'(tag ^ (index * 13) ^ (index >> 5));
  endfunction

endpackage
