// Unit testbench top for rl_l1 with flat ports for cocotb
module tb_l1
  import rl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input  logic                  i_cu_req_valid,
    output logic                  o_cu_req_ready,
    input  logic [    WARP_W-1:0] i_cu_req_warp,
    input  logic [     TAG_W-1:0] i_cu_req_tag,
    input  logic [           2:0] i_cu_req_op,
    input  logic [           3:0] i_cu_req_aop,
    input  logic                  i_cu_req_asize,
    input  logic [           1:0] i_cu_req_scope,
    input  logic [           1:0] i_cu_req_sem,
    input  logic [   PADDR_W-1:0] i_cu_req_addr,
    input  logic [  N_SECTOR-1:0] i_cu_req_sectors,
    input  logic                  i_cu_req_half,
    input  logic                  i_cu_req_last,
    input  logic [BEAT_BYTES-1:0] i_cu_req_be,
    input  logic [    BEAT_W-1:0] i_cu_req_data,

    output logic              o_cu_rsp_valid,
    output logic [WARP_W-1:0] o_cu_rsp_warp,
    output logic [ TAG_W-1:0] o_cu_rsp_tag,
    output logic              o_cu_rsp_half,
    output logic              o_cu_rsp_err,
    output logic              o_cu_rsp_last,
    output logic [BEAT_W-1:0] o_cu_rsp_data,

    output logic                  o_xreq_valid,
    output logic [    BANK_W-1:0] o_xreq_bank,
    output logic [    WARP_W-1:0] o_xreq_warp,
    output logic [     TAG_W-1:0] o_xreq_tag,
    output logic                  o_xreq_fill,
    output logic [ L1_MSHR_W-1:0] o_xreq_mshr,
    output logic                  o_xreq_epoch,
    output logic [           2:0] o_xreq_op,
    output logic [           3:0] o_xreq_aop,
    output logic                  o_xreq_asize,
    output logic [           1:0] o_xreq_scope,
    output logic [           1:0] o_xreq_sem,
    output logic [   LADDR_W-1:0] o_xreq_laddr,
    output logic [  N_SECTOR-1:0] o_xreq_sectors,
    output logic                  o_xreq_half,
    output logic                  o_xreq_last,
    output logic [BEAT_BYTES-1:0] o_xreq_be,
    output logic [    BEAT_W-1:0] o_xreq_data,
    input  logic [    N_BANK-1:0] i_xreq_ready,
    input  logic [    N_BANK-1:0] i_xreq_grant,

    input  logic                 i_xrsp_valid,
    output logic                 o_xrsp_ready,
    input  logic [   WARP_W-1:0] i_xrsp_warp,
    input  logic [    TAG_W-1:0] i_xrsp_tag,
    input  logic                 i_xrsp_fill,
    input  logic [L1_MSHR_W-1:0] i_xrsp_mshr,
    input  logic                 i_xrsp_epoch,
    input  logic [          2:0] i_xrsp_op,
    input  logic                 i_xrsp_half,
    input  logic                 i_xrsp_err,
    input  logic                 i_xrsp_last,
    input  logic [   BEAT_W-1:0] i_xrsp_data,

    output logic               o_err_valid,
    output logic [        2:0] o_err_cause,
    output logic [PADDR_W-1:0] o_err_addr,

    output logic        o_sys_acq_req,
    input  logic        i_sys_acq_done,
    output logic        o_release_valid,
    output logic [15:0] o_release_wait,

    output logic              o_hold_busy,
    output logic              o_hold_err,
    output logic              o_direct_err,
    output logic              o_flash,
    output logic              o_park_done,
    output logic [WARP_W-1:0] o_park_warp,

    output logic              o_xrsp_offer,
    output logic [WARP_W-1:0] o_xrsp_offer_warp,
    output logic [ TAG_W-1:0] o_xrsp_offer_tag,
    output logic              o_xrsp_offer_half,
    output logic              o_line_offer,
    output logic [WARP_W-1:0] o_line_offer_warp,
    output logic [ TAG_W-1:0] o_line_offer_tag,
    output logic              o_line_offer_half
);

  cu_req_t  req;
  cu_rsp_t  rsp;
  xreq_t    xreq;
  xrsp_t    xrsp;
  err_evt_t err;

  assign req.hdr.warp    = i_cu_req_warp;
  assign req.hdr.tag     = i_cu_req_tag;
  assign req.hdr.op      = i_cu_req_op;
  assign req.hdr.aop     = i_cu_req_aop;
  assign req.hdr.asize   = i_cu_req_asize;
  assign req.hdr.scope   = i_cu_req_scope;
  assign req.hdr.sem     = i_cu_req_sem;
  assign req.hdr.addr    = i_cu_req_addr;
  assign req.hdr.sectors = i_cu_req_sectors;
  assign req.half        = i_cu_req_half;
  assign req.last        = i_cu_req_last;
  assign req.be          = i_cu_req_be;
  assign req.data        = i_cu_req_data;

  assign xrsp.id.warp    = i_xrsp_warp;
  assign xrsp.id.tag     = i_xrsp_tag;
  assign xrsp.id.fill    = i_xrsp_fill;
  assign xrsp.id.mshr    = i_xrsp_mshr;
  assign xrsp.id.epoch   = i_xrsp_epoch;
  assign xrsp.op         = i_xrsp_op;
  assign xrsp.dst        = '0;
  assign xrsp.half       = i_xrsp_half;
  assign xrsp.err        = i_xrsp_err;
  assign xrsp.last       = i_xrsp_last;
  assign xrsp.data       = i_xrsp_data;

  rl_l1 #(
      .CU(0)
  ) u_l1 (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .i_cu_req_valid (i_cu_req_valid),
      .o_cu_req_ready (o_cu_req_ready),
      .i_cu_req       (req),
      .o_cu_rsp_valid (o_cu_rsp_valid),
      .o_cu_rsp       (rsp),
      .o_xreq_valid   (o_xreq_valid),
      .o_xreq_bank    (o_xreq_bank),
      .o_xreq         (xreq),
      .i_xreq_ready   (i_xreq_ready),
      .i_xreq_grant   (i_xreq_grant),
      .i_xrsp_valid   (i_xrsp_valid),
      .o_xrsp_ready   (o_xrsp_ready),
      .i_xrsp         (xrsp),
      .o_sys_acq_req  (o_sys_acq_req),
      .i_sys_acq_done (i_sys_acq_done),
      .o_release_valid(o_release_valid),
      .o_release_wait (o_release_wait),
      .o_err_valid    (o_err_valid),
      .o_err          (err)
  );

  // Internal state the tests observe. The L1 clear is registered because it
  // can follow the advance done input within the same cycle.
  logic flash_r;

  always_ff @(posedge i_clk) begin
    flash_r <= i_rst_n && u_l1.flash_inval;
  end

  assign o_hold_busy    = u_l1.u_core.u_fill.hold_valid_r;
  assign o_hold_err     = u_l1.u_core.u_fill.hold_valid_r && (|u_l1.u_core.u_fill.hold_err_r);
  assign o_direct_err   = u_l1.u_core.u_fill.x1_direct && u_l1.u_core.u_fill.x1_r.err;
  assign o_flash        = flash_r;
  assign o_park_done    = u_l1.u_scope.park_done;
  assign o_park_warp    = u_l1.u_scope.park_req.hdr.warp;

  // Response beats offered to the CU port by the crossbar and the line buffer
  assign o_xrsp_offer      = u_l1.u_core.u_rsp.xrsp_ready;
  assign o_xrsp_offer_warp = u_l1.u_core.xrsp_rsp.warp;
  assign o_xrsp_offer_tag  = u_l1.u_core.xrsp_rsp.tag;
  assign o_xrsp_offer_half = u_l1.u_core.xrsp_rsp.half;
  assign o_line_offer      = u_l1.u_core.u_rsp.line_valid;
  assign o_line_offer_warp = u_l1.u_core.u_rsp.head_rsp.warp;
  assign o_line_offer_tag  = u_l1.u_core.u_rsp.head_rsp.tag;
  assign o_line_offer_half = u_l1.u_core.u_rsp.head_rsp.half;

  assign o_cu_rsp_warp  = rsp.warp;
  assign o_cu_rsp_tag   = rsp.tag;
  assign o_cu_rsp_half  = rsp.half;
  assign o_cu_rsp_err   = rsp.err;
  assign o_cu_rsp_last  = rsp.last;
  assign o_cu_rsp_data  = rsp.data;

  assign o_xreq_warp    = xreq.hdr.id.warp;
  assign o_xreq_tag     = xreq.hdr.id.tag;
  assign o_xreq_fill    = xreq.hdr.id.fill;
  assign o_xreq_mshr    = xreq.hdr.id.mshr;
  assign o_xreq_epoch   = xreq.hdr.id.epoch;
  assign o_xreq_op      = xreq.hdr.op;
  assign o_xreq_aop     = xreq.hdr.aop;
  assign o_xreq_asize   = xreq.hdr.asize;
  assign o_xreq_scope   = xreq.hdr.scope;
  assign o_xreq_sem     = xreq.hdr.sem;
  assign o_xreq_laddr   = xreq.hdr.laddr;
  assign o_xreq_sectors = xreq.hdr.sectors;
  assign o_xreq_half    = xreq.half;
  assign o_xreq_last    = xreq.last;
  assign o_xreq_be      = xreq.be;
  assign o_xreq_data    = xreq.data;

  assign o_err_cause    = err.cause;
  assign o_err_addr     = err.addr;

endmodule
