// Bank input of the L2 pipeline. Beats from the crossbar wait in a two-entry
// FIFO; store and atomic beats go into the payload buffer, and a request is
// offered to P0 once its last beat is at the head. Only stores and atomics
// wait for a free payload entry.
module rl_l2_pipe_input
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic     [    RQ_CNT_W-1:0] i_queue_free,
    // Crossbar
    input  logic                        i_req_valid,
    input  xreq_t                       i_req,
    output logic                        o_req_ready,
    // P0
    output logic                        o_cand_valid,
    output l2_desc_t                    o_cand,
    input  logic                        i_take,
    // Payload for P4
    input  logic     [L2_PAYLOAD_W-1:0] i_rd_idx,
    output logic     [      LINE_W-1:0] o_rd_data,
    output logic     [  LINE_BYTES-1:0] o_rd_mask,
    // Atomic operands for P3
    input  logic     [L2_PAYLOAD_W-1:0] i_op_idx,
    output logic     [      LINE_W-1:0] o_op_data,
    input  logic                        i_free_valid,
    input  logic     [L2_PAYLOAD_W-1:0] i_free_idx
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  logic                     fifo_push;
  logic                     fifo_pop;
  xreq_t                    head;
  logic                     fifo_empty;
  logic                     fifo_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [  FIFO_CNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic  [  L2_PAYLOAD-1:0] pl_valid_r;
  logic  [  L2_PAYLOAD-1:0] pl_busy;
  logic  [      LINE_W-1:0] pl_data_r     [L2_PAYLOAD];
  logic  [  LINE_BYTES-1:0] pl_mask_r     [L2_PAYLOAD];
  logic                     collect_r;
  logic  [L2_PAYLOAD_W-1:0] collect_idx_r;
  logic                     pl_free;
  logic  [L2_PAYLOAD_W-1:0] pl_free_idx;

  logic                     needs_payload;
  logic                     first_beat;
  logic                     collect;
  logic                     pl_write;
  logic  [L2_PAYLOAD_W-1:0] pl_idx;
  logic                     other_half;
  logic  [  WORD_IDX_W-1:0] word;

  assign o_req_ready = i_enable && !fifo_full && (i_queue_free >= RQ_CNT_W'(RQ_MARGIN));
  assign fifo_push   = i_req_valid && o_req_ready;

  rl_fifo #(
      .WIDTH($bits(xreq_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (i_req),
      .i_pop  (fifo_pop),
      .o_data (head),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  // Free payload entry. The entry that P4 frees this cycle can be written at
  // once, because P4 reads it before the edge. Without this, a stream of
  // atomics to one address would stop for a cycle after every fourth.
  always_comb begin
    pl_busy = pl_valid_r;
    if (i_free_valid) begin
      pl_busy[i_free_idx] = 1'b0;
    end
    pl_free_idx = '0;
    for (int idx = L2_PAYLOAD - 1; idx >= 0; idx--) begin
      if (!pl_busy[idx]) begin
        pl_free_idx = L2_PAYLOAD_W'(idx);
      end
    end
  end

  assign pl_free       = !(&pl_busy);

  // Head of the FIFO
  assign needs_payload = (head.hdr.op == OP_STORE) || (head.hdr.op == OP_ATOMIC);
  assign first_beat    = !fifo_empty && needs_payload && !head.last;
  assign collect       = first_beat && !collect_r && pl_free;
  assign pl_idx        = collect_r ? collect_idx_r : pl_free_idx;

  assign o_cand_valid  = !fifo_empty && !first_beat && (!needs_payload || collect_r || pl_free);
  assign o_cand.hdr    = head.hdr;
  assign o_cand.src    = head.src;
  assign o_cand.pidx   = pl_idx;
  assign o_cand.word   = word;

  // A new request has waited on no fetch
  always_comb begin
    o_cand.served     = 1'b0;
    o_cand.served_gen = '0;
  end

  // Word index of an atomic, from the byte lanes of its sector
  always_comb begin
    logic [SECTOR_BE_W-1:0] lanes;
    lanes = head.be[SECTOR_BE_W-1:0] | head.be[BEAT_BYTES-1-:SECTOR_BE_W];
    word  = '0;
    for (int unsigned idx = 0; idx < N_WORD; idx++) begin
      if (|lanes[4*idx+:4]) begin
        word = word | WORD_IDX_W'(idx);
      end
    end
    if (head.hdr.asize) begin
      word[0] = 1'b0;
    end
  end

  assign other_half = !head.half;
  assign fifo_pop   = collect || i_take;
  assign pl_write   = collect || (i_take && needs_payload);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pl_valid_r    <= '0;
      collect_r     <= 1'b0;
      collect_idx_r <= '0;
    end else begin
      if (i_free_valid) begin
        pl_valid_r[i_free_idx] <= 1'b0;
      end
      if (pl_write) begin
        pl_valid_r[pl_idx] <= 1'b1;
      end
      if (collect) begin
        collect_r     <= 1'b1;
        collect_idx_r <= pl_free_idx;
      end else if (i_take) begin
        collect_r <= 1'b0;
      end
    end
  end

  // Payload data; the other half's mask is cleared by the first beat
  always_ff @(posedge i_clk) begin
    if (pl_write) begin
      pl_data_r[pl_idx][head.half*BEAT_W+:BEAT_W]         <= head.data;
      pl_mask_r[pl_idx][head.half*BEAT_BYTES+:BEAT_BYTES] <= head.be;
      if (!collect_r) begin
        pl_mask_r[pl_idx][other_half*BEAT_BYTES+:BEAT_BYTES] <= '0;
      end
    end
  end

  assign o_rd_data = pl_data_r[i_rd_idx];
  assign o_rd_mask = pl_mask_r[i_rd_idx];
  assign o_op_data = pl_data_r[i_op_idx];

`ifndef SYNTHESIS
  logic                atomic_head;
  logic [N_SECTOR-1:0] atomic_lanes_ok;

  // The tile answers malformed atomics itself, so an atomic here names one
  // aligned word of its size in one sector of its half
  always_comb begin
    logic [ BEAT_BYTES-1:0] want;
    logic [SECTOR_BE_W-1:0] word_lanes;
    atomic_head = !fifo_empty && (head.hdr.op == OP_ATOMIC);
    word_lanes  = head.hdr.asize ? SECTOR_BE_W'(8'hFF) : SECTOR_BE_W'(4'hF);
    for (int unsigned sector = 0; sector < N_SECTOR; sector++) begin
      want = '0;
      want[(sector%2)*SECTOR_BE_W+:SECTOR_BE_W] = word_lanes << (4 * word);
      atomic_lanes_ok[sector] = (head.be == want) && (head.half == sector[1]);
    end
  end

  a_atomic_well_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) atomic_head |-> $onehot(
      head.hdr.sectors
  ) && head.last && ((atomic_lanes_ok & head.hdr.sectors) != '0) &&
      !(head.hdr.asize && (head.hdr.aop >= AOP_FADD32)))
  else $error("rl_l2_pipe_input: malformed atomic from the crossbar");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_cand_valid)
  else $error("rl_l2_pipe_input: P0 took a request that was not offered");

  a_payload_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pl_write && !collect_r |-> pl_free)
  else $error("rl_l2_pipe_input: payload buffer overflow");

  a_payload_free_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> pl_valid_r[i_free_idx])
  else $error("rl_l2_pipe_input: freeing a payload entry that is not in use");

  a_store_beats_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    collect_r && !fifo_empty |-> needs_payload && head.last && (head.half == 1'b1))
  else $error("rl_l2_pipe_input: second store beat missing or out of order");
`endif


  // Size set checks
  if (L2_REPLAY <= RQ_MARGIN) begin : g_bad_replay
    $error("rl_l2_pipe_input: the replay queue must be deeper than its intake margin");
  end
  if (XRSP_DEPTH < 2) begin : g_bad_credit
    $error("rl_l2_pipe_input: a response queue must hold one two-beat response");
  end

endmodule
