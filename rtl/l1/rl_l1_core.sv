// L1 pipeline of one tile. The lookup stages decide every request and replay
// against the tags and sector valid bits, and this module connects them to
// what their decisions act on: the MSHR file, the crossbar request queue
// (rl_l1_xreq), the data array (rl_l1_data), and the fill and response stages.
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
  logic                                  xq_full;

  // Fill stage
  logic                                  wr_valid;
  logic    [L1_MSHR_W-1:0]               wr_mshr;
  logic    [ L1_SET_W-1:0]               wr_set;
  logic    [ L1_WAY_W-1:0]               wr_way;
  logic    [ N_SECTOR-1:0]               wr_sectors;
  logic    [ N_SECTOR-1:0]               wr_err;
  logic    [ N_SECTOR-1:0]               wr_written;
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
      .i_mshr_blocked (mshr_blocked),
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

  // Crossbar request queue and the pipeline view for the scope engine
  rl_l1_xreq u_xreq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_p1_req       (p1_req),
      .i_p1_epoch     (p1_epoch),
      .i_p1_wg_load   (p1_wg_load),
      .i_p1_laddr     (p1_laddr),
      .i_missing      (missing),
      .i_alloc        (do_alloc),
      .i_merge        (do_merge),
      .i_forward      (do_forward),
      .i_mshr_free_idx(mshr_free_idx),
      .o_full         (xq_full),
      .o_xreq_valid   (o_xreq_valid),
      .o_xreq_bank    (o_xreq_bank),
      .o_xreq         (o_xreq),
      .i_xreq_ready   (i_xreq_ready),
      .i_beat_valid   (xrsp_rsp_valid),
      .i_beat_warp    (xrsp_rsp.warp),
      .i_beat_tag     (xrsp_rsp.tag),
      .i_beat_last    (xrsp_rsp.last),
      .i_beat_take    (xrsp_rsp_take),
      .o_push         (o_push),
      .o_push_bank    (o_push_bank),
      .o_load_queued  (o_load_queued),
      .o_load_merged  (o_load_merged),
      .o_load_warp    (o_load_warp),
      .o_alloc        (o_alloc),
      .o_alloc_idx    (o_alloc_idx),
      .o_beat_valid   (o_beat_valid),
      .o_beat_warp    (o_beat_warp),
      .o_beat_tag     (o_beat_tag),
      .o_beat_last    (o_beat_last),
      .o_beat_take    (o_beat_take)
  );

  // Data array
  rl_l1_data u_data (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_read        (read_valid),
      .i_read_set    (read_set),
      .i_read_way    (read_way),
      .i_read_sectors(read_sectors),
      .o_rdata       (ram_rdata),
      .i_wr_valid    (wr_valid),
      .i_wr_set      (wr_set),
      .i_wr_way      (wr_way),
      .i_wr_sectors  (wr_written),
      .i_wr_data     (wr_data)
  );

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
      .o_wr_written  (wr_written),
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

`ifndef SYNTHESIS
  a_line_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rsp_count) <= RSP_DEPTH)
  else $error("rl_l1_core: line buffer over its depth");
`endif

endmodule
