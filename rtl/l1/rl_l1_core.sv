// L1 pipeline of one tile. The lookup stages decide every request and replay
// against the tags and sector valid bits, and this module holds what their
// decisions act on: the MSHR file, the crossbar request queue, the data array
// with one macro per sector column, and the fill and response stages.
module rl_l1_core
  import rl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Checked requests
    input  logic    i_req_valid,
    output logic    o_req_ready,
    input  cu_req_t i_req,
    input  logic    i_req_epoch,

    // Clears every valid bit and makes every pending MSHR sector stale
    input logic i_flash_inval,

    // Clears the sectors of a parked release in one pass through P1
    input  logic                i_clear_valid,
    output logic                o_clear_take,
    input  logic [ LADDR_W-1:0] i_clear_laddr,
    input  logic [N_SECTOR-1:0] i_clear_sectors,

    // Response slot of the scope engine
    input  logic    i_slot_rsp_valid,
    input  cu_rsp_t i_slot_rsp,
    output logic    o_slot_rsp_ready,

    output logic    o_cu_rsp_valid,
    output cu_rsp_t o_cu_rsp,
    output logic    o_cu_rsp_ack,
    output logic    o_cu_rsp_epoch,

    // Pipeline view for the scope engine
    output logic                 o_p1_busy,
    output logic [   WARP_W-1:0] o_p1_warp,
    output logic                 o_wait_busy,
    output logic [   WARP_W-1:0] o_wait_warp,
    output logic                 o_push,
    output logic [   BANK_W-1:0] o_push_bank,
    output logic                 o_load_queued,
    output logic                 o_load_merged,
    output logic [   WARP_W-1:0] o_load_warp,
    output logic                 o_alloc,
    output logic [L1_MSHR_W-1:0] o_alloc_idx,
    output logic [L1_MSHR_W-1:0] o_merge_idx,

    // Crossbar beat waiting for the CU port
    output logic              o_beat_valid,
    output logic [WARP_W-1:0] o_beat_warp,
    output logic [ TAG_W-1:0] o_beat_tag,
    output logic              o_beat_last,
    output logic              o_beat_take,
    input  logic              i_beat_hold,

    // Crossbar
    output logic               o_xreq_valid,
    output logic  [BANK_W-1:0] o_xreq_bank,
    output xreq_t              o_xreq,
    input  logic  [N_BANK-1:0] i_xreq_ready,
    input  logic               i_xrsp_valid,
    output logic               o_xrsp_ready,
    input  xrsp_t              i_xrsp
);

  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned RSP_AGE_LIMIT = 8;
  localparam int unsigned XQ_DEPTH = L1_XQ_DEPTH;
  localparam int unsigned XQ_CNT_W = $clog2(XQ_DEPTH + 1);
  localparam int unsigned XQ_W = $bits(xreq_t) + BANK_W;
  localparam int unsigned ROW_W = L1_SET_W + L1_WAY_W;
  localparam int unsigned RAM_ROWS = L1_SETS * L1_WAYS;

  // Lookup stages
  cu_req_t                               p1_req;
  logic                                  p1_epoch;
  logic                                  p1_wg_load;
  logic    [  LADDR_W-1:0]               p1_laddr;
  logic    [ N_SECTOR-1:0]               missing;
  logic                                  do_alloc;
  logic                                  do_merge;
  logic                                  do_inval;
  logic                                  do_forward;
  logic                                  do_retire;
  logic    [ L1_WAY_W-1:0]               alloc_way;
  logic    [L1_MSHR_W-1:0]               retire_idx;
  logic                                  read_valid;
  logic    [ L1_SET_W-1:0]               read_set;
  logic    [ L1_WAY_W-1:0]               read_way;
  logic    [ N_SECTOR-1:0]               read_sectors;
  logic                                  p2_valid;
  logic    [   WARP_W-1:0]               p2_warp;
  logic    [    TAG_W-1:0]               p2_tag;
  logic    [ N_SECTOR-1:0]               p2_sectors;
  logic    [ N_SECTOR-1:0]               p2_err;
  logic    [RSP_CNT_W-1:0]               rsp_count;
  logic    [ N_SECTOR-1:0][SECTOR_W-1:0] ram_rdata;

  // MSHR file
  logic                                  look_busy;
  logic    [ L1_WAY_W-1:0]               look_way;
  logic                                  look_merge;
  logic                                  look_full;
  logic    [  L1_WAYS-1:0]               reserved;
  logic                                  mshr_free;
  logic    [L1_MSHR_W-1:0]               mshr_free_idx;
  logic    [ L1_MSHRS-1:0]               mshr_active;
  logic    [ L1_MSHRS-1:0]               mshr_blocked;
  logic                                  mshr_any_blocked;
  logic    [ L1_MSHRS-1:0][L1_SET_W-1:0] mshr_set;
  logic    [ L1_MSHRS-1:0][L1_WAY_W-1:0] mshr_way;
  logic    [ L1_MSHRS-1:0][N_SECTOR-1:0] mshr_pending;
  logic    [ L1_MSHRS-1:0][N_SECTOR-1:0] mshr_stale;
  logic                                  rep_valid;
  logic    [L1_MSHR_W-1:0]               rep_idx;
  logic    [   WARP_W-1:0]               rep_warp;
  logic    [    TAG_W-1:0]               rep_tag;
  logic    [ N_SECTOR-1:0]               rep_sectors;
  logic    [ N_SECTOR-1:0]               rep_err;
  logic    [  LADDR_W-1:0]               rep_laddr;
  logic    [ L1_WAY_W-1:0]               rep_way;
  logic                                  rep_last;
  logic                                  rep_take;

  // Crossbar request queue
  logic                                  xq_push;
  logic                                  xq_full;
  xreq_t                                 xq_req;
  logic    [   BANK_W-1:0]               xq_bank;
  logic    [     XQ_W-1:0]               xq_head;
  logic                                  xq_empty;
  logic                                  xq_pop;
  // Fullness alone paces P1
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ XQ_CNT_W-1:0]               xq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill stage
  logic                                  wr_valid;
  logic    [L1_MSHR_W-1:0]               wr_mshr;
  logic    [ L1_SET_W-1:0]               wr_set;
  logic    [ L1_WAY_W-1:0]               wr_way;
  logic    [ N_SECTOR-1:0]               wr_sectors;
  logic    [ N_SECTOR-1:0]               wr_err;
  logic    [ N_SECTOR-1:0]               wr_install;
  logic    [ N_SECTOR-1:0][SECTOR_W-1:0] wr_data;
  logic                                  xrsp_rsp_valid;
  cu_rsp_t                               xrsp_rsp;
  logic                                  xrsp_rsp_ack;
  logic                                  xrsp_rsp_epoch;
  logic                                  xrsp_rsp_take;

  rl_l1_lookup #(
      .RSP_DEPTH(RSP_DEPTH)
  ) u_lookup (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (i_req_valid),
      .o_req_ready    (o_req_ready),
      .i_req          (i_req),
      .i_req_epoch    (i_req_epoch),
      .i_flash_inval  (i_flash_inval),
      .i_clear_valid  (i_clear_valid),
      .o_clear_take   (o_clear_take),
      .i_clear_laddr  (i_clear_laddr),
      .i_clear_sectors(i_clear_sectors),
      .i_rep_valid    (rep_valid),
      .i_rep_idx      (rep_idx),
      .i_rep_warp     (rep_warp),
      .i_rep_tag      (rep_tag),
      .i_rep_sectors  (rep_sectors),
      .i_rep_err      (rep_err),
      .i_rep_laddr    (rep_laddr),
      .i_rep_way      (rep_way),
      .i_rep_last     (rep_last),
      .o_rep_take     (rep_take),
      .i_rsp_count    (rsp_count),
      .o_look_laddr   (p1_laddr),
      .o_look_missing (missing),
      .i_look_busy    (look_busy),
      .i_look_way     (look_way),
      .i_look_merge   (look_merge),
      .i_look_full    (look_full),
      .i_look_reserved(reserved),
      .i_mshr_free    (mshr_free),
      .i_mshr_blocked (mshr_any_blocked),
      .o_p1_req       (p1_req),
      .o_p1_epoch     (p1_epoch),
      .o_p1_wg_load   (p1_wg_load),
      .o_alloc        (do_alloc),
      .o_merge        (do_merge),
      .o_inval        (do_inval),
      .o_forward      (do_forward),
      .o_alloc_way    (alloc_way),
      .o_retire       (do_retire),
      .o_retire_idx   (retire_idx),
      .i_xq_full      (xq_full),
      .i_wr_valid     (wr_valid),
      .i_wr_set       (wr_set),
      .i_wr_way       (wr_way),
      .i_wr_sectors   (wr_sectors),
      .i_wr_install   (wr_install),
      .o_read         (read_valid),
      .o_read_set     (read_set),
      .o_read_way     (read_way),
      .o_read_sectors (read_sectors),
      .o_p2_valid     (p2_valid),
      .o_p2_warp      (p2_warp),
      .o_p2_tag       (p2_tag),
      .o_p2_sectors   (p2_sectors),
      .o_p2_err       (p2_err),
      .o_p1_busy      (o_p1_busy),
      .o_p1_warp      (o_p1_warp),
      .o_wait_busy    (o_wait_busy),
      .o_wait_warp    (o_wait_warp)
  );

  rl_l1_mshr u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_look_laddr   (p1_laddr),
      .i_look_missing (missing),
      .o_look_busy    (look_busy),
      .o_look_way     (look_way),
      .o_look_merge   (look_merge),
      .o_look_full    (look_full),
      .o_look_reserved(reserved),
      .o_look_idx     (o_merge_idx),
      .o_free         (mshr_free),
      .o_free_idx     (mshr_free_idx),
      .i_alloc        (do_alloc),
      .i_merge        (do_merge),
      .i_inval        (do_inval),
      .i_warp         (p1_req.hdr.warp),
      .i_tag          (p1_req.hdr.tag),
      .i_sectors      (p1_req.hdr.sectors),
      .i_alloc_way    (alloc_way),
      .i_retire       (do_retire),
      .i_retire_idx   (retire_idx),
      .i_flash        (i_flash_inval),
      .i_fill         (wr_valid),
      .i_fill_idx     (wr_mshr),
      .i_fill_sectors (wr_sectors),
      .i_fill_err     (wr_err),
      .o_active       (mshr_active),
      .o_blocked      (mshr_blocked),
      .o_set          (mshr_set),
      .o_way          (mshr_way),
      .o_pending      (mshr_pending),
      .o_stale        (mshr_stale),
      .o_rep_valid    (rep_valid),
      .o_rep_idx      (rep_idx),
      .o_rep_warp     (rep_warp),
      .o_rep_tag      (rep_tag),
      .o_rep_sectors  (rep_sectors),
      .o_rep_err      (rep_err),
      .o_rep_laddr    (rep_laddr),
      .o_rep_way      (rep_way),
      .o_rep_last     (rep_last),
      .i_rep_take     (rep_take)
  );

  assign mshr_any_blocked = |mshr_blocked;

  // Crossbar request: a miss fetch, or the CU beat passed through
  always_comb begin
    xq_push             = do_alloc || do_forward;
    xq_req              = '0;
    xq_req.hdr.id.warp  = p1_req.hdr.warp;
    xq_req.hdr.id.tag   = p1_req.hdr.tag;
    xq_req.hdr.id.fill  = p1_wg_load;
    xq_req.hdr.id.mshr  = p1_wg_load ? mshr_free_idx : '0;
    xq_req.hdr.id.epoch = p1_wg_load ? 1'b0 : p1_epoch;
    xq_req.hdr.op       = p1_req.hdr.op;
    xq_req.hdr.aop      = p1_req.hdr.aop;
    xq_req.hdr.asize    = p1_req.hdr.asize;
    xq_req.hdr.scope    = p1_req.hdr.scope;
    xq_req.hdr.sem      = p1_req.hdr.sem;
    xq_req.hdr.laddr    = p1_laddr;
    xq_req.hdr.sectors  = p1_wg_load ? missing : p1_req.hdr.sectors;
    xq_req.last         = 1'b1;
    if (p1_req.hdr.op != OP_LOAD) begin
      xq_req.half = p1_req.half;
      xq_req.last = p1_req.last;
      xq_req.be   = p1_req.be;
      xq_req.data = p1_req.data;
    end
    xq_bank = bank_of(p1_laddr);
  end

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
      .o_full (xq_full),
      .o_count(xq_count)
  );

  assign o_xreq_valid = !xq_empty;
  assign {o_xreq_bank, o_xreq} = xq_head;
  assign xq_pop = o_xreq_valid && i_xreq_ready[o_xreq_bank];

  // Data array, one single-port macro per sector column, row {set, way}
  for (genvar column = 0; column < N_SECTOR; column++) begin : g_column
    logic             col_write;
    logic             col_read;
    logic [ROW_W-1:0] col_row;

    assign col_write = wr_valid && wr_sectors[column];
    assign col_read  = read_valid && read_sectors[column];
    assign col_row   = col_write ? {wr_set, wr_way} : {read_set, read_way};

    rl_ram_sp #(
        .DEPTH(RAM_ROWS),
        .WIDTH(SECTOR_W)
    ) u_data (
        .i_clk  (i_clk),
        .i_ce   (col_write || col_read),
        .i_we   (col_write),
        .i_addr (col_row),
        .i_wdata(wr_data[column]),
        .o_rdata(ram_rdata[column])
    );

`ifndef SYNTHESIS
    a_port_conflict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(col_write && col_read))
    else $error("rl_l1_core: read and write on one data column");
`endif
  end

  rl_l1_fill u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_xrsp_valid  (i_xrsp_valid),
      .o_xrsp_ready  (o_xrsp_ready),
      .i_xrsp        (i_xrsp),
      .i_mshr_active (mshr_active),
      .i_mshr_blocked(mshr_blocked),
      .i_mshr_set    (mshr_set),
      .i_mshr_way    (mshr_way),
      .i_mshr_pending(mshr_pending),
      .i_mshr_stale  (mshr_stale),
      .o_rsp_valid   (xrsp_rsp_valid),
      .o_rsp         (xrsp_rsp),
      .o_rsp_ack     (xrsp_rsp_ack),
      .o_rsp_epoch   (xrsp_rsp_epoch),
      .i_rsp_take    (xrsp_rsp_take),
      .o_wr_valid    (wr_valid),
      .o_wr_mshr     (wr_mshr),
      .o_wr_set      (wr_set),
      .o_wr_way      (wr_way),
      .o_wr_sectors  (wr_sectors),
      .o_wr_err      (wr_err),
      .o_wr_install  (wr_install),
      .o_wr_data     (wr_data)
  );

  rl_l1_rsp #(
      .DEPTH    (RSP_DEPTH),
      .AGE_LIMIT(RSP_AGE_LIMIT)
  ) u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slot_valid  (i_slot_rsp_valid),
      .i_slot        (i_slot_rsp),
      .o_slot_ready  (o_slot_rsp_ready),
      .i_xrsp_valid  (xrsp_rsp_valid),
      .i_xrsp        (xrsp_rsp),
      .i_xrsp_ack    (xrsp_rsp_ack),
      .i_xrsp_epoch  (xrsp_rsp_epoch),
      .i_xrsp_hold   (i_beat_hold),
      .o_xrsp_take   (xrsp_rsp_take),
      .i_push        (p2_valid),
      .i_push_warp   (p2_warp),
      .i_push_tag    (p2_tag),
      .i_push_sectors(p2_sectors),
      .i_push_err    (p2_err),
      .i_push_data   (ram_rdata),
      .o_count       (rsp_count),
      .o_cu_rsp_valid(o_cu_rsp_valid),
      .o_cu_rsp      (o_cu_rsp),
      .o_cu_rsp_ack  (o_cu_rsp_ack),
      .o_cu_rsp_epoch(o_cu_rsp_epoch)
  );

  // Pipeline view for the scope engine
  assign o_push        = xq_push && xq_req.last;
  assign o_push_bank   = xq_bank;
  assign o_load_queued = do_alloc || (do_forward && p1_req.hdr.op == OP_LOAD);
  assign o_load_merged = do_merge;
  assign o_load_warp   = p1_req.hdr.warp;
  assign o_alloc       = do_alloc;
  assign o_alloc_idx   = mshr_free_idx;
  assign o_beat_valid  = xrsp_rsp_valid;
  assign o_beat_warp   = xrsp_rsp.warp;
  assign o_beat_tag    = xrsp_rsp.tag;
  assign o_beat_last   = xrsp_rsp.last;
  assign o_beat_take   = xrsp_rsp_take;

`ifndef SYNTHESIS
  a_xreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xreq_valid && !i_xreq_ready[o_xreq_bank] |=> o_xreq_valid && $stable(
      o_xreq
  ) && $stable(
      o_xreq_bank
  ))
  else $error("rl_l1_core: crossbar request changed before it was accepted");

  a_line_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rsp_count) <= RSP_DEPTH)
  else $error("rl_l1_core: line buffer over its depth");
`endif

endmodule
