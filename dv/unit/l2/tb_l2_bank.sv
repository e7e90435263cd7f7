// Testbench wrapper: banks 0 and 1 on one DRAM port, the read address
// channel behind a pipelined latency stage, AXI under one prefix
module tb_l2_bank
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] mem_latency,
    output logic bank0_init_done,
    input logic bank0_req_valid,
    input logic [$bits(xreq_t)-1:0] bank0_req_bits,
    output logic bank0_req_ready,
    output logic [N_CU-1:0] bank0_rsp_room,
    output logic bank0_rsp_valid,
    output logic [$bits(xrsp_t)-1:0] bank0_rsp_bits,
    input logic [N_CU-1:0] bank0_rsp_credit,
    output logic bank0_atomic_done,
    output logic bank0_err_valid,
    output logic [2:0] bank0_err_cause,
    output logic [PADDR_W-1:0] bank0_err_addr,
    output logic bank1_init_done,
    input logic bank1_req_valid,
    input logic [$bits(xreq_t)-1:0] bank1_req_bits,
    output logic bank1_req_ready,
    output logic [N_CU-1:0] bank1_rsp_room,
    output logic bank1_rsp_valid,
    output logic [$bits(xrsp_t)-1:0] bank1_rsp_bits,
    input logic [N_CU-1:0] bank1_rsp_credit,
    output logic bank1_atomic_done,
    output logic bank1_err_valid,
    output logic [2:0] bank1_err_cause,
    output logic [PADDR_W-1:0] bank1_err_addr,
    output logic [HOST_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arvalid,
    input logic axi_arready,
    input logic [HOST_ID_W-1:0] axi_rid,
    input logic [AXI_DATA_W-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready,
    output logic [HOST_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [7:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [HOST_ID_W-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready
);

  localparam int unsigned N_BANKS = 2;
  localparam int unsigned AX_W = $bits(axi_ax_t);

  logic     [N_BANKS-1:0]           req_valid;
  xreq_t    [N_BANKS-1:0]           req;
  logic     [N_BANKS-1:0]           req_ready;
  logic     [N_BANKS-1:0]           init_done;
  logic     [N_BANKS-1:0][N_CU-1:0] rsp_room;
  logic     [N_BANKS-1:0]           rsp_valid;
  xrsp_t    [N_BANKS-1:0]           rsp;
  logic     [N_BANKS-1:0][N_CU-1:0] rsp_credit;
  logic     [N_BANKS-1:0]           atomic_done;
  logic     [N_BANKS-1:0]           err_valid;
  err_evt_t [N_BANKS-1:0]           err;

  logic     [N_BANKS-1:0]           ar_valid;
  axi_ax_t  [N_BANKS-1:0]           ar;
  logic     [N_BANKS-1:0]           ar_ready;
  logic     [N_BANKS-1:0]           r_valid;
  logic     [N_BANKS-1:0]           r_ready;
  logic     [N_BANKS-1:0]           aw_valid;
  axi_ax_t  [N_BANKS-1:0]           aw;
  logic     [N_BANKS-1:0]           aw_ready;
  logic     [N_BANKS-1:0]           w_valid;
  axi_w_t   [N_BANKS-1:0]           w;
  logic     [N_BANKS-1:0]           w_ready;
  logic     [N_BANKS-1:0]           b_valid;
  logic     [N_BANKS-1:0]           b_ready;
  axi_r_t                           port_r;
  axi_b_t                           port_b;

  logic                             m_ar_valid;
  axi_ax_t                          m_ar;
  logic                             m_ar_ready;
  axi_ax_t                          mem_ar;
  axi_r_t                           m_r;
  axi_ax_t                          m_aw;
  axi_w_t                           m_w;
  axi_b_t                           m_b;

  // Per-bank ports
  assign bank0_init_done = init_done[0];
  assign req_valid[0] = bank0_req_valid;
  assign req[0] = bank0_req_bits;
  assign bank0_req_ready = req_ready[0];
  assign bank0_rsp_room = rsp_room[0];
  assign bank0_rsp_valid = rsp_valid[0];
  assign bank0_rsp_bits = rsp[0];
  assign rsp_credit[0] = bank0_rsp_credit;
  assign bank0_atomic_done = atomic_done[0];
  assign bank0_err_valid = err_valid[0];
  assign bank0_err_cause = err[0].cause;
  assign bank0_err_addr = err[0].addr;

  assign bank1_init_done = init_done[1];
  assign req_valid[1] = bank1_req_valid;
  assign req[1] = bank1_req_bits;
  assign bank1_req_ready = req_ready[1];
  assign bank1_rsp_room = rsp_room[1];
  assign bank1_rsp_valid = rsp_valid[1];
  assign bank1_rsp_bits = rsp[1];
  assign rsp_credit[1] = bank1_rsp_credit;
  assign bank1_atomic_done = atomic_done[1];
  assign bank1_err_valid = err_valid[1];
  assign bank1_err_cause = err[1].cause;
  assign bank1_err_addr = err[1].addr;

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    rl_l2_bank #(
        .BANK(bank)
    ) u_bank (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .o_init_done  (init_done[bank]),
        .i_req_valid  (req_valid[bank]),
        .i_req        (req[bank]),
        .o_req_ready  (req_ready[bank]),
        .o_rsp_room   (rsp_room[bank]),
        .o_rsp_valid  (rsp_valid[bank]),
        .o_rsp        (rsp[bank]),
        .i_rsp_credit (rsp_credit[bank]),
        .o_atomic_done(atomic_done[bank]),
        .o_ar_valid   (ar_valid[bank]),
        .o_ar         (ar[bank]),
        .i_ar_ready   (ar_ready[bank]),
        .i_r_valid    (r_valid[bank]),
        .i_r          (port_r),
        .o_r_ready    (r_ready[bank]),
        .o_aw_valid   (aw_valid[bank]),
        .o_aw         (aw[bank]),
        .i_aw_ready   (aw_ready[bank]),
        .o_w_valid    (w_valid[bank]),
        .o_w          (w[bank]),
        .i_w_ready    (w_ready[bank]),
        .i_b_valid    (b_valid[bank]),
        .i_b          (port_b),
        .o_b_ready    (b_ready[bank]),
        .o_err_valid  (err_valid[bank]),
        .o_err        (err[bank])
    );
  end

  rl_mem_mux u_mux (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ar_valid  (ar_valid),
      .i_ar        (ar),
      .o_ar_ready  (ar_ready),
      .o_r_valid   (r_valid),
      .o_r         (port_r),
      .i_r_ready   (r_ready),
      .i_aw_valid  (aw_valid),
      .i_aw        (aw),
      .o_aw_ready  (aw_ready),
      .i_w_valid   (w_valid),
      .i_w         (w),
      .o_w_ready   (w_ready),
      .o_b_valid   (b_valid),
      .o_b         (port_b),
      .i_b_ready   (b_ready),
      .o_m_ar_valid(m_ar_valid),
      .o_m_ar      (m_ar),
      .i_m_ar_ready(m_ar_ready),
      .i_m_r_valid (axi_rvalid),
      .i_m_r       (m_r),
      .o_m_r_ready (axi_rready),
      .o_m_aw_valid(axi_awvalid),
      .o_m_aw      (m_aw),
      .i_m_aw_ready(axi_awready),
      .o_m_w_valid (axi_wvalid),
      .o_m_w       (m_w),
      .i_m_w_ready (axi_wready),
      .i_m_b_valid (axi_bvalid),
      .i_m_b       (m_b),
      .o_m_b_ready (axi_bready)
  );

  // Memory latency on read addresses only
  tb_l2_delay #(
      .WIDTH(AX_W)
  ) u_ar_delay (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_latency(mem_latency),
      .i_valid  (m_ar_valid),
      .o_ready  (m_ar_ready),
      .i_data   (m_ar),
      .o_valid  (axi_arvalid),
      .i_ready  (axi_arready),
      .o_data   (mem_ar)
  );

  assign m_r.id      = axi_rid;
  assign m_r.data    = axi_rdata;
  assign m_r.resp    = axi_rresp;
  assign m_r.last    = axi_rlast;
  assign m_b.id      = axi_bid;
  assign m_b.resp    = axi_bresp;
  assign axi_arid    = mem_ar.id;
  assign axi_araddr  = mem_ar.addr;
  assign axi_arlen   = mem_ar.len;
  assign axi_arsize  = mem_ar.size;
  assign axi_arburst = mem_ar.burst;
  assign axi_awid    = m_aw.id;
  assign axi_awaddr  = m_aw.addr;
  assign axi_awlen   = m_aw.len;
  assign axi_awsize  = m_aw.size;
  assign axi_awburst = m_aw.burst;
  assign axi_wdata   = m_w.data;
  assign axi_wstrb   = m_w.strb;
  assign axi_wlast   = m_w.last;

endmodule
