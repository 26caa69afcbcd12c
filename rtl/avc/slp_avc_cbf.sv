module slp_avc_cbf
  import slp_pkg::*;
  import slp_avc_pkg::*;
#(
    parameter bit NbrFromUnit = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic abort_i,
    input slp_unit_t unit_i,
    input logic unit_valid_i,
    output logic unit_ready_o,
    input slp_avc_nbr_t nbr_i,
    input logic between_blocks_i,
    output slp_nbr_req_t nbr_req_o,
    input logic nbr_ready_i,
    input logic nbr_rsp_valid_i,
    input logic [NbrFlagsW-1:0] nbr_rsp_i,
    input logic [2:0] cat_i,
    input logic [3:0] blk_idx_i,
    input logic [1:0] c_idx_i,
    output logic [1:0] ctx_inc_o,
    input logic store_i,
    input logic store_cbf_i,
    output logic ready_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  typedef enum logic [1:0] {
    MbReady,
    MbWrite,
    MbRead,
    MbWait
  } mb_state_e;

  // coded_block_flags of one macroblock as condTermFlagN sees them
  typedef struct packed {
    logic [15:0] luma;
    logic dc;
    logic [1:0] chroma_dc;
    logic [1:0][3:0] chroma_ac;
  } mb_flags_t;

  // right column of the left macroblock
  typedef struct packed {
    logic [3:0] luma;
    logic dc;
    logic [1:0] chroma_dc;
    logic [1:0][1:0] chroma_ac;
  } left_flags_t;

  mb_state_e state_q;
  logic mb_valid_q;
  slp_unit_t unit_q;
  mb_flags_t flags_q;
  left_flags_t left_flags_q;
  logic [NbrFlagsW-1:0] above_flags_q;
  logic [NbrFlagsW-1:0] write_flags_q;
  logic [8:0] write_col_q;
  logic read_next_q;
  logic drop_q;

  mb_flags_t cur_flags;
  logic [NbrFlagsW-1:0] bottom_flags;
  logic take_unit;
  logic plane;
  logic cond_term_a;
  logic cond_term_b;

  // I_PCM, skip and coded_block_pattern applied to the flags of the current macroblock
  always_comb begin
    logic chroma_coded;
    logic chroma_ac_coded;
    chroma_coded = !unit_q.skip && (unit_q.cbp[5:4] != 2'd0);
    chroma_ac_coded = !unit_q.skip && (unit_q.cbp[5:4] == 2'd2);
    for (int b = 0; b < 16; b++) begin
      cur_flags.luma[b] = unit_q.ipcm || (!unit_q.skip && unit_q.cbp[b/4] && flags_q.luma[b]);
    end
    cur_flags.dc = unit_q.ipcm || (unit_q.intra16x16 && flags_q.dc);
    for (int p = 0; p < 2; p++) begin
      cur_flags.chroma_dc[p] = unit_q.ipcm || (chroma_coded && flags_q.chroma_dc[p]);
      for (int b = 0; b < 4; b++) begin
        cur_flags.chroma_ac[p][b] = unit_q.ipcm || (chroma_ac_coded && flags_q.chroma_ac[p][b]);
      end
    end
  end

  // bottom row for the line buffer
  always_comb begin
    bottom_flags = '0;
    bottom_flags[NbrLuma+:4] = {
      cur_flags.luma[15], cur_flags.luma[14], cur_flags.luma[11], cur_flags.luma[10]
    };
    bottom_flags[NbrCb+:2] = cur_flags.chroma_ac[0][3:2];
    bottom_flags[NbrCr+:2] = cur_flags.chroma_ac[1][3:2];
    bottom_flags[NbrLumaDc] = cur_flags.dc;
    bottom_flags[NbrCbDc] = cur_flags.chroma_dc[0];
    bottom_flags[NbrCrDc] = cur_flags.chroma_dc[1];
  end

  // condTermFlagA and condTermFlagB of the block named by cat_i, blk_idx_i, c_idx_i
  assign plane = (c_idx_i == 2'd2);

  always_comb begin
    logic [1:0] blk_x;
    logic [1:0] blk_y;
    logic [1:0] left_x;
    logic [1:0] up_y;
    blk_x = {blk_idx_i[2], blk_idx_i[0]};
    blk_y = {blk_idx_i[3], blk_idx_i[1]};
    left_x = blk_x - 2'd1;
    up_y = blk_y - 2'd1;
    cond_term_a = unit_q.left_avail ? left_flags_q.dc : unit_q.intra;
    cond_term_b = unit_q.above_avail ? above_flags_q[NbrLumaDc] : unit_q.intra;
    case (cat_i)
      3'd1, 3'd2: begin
        if (blk_x != 2'd0) begin
          cond_term_a = cur_flags.luma[{blk_y[1], left_x[1], blk_y[0], left_x[0]}];
        end else begin
          cond_term_a = unit_q.left_avail ? left_flags_q.luma[blk_y] : unit_q.intra;
        end
        if (blk_y != 2'd0) begin
          cond_term_b = cur_flags.luma[{up_y[1], blk_x[1], up_y[0], blk_x[0]}];
        end else begin
          cond_term_b = unit_q.above_avail ? above_flags_q[NbrLuma+32'(blk_x)] : unit_q.intra;
        end
      end
      3'd3: begin
        cond_term_a = unit_q.left_avail ? left_flags_q.chroma_dc[plane] : unit_q.intra;
        cond_term_b = unit_q.above_avail ? above_flags_q[NbrCbDc+32'(plane)] : unit_q.intra;
      end
      3'd4: begin
        if (blk_idx_i[0]) begin
          cond_term_a = cur_flags.chroma_ac[plane][{blk_idx_i[1], 1'b0}];
        end else begin
          cond_term_a = unit_q.left_avail ? left_flags_q.chroma_ac[plane][blk_idx_i[1]] :
              unit_q.intra;
        end
        if (blk_idx_i[1]) begin
          cond_term_b = cur_flags.chroma_ac[plane][{1'b0, blk_idx_i[0]}];
        end else begin
          cond_term_b = unit_q.above_avail ? above_flags_q[NbrCb+2*32'(plane)+32'(blk_idx_i[0])] :
              unit_q.intra;
        end
      end
      default: begin
      end
    endcase
  end

  assign ctx_inc_o = {cond_term_b, cond_term_a};

  // units: the previous macroblock goes to the line buffer and becomes the left one
  assign take_unit = unit_valid_i && unit_ready_o;
  assign unit_ready_o = between_blocks_i && (state_q == MbReady) && !abort_i && !drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MbReady;
      mb_valid_q <= 1'b0;
      unit_q <= '0;
      flags_q <= '0;
      left_flags_q <= '0;
      above_flags_q <= '0;
      write_flags_q <= '0;
      write_col_q <= '0;
      read_next_q <= 1'b0;
      drop_q <= 1'b0;
    end else if (job_start_i) begin
      state_q <= MbReady;
      mb_valid_q <= 1'b0;
      unit_q <= '0;
      flags_q <= '0;
      left_flags_q <= '0;
      drop_q <= 1'b0;
    end else begin
      if (abort_i) begin
        drop_q <= 1'b1;
      end

      // consecutive units are alternatives for one macroblock, so every flag comes with the unit
      if (take_unit && NbrFromUnit) begin
        left_flags_q.luma <= nbr_i.left[NbrLuma+:4];
        left_flags_q.dc <= nbr_i.left[NbrLumaDc];
        left_flags_q.chroma_dc <= {nbr_i.left[NbrCrDc], nbr_i.left[NbrCbDc]};
        left_flags_q.chroma_ac[0] <= nbr_i.left[NbrCb+:2];
        left_flags_q.chroma_ac[1] <= nbr_i.left[NbrCr+:2];
        above_flags_q <= nbr_i.above;
        unit_q <= unit_i;
        flags_q.luma <= nbr_i.own.luma;
        flags_q.dc <= nbr_i.own.dc;
        flags_q.chroma_dc <= {nbr_i.own.cr_dc, nbr_i.own.cb_dc};
        flags_q.chroma_ac <= {nbr_i.own.cr_ac, nbr_i.own.cb_ac};
        mb_valid_q <= 1'b1;
      end else if (take_unit) begin
        if (mb_valid_q) begin
          left_flags_q.luma <= {
            cur_flags.luma[15], cur_flags.luma[13], cur_flags.luma[7], cur_flags.luma[5]
          };
          left_flags_q.dc <= cur_flags.dc;
          left_flags_q.chroma_dc <= cur_flags.chroma_dc;
          left_flags_q.chroma_ac[0] <= {cur_flags.chroma_ac[0][3], cur_flags.chroma_ac[0][1]};
          left_flags_q.chroma_ac[1] <= {cur_flags.chroma_ac[1][3], cur_flags.chroma_ac[1][1]};
          write_flags_q <= bottom_flags;
          write_col_q <= unit_q.mb_x;
          state_q <= MbWrite;
        end else begin
          state_q <= unit_i.above_avail ? MbRead : MbReady;
        end
        read_next_q <= unit_i.above_avail;
        unit_q <= unit_i;
        flags_q <= '0;
        mb_valid_q <= 1'b1;
      end

      // an aborted job still completes the line buffer request on offer
      unique case (state_q)
        MbWrite: begin
          if (nbr_ready_i) begin
            state_q <= (read_next_q && !drop_q && !abort_i) ? MbRead : MbReady;
          end
        end
        MbRead: begin
          if (nbr_ready_i) begin
            state_q <= (drop_q || abort_i) ? MbReady : MbWait;
          end
        end
        MbWait: begin
          if (nbr_rsp_valid_i || drop_q || abort_i) begin
            state_q <= MbReady;
          end
          if (nbr_rsp_valid_i) begin
            above_flags_q <= nbr_rsp_i;
          end
        end
        default: begin
        end
      endcase

      if (store_i) begin
        case (cat_i)
          3'd0: flags_q.dc <= store_cbf_i;
          3'd3: flags_q.chroma_dc[plane] <= store_cbf_i;
          3'd4: flags_q.chroma_ac[plane][blk_idx_i[1:0]] <= store_cbf_i;
          default: flags_q.luma[blk_idx_i] <= store_cbf_i;
        endcase
      end
    end
  end

  always_comb begin
    nbr_req_o = '0;
    nbr_req_o.wr = (state_q == MbWrite);
    nbr_req_o.rd = (state_q == MbRead);
    nbr_req_o.col = (state_q == MbWrite) ? write_col_q : unit_q.mb_x;
    nbr_req_o.flags = write_flags_q;
  end

  assign ready_o = (state_q == MbReady) && !drop_q;
  assign idle_o  = (state_q == MbReady);

  `SLP_ASSERT(unit_between_blocks, take_unit |-> state_q == MbReady)
  `SLP_ASSERT(no_store_on_unit, !(take_unit && store_i))
  `SLP_ASSERT(response_when_waiting, nbr_rsp_valid_i |-> state_q == MbWait || drop_q || abort_i)

endmodule
