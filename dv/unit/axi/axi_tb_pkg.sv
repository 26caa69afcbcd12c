package axi_tb_pkg;

  import slp_pkg::*;

  typedef longint unsigned addr_t;

  // address map of the test
  localparam addr_t RdRegionBase = 64'h10_0000_0000;
  localparam addr_t WrRegionBase = 64'h20_0000_0000;
  localparam addr_t RegionSize = 64'h00_0100_0000;
  localparam addr_t HangBase = 64'h30_0000_0000;
  localparam addr_t HangSize = 64'h00_0100_0000;

  // read data: a fixed function of the byte address
  function automatic logic [7:0] pattern(addr_t a);
    logic [31:0] x;
    x = 32'(a) ^ 32'(a >> 32) * 32'h9E37_79B9;
    x = x ^ (x >> 15);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    return x[7:0];
  endfunction

  // error responses by 512-byte range, while enabled
  function automatic logic [1:0] err_resp(addr_t a, bit write, bit enable);
    addr_t block;
    if (!enable) begin
      return 2'b00;
    end
    block = a >> 9;
    if (block % 29 == (write ? 3 : 5)) begin
      return 2'b10;
    end
    if (block % 31 == (write ? 13 : 11)) begin
      return 2'b11;
    end
    return 2'b00;
  endfunction

  function automatic bit is_hang(addr_t a);
    return (a >= HangBase) && (a < HangBase + HangSize);
  endfunction

  function automatic logic [AxiIdW-1:0] rd_id(int s);
    case (s)
      RdDesc: return IdDesc;
      RdTable: return IdTable;
      RdSlice: return IdSliceRd;
      default: return IdRecordRd;
    endcase
  endfunction

  function automatic logic [AxiIdW-1:0] wr_id(int w);
    case (w)
      WrRecord: return IdRecordWr;
      WrSlice: return IdSliceWr;
      WrCmpl: return IdCmplWr;
      default: return IdSnapWr;
    endcase
  endfunction

  // an error response seen by the memory, at the first error beat of a burst
  typedef struct {
    bit write;
    logic [AxiIdW-1:0] id;
    addr_t addr;
  } err_event_t;

  // an accepted AW with the cycle its valid was first seen
  typedef struct {
    logic [AxiIdW-1:0] id;
    addr_t addr;
    int unsigned len;
    longint unsigned valid_cycle;
  } aw_event_t;

  // one written byte
  typedef struct {
    logic [AxiIdW-1:0] id;
    addr_t addr;
    logic [7:0] data;
    longint unsigned valid_cycle;
  } wr_event_t;

  // a transaction that has not completed
  typedef struct {
    bit write;
    logic [AxiIdW-1:0] id;
    addr_t addr;
    longint unsigned valid_cycle;
  } open_txn_t;

endpackage
