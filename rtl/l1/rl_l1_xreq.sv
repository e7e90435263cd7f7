// Crossbar request queue of one L1 tile. We build the crossbar request of
// the P1 decision, a miss fetch or the CU beat passed through, and queue it
// with its bank until the crossbar takes it. We also give the scope engine
// its view of the pipeline: pushes, queued and merged loads, allocations and
// the response beat waiting for the CU port.
module rl_l1_xreq
  import rl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // P1 request and its decision
    input  cu_req_t                 i_p1_req,
    input  logic                    i_p1_epoch,
    input  logic                    i_p1_wg_load,
    input  logic    [  LADDR_W-1:0] i_p1_laddr,
    input  logic    [ N_SECTOR-1:0] i_missing,
    input  logic                    i_alloc,
    input  logic                    i_merge,
    input  logic                    i_forward,
    input  logic    [L1_MSHR_W-1:0] i_mshr_free_idx,
    output logic                    o_full,

    // Crossbar
    output logic               o_xreq_valid,
    output logic  [BANK_W-1:0] o_xreq_bank,
    output xreq_t              o_xreq,
    input  logic  [N_BANK-1:0] i_xreq_ready,

    // Response beat offered to the CU port
    input logic              i_beat_valid,
    input logic [WARP_W-1:0] i_beat_warp,
    input logic [ TAG_W-1:0] i_beat_tag,
    input logic              i_beat_last,
    input logic              i_beat_take,

    // Pipeline view for the scope engine
    output logic                 o_push,
    output logic [   BANK_W-1:0] o_push_bank,
    output logic                 o_load_queued,
    output logic                 o_load_merged,
    output logic [   WARP_W-1:0] o_load_warp,
    output logic                 o_alloc,
    output logic [L1_MSHR_W-1:0] o_alloc_idx,
    output logic                 o_beat_valid,
    output logic [   WARP_W-1:0] o_beat_warp,
    output logic [    TAG_W-1:0] o_beat_tag,
    output logic                 o_beat_last,
    output logic                 o_beat_take
);

  localparam int unsigned XQ_DEPTH = L1_XQ_DEPTH;
  localparam int unsigned XQ_CNT_W = $clog2(XQ_DEPTH + 1);
  localparam int unsigned XQ_W = $bits(xreq_t) + BANK_W;

  logic                 xq_push;
  xreq_t                xq_req;
  logic  [  BANK_W-1:0] xq_bank;
  logic  [    XQ_W-1:0] xq_head;
  logic                 xq_empty;
  logic                 xq_pop;
  // Fullness alone paces P1
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [XQ_CNT_W-1:0] xq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Crossbar request: a miss fetch, or the CU beat passed through
  always_comb begin
    xq_push             = i_alloc || i_forward;
    xq_req              = '0;
    xq_req.hdr.id.warp  = i_p1_req.hdr.warp;
    xq_req.hdr.id.tag   = i_p1_req.hdr.tag;
    xq_req.hdr.id.fill  = i_p1_wg_load;
    xq_req.hdr.id.mshr  = i_p1_wg_load ? i_mshr_free_idx : '0;
    xq_req.hdr.id.epoch = i_p1_wg_load ? 1'b0 : i_p1_epoch;
    xq_req.hdr.op       = i_p1_req.hdr.op;
    xq_req.hdr.aop      = i_p1_req.hdr.aop;
    xq_req.hdr.asize    = i_p1_req.hdr.asize;
    xq_req.hdr.scope    = i_p1_req.hdr.scope;
    xq_req.hdr.sem      = i_p1_req.hdr.sem;
    xq_req.hdr.laddr    = i_p1_laddr;
    xq_req.hdr.sectors  = i_p1_wg_load ? i_missing : i_p1_req.hdr.sectors;
    xq_req.last         = 1'b1;
    if (i_p1_req.hdr.op != OP_LOAD) begin
      xq_req.half = i_p1_req.half;
      xq_req.last = i_p1_req.last;
      xq_req.be   = i_p1_req.be;
      xq_req.data = i_p1_req.data;
    end
    xq_bank = bank_of(i_p1_laddr);
  end

  // Pipeline view for the scope engine
  assign o_push        = xq_push && xq_req.last;
  assign o_push_bank   = xq_bank;
  assign o_load_queued = i_alloc || (i_forward && i_p1_req.hdr.op == OP_LOAD);
  assign o_load_merged = i_merge;
  assign o_load_warp   = i_p1_req.hdr.warp;
  assign o_alloc       = i_alloc;
  assign o_alloc_idx   = i_mshr_free_idx;
  assign o_beat_valid  = i_beat_valid;
  assign o_beat_warp   = i_beat_warp;
  assign o_beat_tag    = i_beat_tag;
  assign o_beat_last   = i_beat_last;
  assign o_beat_take   = i_beat_take;

  rl_fifo #(
      .WIDTH(XQ_W),
      .DEPTH(XQ_DEPTH)
  ) u_xreq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (xq_push),
      .i_data ({xq_bank, xq_req}),
      .i_pop  (xq_pop),
      .o_data (xq_head),
      .o_empty(xq_empty),
      .o_full (o_full),
      .o_count(xq_count)
  );

  assign o_xreq_valid = !xq_empty;
  assign {o_xreq_bank, o_xreq} = xq_head;
  assign xq_pop = o_xreq_valid && i_xreq_ready[o_xreq_bank];

`ifndef SYNTHESIS
  a_xreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xreq_valid && !i_xreq_ready[o_xreq_bank] |=> o_xreq_valid && $stable(
      o_xreq
  ) && $stable(
      o_xreq_bank
  ))
  else $error("rl_l1_xreq: crossbar request changed before it was accepted");
`endif

endmodule
