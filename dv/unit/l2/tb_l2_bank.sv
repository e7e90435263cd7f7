// Testbench wrapper: flat request and response vectors, AXI under one prefix
module tb_l2_bank
  import rl_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     init_done,
    input  logic                     req_valid,
    input  logic [$bits(xreq_t)-1:0] req_bits,
    output logic                     req_ready,
    output logic [         N_CU-1:0] rsp_room,
    output logic                     rsp_valid,
    output logic [$bits(xrsp_t)-1:0] rsp_bits,
    input  logic [         N_CU-1:0] rsp_credit,
    output logic                     err_valid,
    output logic [              2:0] err_cause,
    output logic [      PADDR_W-1:0] err_addr,
    output logic [    HOST_ID_W-1:0] axi_arid,
    output logic [   AXI_ADDR_W-1:0] axi_araddr,
    output logic [              7:0] axi_arlen,
    output logic [              2:0] axi_arsize,
    output logic [              1:0] axi_arburst,
    output logic                     axi_arvalid,
    input  logic                     axi_arready,
    input  logic [    HOST_ID_W-1:0] axi_rid,
    input  logic [   AXI_DATA_W-1:0] axi_rdata,
    input  logic [              1:0] axi_rresp,
    input  logic                     axi_rlast,
    input  logic                     axi_rvalid,
    output logic                     axi_rready,
    output logic [    HOST_ID_W-1:0] axi_awid,
    output logic [   AXI_ADDR_W-1:0] axi_awaddr,
    output logic [              7:0] axi_awlen,
    output logic [              2:0] axi_awsize,
    output logic [              1:0] axi_awburst,
    output logic                     axi_awvalid,
    input  logic                     axi_awready,
    output logic [   AXI_DATA_W-1:0] axi_wdata,
    output logic [   AXI_STRB_W-1:0] axi_wstrb,
    output logic                     axi_wlast,
    output logic                     axi_wvalid,
    input  logic                     axi_wready,
    input  logic [    HOST_ID_W-1:0] axi_bid,
    input  logic [              1:0] axi_bresp,
    input  logic                     axi_bvalid,
    output logic                     axi_bready
);

  axi_ax_t  ar;
  axi_ax_t  aw;
  axi_w_t   w;
  axi_r_t   r;
  axi_b_t   b;
  xrsp_t    rsp;
  err_evt_t err;

  assign r.id   = axi_rid;
  assign r.data = axi_rdata;
  assign r.resp = axi_rresp;
  assign r.last = axi_rlast;
  assign b.id   = axi_bid;
  assign b.resp = axi_bresp;

  rl_l2_bank #(
      .BANK(0)
  ) u_bank (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_init_done (init_done),
      .i_req_valid (req_valid),
      .i_req       (req_bits),
      .o_req_ready (req_ready),
      .o_rsp_room  (rsp_room),
      .o_rsp_valid (rsp_valid),
      .o_rsp       (rsp),
      .i_rsp_credit(rsp_credit),
      .o_ar_valid  (axi_arvalid),
      .o_ar        (ar),
      .i_ar_ready  (axi_arready),
      .i_r_valid   (axi_rvalid),
      .i_r         (r),
      .o_r_ready   (axi_rready),
      .o_aw_valid  (axi_awvalid),
      .o_aw        (aw),
      .i_aw_ready  (axi_awready),
      .o_w_valid   (axi_wvalid),
      .o_w         (w),
      .i_w_ready   (axi_wready),
      .i_b_valid   (axi_bvalid),
      .i_b         (b),
      .o_b_ready   (axi_bready),
      .o_err_valid (err_valid),
      .o_err       (err)
  );

  assign rsp_bits    = rsp;
  assign err_cause   = err.cause;
  assign err_addr    = err.addr;
  assign axi_arid    = ar.id;
  assign axi_araddr  = ar.addr;
  assign axi_arlen   = ar.len;
  assign axi_arsize  = ar.size;
  assign axi_arburst = ar.burst;
  assign axi_awid    = aw.id;
  assign axi_awaddr  = aw.addr;
  assign axi_awlen   = aw.len;
  assign axi_awsize  = aw.size;
  assign axi_awburst = aw.burst;
  assign axi_wdata   = w.data;
  assign axi_wstrb   = w.strb;
  assign axi_wlast   = w.last;

endmodule
