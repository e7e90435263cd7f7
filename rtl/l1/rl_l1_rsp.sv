// CU response port of an L1 tile. The slot (fence completions and refused
// requests) wins, then crossbar beats, then the line buffer that holds hit and
// replay data. The slot gives way for one cycle after it has won twice in a
// row against a waiting beat, so neither side can starve the other. Two wins
// rather than one keep a fence answer within its latency target behind an
// answer that went just before it. The line buffer head
// takes the port ahead of crossbar beats once it has waited AGE_LIMIT cycles.
// A line with an error in any requested sector leaves as one error beat.
module rl_l1_rsp
  import rl_pkg::*;
#(
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned AGE_LIMIT = 8,
    parameter  int unsigned SLOT_WINS = 2,
    localparam int unsigned CNT_W     = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot, held until taken
    input  logic    i_slot_valid,
    input  cu_rsp_t i_slot,
    output logic    o_slot_ready,

    // Crossbar beats, held back by the scope engine during an advance
    input  logic    i_xrsp_valid,
    input  cu_rsp_t i_xrsp,
    input  logic    i_xrsp_ack,
    input  logic    i_xrsp_epoch,
    input  logic    i_xrsp_hold,
    output logic    o_xrsp_take,

    // Hit and replay lines from the array
    input  logic                              i_push,
    input  logic [  WARP_W-1:0]               i_push_warp,
    input  logic [   TAG_W-1:0]               i_push_tag,
    input  logic [N_SECTOR-1:0]               i_push_sectors,
    input  logic [N_SECTOR-1:0]               i_push_err,
    input  logic [N_SECTOR-1:0][SECTOR_W-1:0] i_push_data,
    output logic [   CNT_W-1:0]               o_count,

    output logic    o_cu_rsp_valid,
    output cu_rsp_t o_cu_rsp,
    output logic    o_cu_rsp_ack,
    output logic    o_cu_rsp_epoch
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam int unsigned WINS_W = $clog2(SLOT_WINS + 1);

  // Line buffer, split by field
  logic    [  WARP_W-1:0] warp_r       [DEPTH];
  logic    [   TAG_W-1:0] tag_r        [DEPTH];
  logic    [N_SECTOR-1:0] sectors_r    [DEPTH];
  logic    [N_SECTOR-1:0] err_r        [DEPTH];
  logic    [  BEAT_W-1:0] data_low_r   [DEPTH];
  logic    [  BEAT_W-1:0] data_high_r  [DEPTH];
  logic    [   PTR_W-1:0] wr_ptr_r;
  logic    [   PTR_W-1:0] rd_ptr_r;
  logic    [   CNT_W-1:0] count_r;
  logic                   second_r;
  logic    [   AGE_W-1:0] wait_r;

  // Head beat
  logic                   line_valid;
  logic    [N_SECTOR-1:0] head_sectors;
  logic                   head_two;
  logic                   head_err;
  logic                   head_half;
  logic                   head_last;
  cu_rsp_t                head_rsp;
  logic                   aged;
  logic                   grant_slot;
  logic                   grant_xrsp;
  logic                   grant_line;
  logic                   pop;
  logic                   beat_waits;
  logic    [  WINS_W-1:0] slot_wins_r;
  logic                   slot_ready;

  logic                   xrsp_ready;
  logic                   rsp_valid_r;
  cu_rsp_t                rsp_r;
  logic                   rsp_ack_r;
  logic                   rsp_epoch_r;

  always_comb begin
    line_valid    = (count_r != '0);
    head_sectors  = sectors_r[rd_ptr_r];
    head_err      = (err_r[rd_ptr_r] & head_sectors) != '0;
    head_two      = (|head_sectors[1:0]) && (|head_sectors[3:2]) && !head_err;
    head_half     = second_r || ~|head_sectors[1:0];
    head_last     = !head_two || second_r;
    head_rsp.warp = warp_r[rd_ptr_r];
    head_rsp.tag  = tag_r[rd_ptr_r];
    head_rsp.half = head_half;
    head_rsp.err  = head_err;
    head_rsp.last = head_last;
    head_rsp.data = head_half ? data_high_r[rd_ptr_r] : data_low_r[rd_ptr_r];
  end

  // Port arbitration. A beat refused in the last cycle is still waiting,
  // because only a grant removes it, so the slot's ready is a register.
  assign slot_ready = (slot_wins_r != WINS_W'(SLOT_WINS));

  always_comb begin
    aged       = (wait_r == AGE_W'(AGE_LIMIT));
    xrsp_ready = i_xrsp_valid && !i_xrsp_hold;
    beat_waits = xrsp_ready || line_valid;
    grant_slot = i_slot_valid && slot_ready;
    grant_line = !grant_slot && line_valid && (aged || !xrsp_ready);
    grant_xrsp = !grant_slot && xrsp_ready && !(line_valid && aged);
    pop        = grant_line && head_last;
  end

  assign o_slot_ready = slot_ready;
  assign o_xrsp_take  = grant_xrsp;

  // Slot wins in a row against a waiting beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_wins_r <= '0;
    end else if (grant_slot && beat_waits) begin
      slot_wins_r <= slot_wins_r + 1'b1;
    end else begin
      slot_wins_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      second_r <= 1'b0;
      wait_r   <= '0;
    end else begin
      wr_ptr_r <= i_push ? wr_ptr_r + 1'b1 : wr_ptr_r;
      rd_ptr_r <= pop ? rd_ptr_r + 1'b1 : rd_ptr_r;
      count_r  <= count_r + CNT_W'(i_push) - CNT_W'(pop);
      if (pop) begin
        second_r <= 1'b0;
      end else if (grant_line) begin
        second_r <= 1'b1;
      end
      if (!line_valid || grant_line) begin
        wait_r <= '0;
      end else if (!aged) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      warp_r[wr_ptr_r]      <= i_push_warp;
      tag_r[wr_ptr_r]       <= i_push_tag;
      sectors_r[wr_ptr_r]   <= i_push_sectors;
      err_r[wr_ptr_r]       <= i_push_err;
      data_low_r[wr_ptr_r]  <= {i_push_data[1], i_push_data[0]};
      data_high_r[wr_ptr_r] <= {i_push_data[3], i_push_data[2]};
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_ack_r   <= 1'b0;
    end else begin
      rsp_valid_r <= grant_slot || grant_xrsp || grant_line;
      rsp_ack_r   <= grant_xrsp && i_xrsp_ack;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_slot) begin
      rsp_r <= i_slot;
    end else if (grant_xrsp) begin
      rsp_r       <= i_xrsp;
      rsp_epoch_r <= i_xrsp_epoch;
    end else if (grant_line) begin
      rsp_r <= head_rsp;
    end
  end

  assign o_cu_rsp_valid = rsp_valid_r;
  assign o_cu_rsp       = rsp_r;
  assign o_cu_rsp_ack   = rsp_ack_r;
  assign o_cu_rsp_epoch = rsp_epoch_r;
  assign o_count        = count_r;

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {grant_slot, grant_xrsp, grant_line}
  ))
  else $error("rl_l1_rsp: more than one source granted");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r != CNT_W'(DEPTH))
  else $error("rl_l1_rsp: push into a full line buffer");

  a_push_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_push_sectors != '0)
  else $error("rl_l1_rsp: line without sectors");

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_slot_valid || xrsp_ready || line_valid) |-> (grant_slot || grant_xrsp || grant_line))
  else $error("rl_l1_rsp: port idle while a source waits");

  // Slot handshake
  a_refused_beat_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_ready |-> beat_waits)
  else $error("rl_l1_rsp: refused beat gone before its turn");

  a_slot_one_refusal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_slot_ready |=> o_slot_ready)
  else $error("rl_l1_rsp: slot refused twice in a row");

  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid && !o_slot_ready |=> i_slot_valid && $stable(
      i_slot
  ))
  else $error("rl_l1_rsp: slot beat changed before it was taken");
`endif

endmodule
