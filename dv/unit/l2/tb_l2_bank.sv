// Testbench wrapper: banks 0 and 1 on one DRAM port, the read address
// channel behind a pipelined latency stage, AXI under one prefix, and a host
// port of its own for each bank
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
    output logic axi_bready,
    input logic [LADDR_W-1:0] win_base,
    input logic [LADDR_W-1:0] win_limit,
    input logic win_enable,
    input logic win_hold,
    input logic [L2_GEN_W-1:0] gen,
    input logic sweep_start,
    input logic scrub_urgent,
    output logic bank0_window_busy,
    output logic bank0_sweep_active,
    output logic bank0_sweep_done,
    output logic [N_GEN-1:0] bank0_gen_held,
    output logic bank0_wt_err_valid,
    output logic [2:0] bank0_wt_err_cause,
    output logic [PADDR_W-1:0] bank0_wt_err_addr,
    output logic [HOST_ID_W-1:0] host0_arid,
    output logic [AXI_ADDR_W-1:0] host0_araddr,
    output logic [7:0] host0_arlen,
    output logic [2:0] host0_arsize,
    output logic [1:0] host0_arburst,
    output logic host0_arvalid,
    input logic host0_arready,
    input logic [HOST_ID_W-1:0] host0_rid,
    input logic [AXI_DATA_W-1:0] host0_rdata,
    input logic [1:0] host0_rresp,
    input logic host0_rlast,
    input logic host0_rvalid,
    output logic host0_rready,
    output logic [HOST_ID_W-1:0] host0_awid,
    output logic [AXI_ADDR_W-1:0] host0_awaddr,
    output logic [7:0] host0_awlen,
    output logic [2:0] host0_awsize,
    output logic [1:0] host0_awburst,
    output logic host0_awvalid,
    input logic host0_awready,
    output logic [AXI_DATA_W-1:0] host0_wdata,
    output logic [AXI_STRB_W-1:0] host0_wstrb,
    output logic host0_wlast,
    output logic host0_wvalid,
    input logic host0_wready,
    input logic [HOST_ID_W-1:0] host0_bid,
    input logic [1:0] host0_bresp,
    input logic host0_bvalid,
    output logic host0_bready,
    output logic bank1_window_busy,
    output logic bank1_sweep_active,
    output logic bank1_sweep_done,
    output logic [N_GEN-1:0] bank1_gen_held,
    output logic bank1_wt_err_valid,
    output logic [2:0] bank1_wt_err_cause,
    output logic [PADDR_W-1:0] bank1_wt_err_addr,
    output logic [HOST_ID_W-1:0] host1_arid,
    output logic [AXI_ADDR_W-1:0] host1_araddr,
    output logic [7:0] host1_arlen,
    output logic [2:0] host1_arsize,
    output logic [1:0] host1_arburst,
    output logic host1_arvalid,
    input logic host1_arready,
    input logic [HOST_ID_W-1:0] host1_rid,
    input logic [AXI_DATA_W-1:0] host1_rdata,
    input logic [1:0] host1_rresp,
    input logic host1_rlast,
    input logic host1_rvalid,
    output logic host1_rready,
    output logic [HOST_ID_W-1:0] host1_awid,
    output logic [AXI_ADDR_W-1:0] host1_awaddr,
    output logic [7:0] host1_awlen,
    output logic [2:0] host1_awsize,
    output logic [1:0] host1_awburst,
    output logic host1_awvalid,
    input logic host1_awready,
    output logic [AXI_DATA_W-1:0] host1_wdata,
    output logic [AXI_STRB_W-1:0] host1_wstrb,
    output logic host1_wlast,
    output logic host1_wvalid,
    input logic host1_wready,
    input logic [HOST_ID_W-1:0] host1_bid,
    input logic [1:0] host1_bresp,
    input logic host1_bvalid,
    output logic host1_bready
);

  localparam int unsigned N_BANKS = 2;
  localparam int unsigned AX_W = $bits(axi_ax_t);

  logic     [N_BANKS-1:0]            req_valid;
  xreq_t    [N_BANKS-1:0]            req;
  logic     [N_BANKS-1:0]            req_ready;
  logic     [N_BANKS-1:0]            init_done;
  logic     [N_BANKS-1:0][ N_CU-1:0] rsp_room;
  logic     [N_BANKS-1:0]            rsp_valid;
  xrsp_t    [N_BANKS-1:0]            rsp;
  logic     [N_BANKS-1:0][ N_CU-1:0] rsp_credit;
  logic     [N_BANKS-1:0]            atomic_done;
  logic     [N_BANKS-1:0]            err_valid;
  err_evt_t [N_BANKS-1:0]            err;

  logic     [N_BANKS-1:0]            ar_valid;
  axi_ax_t  [N_BANKS-1:0]            ar;
  logic     [N_BANKS-1:0]            ar_ready;
  logic     [N_BANKS-1:0]            r_valid;
  logic     [N_BANKS-1:0]            r_ready;
  logic     [N_BANKS-1:0]            aw_valid;
  axi_ax_t  [N_BANKS-1:0]            aw;
  logic     [N_BANKS-1:0]            aw_ready;
  logic     [N_BANKS-1:0]            w_valid;
  axi_w_t   [N_BANKS-1:0]            w;
  logic     [N_BANKS-1:0]            w_ready;
  logic     [N_BANKS-1:0]            b_valid;
  logic     [N_BANKS-1:0]            b_ready;
  axi_r_t                            port_r;

  logic     [N_BANKS-1:0]            window_busy;
  logic     [N_BANKS-1:0]            sweep_active;
  logic     [N_BANKS-1:0]            sweep_done;
  logic     [N_BANKS-1:0][N_GEN-1:0] gen_held;
  logic     [N_BANKS-1:0]            wt_err_valid;
  err_evt_t [N_BANKS-1:0]            wt_err;
  logic     [N_BANKS-1:0]            host_ar_valid;
  axi_ax_t  [N_BANKS-1:0]            host_ar;
  logic     [N_BANKS-1:0]            host_ar_ready;
  logic     [N_BANKS-1:0]            host_r_valid;
  axi_r_t   [N_BANKS-1:0]            host_r;
  logic     [N_BANKS-1:0]            host_r_ready;
  logic     [N_BANKS-1:0]            host_aw_valid;
  axi_ax_t  [N_BANKS-1:0]            host_aw;
  logic     [N_BANKS-1:0]            host_aw_ready;
  logic     [N_BANKS-1:0]            host_w_valid;
  axi_w_t   [N_BANKS-1:0]            host_w;
  logic     [N_BANKS-1:0]            host_w_ready;
  logic     [N_BANKS-1:0]            host_b_valid;
  axi_b_t   [N_BANKS-1:0]            host_b;
  logic     [N_BANKS-1:0]            host_b_ready;
  axi_b_t                            port_b;

  logic                              m_ar_valid;
  axi_ax_t                           m_ar;
  logic                              m_ar_ready;
  axi_ax_t                           mem_ar;
  axi_r_t                            m_r;
  axi_ax_t                           m_aw;
  axi_w_t                            m_w;
  axi_b_t                            m_b;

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

  // Bank 0 window, sweep and host port
  assign bank0_window_busy = window_busy[0];
  assign bank0_sweep_active = sweep_active[0];
  assign bank0_sweep_done = sweep_done[0];
  assign bank0_gen_held = gen_held[0];
  assign bank0_wt_err_valid = wt_err_valid[0];
  assign bank0_wt_err_cause = wt_err[0].cause;
  assign bank0_wt_err_addr = wt_err[0].addr;
  assign host0_arid = host_ar[0].id;
  assign host0_araddr = host_ar[0].addr;
  assign host0_arlen = host_ar[0].len;
  assign host0_arsize = host_ar[0].size;
  assign host0_arburst = host_ar[0].burst;
  assign host0_arvalid = host_ar_valid[0];
  assign host_ar_ready[0] = host0_arready;
  assign host_r[0].id = host0_rid;
  assign host_r[0].data = host0_rdata;
  assign host_r[0].resp = host0_rresp;
  assign host_r[0].last = host0_rlast;
  assign host_r_valid[0] = host0_rvalid;
  assign host0_rready = host_r_ready[0];
  assign host0_awid = host_aw[0].id;
  assign host0_awaddr = host_aw[0].addr;
  assign host0_awlen = host_aw[0].len;
  assign host0_awsize = host_aw[0].size;
  assign host0_awburst = host_aw[0].burst;
  assign host0_awvalid = host_aw_valid[0];
  assign host_aw_ready[0] = host0_awready;
  assign host0_wdata = host_w[0].data;
  assign host0_wstrb = host_w[0].strb;
  assign host0_wlast = host_w[0].last;
  assign host0_wvalid = host_w_valid[0];
  assign host_w_ready[0] = host0_wready;
  assign host_b[0].id = host0_bid;
  assign host_b[0].resp = host0_bresp;
  assign host_b_valid[0] = host0_bvalid;
  assign host0_bready = host_b_ready[0];

  // Bank 1 window, sweep and host port
  assign bank1_window_busy = window_busy[1];
  assign bank1_sweep_active = sweep_active[1];
  assign bank1_sweep_done = sweep_done[1];
  assign bank1_gen_held = gen_held[1];
  assign bank1_wt_err_valid = wt_err_valid[1];
  assign bank1_wt_err_cause = wt_err[1].cause;
  assign bank1_wt_err_addr = wt_err[1].addr;
  assign host1_arid = host_ar[1].id;
  assign host1_araddr = host_ar[1].addr;
  assign host1_arlen = host_ar[1].len;
  assign host1_arsize = host_ar[1].size;
  assign host1_arburst = host_ar[1].burst;
  assign host1_arvalid = host_ar_valid[1];
  assign host_ar_ready[1] = host1_arready;
  assign host_r[1].id = host1_rid;
  assign host_r[1].data = host1_rdata;
  assign host_r[1].resp = host1_rresp;
  assign host_r[1].last = host1_rlast;
  assign host_r_valid[1] = host1_rvalid;
  assign host1_rready = host_r_ready[1];
  assign host1_awid = host_aw[1].id;
  assign host1_awaddr = host_aw[1].addr;
  assign host1_awlen = host_aw[1].len;
  assign host1_awsize = host_aw[1].size;
  assign host1_awburst = host_aw[1].burst;
  assign host1_awvalid = host_aw_valid[1];
  assign host_aw_ready[1] = host1_awready;
  assign host1_wdata = host_w[1].data;
  assign host1_wstrb = host_w[1].strb;
  assign host1_wlast = host_w[1].last;
  assign host1_wvalid = host_w_valid[1];
  assign host_w_ready[1] = host1_wready;
  assign host_b[1].id = host1_bid;
  assign host_b[1].resp = host1_bresp;
  assign host_b_valid[1] = host1_bvalid;
  assign host1_bready = host_b_ready[1];

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    rl_l2_bank #(
        .BANK(bank)
    ) u_bank (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .o_init_done    (init_done[bank]),
        .i_req_valid    (req_valid[bank]),
        .i_req          (req[bank]),
        .o_req_ready    (req_ready[bank]),
        .o_rsp_room     (rsp_room[bank]),
        .o_rsp_valid    (rsp_valid[bank]),
        .o_rsp          (rsp[bank]),
        .i_rsp_credit   (rsp_credit[bank]),
        .o_atomic_done  (atomic_done[bank]),
        .o_ar_valid     (ar_valid[bank]),
        .o_ar           (ar[bank]),
        .i_ar_ready     (ar_ready[bank]),
        .i_r_valid      (r_valid[bank]),
        .i_r            (port_r),
        .o_r_ready      (r_ready[bank]),
        .o_aw_valid     (aw_valid[bank]),
        .o_aw           (aw[bank]),
        .i_aw_ready     (aw_ready[bank]),
        .o_w_valid      (w_valid[bank]),
        .o_w            (w[bank]),
        .i_w_ready      (w_ready[bank]),
        .i_b_valid      (b_valid[bank]),
        .i_b            (port_b),
        .o_b_ready      (b_ready[bank]),
        .o_err_valid    (err_valid[bank]),
        .o_err          (err[bank]),
        .i_window_base  (win_base),
        .i_window_limit (win_limit),
        .i_window_enable(win_enable),
        .i_window_hold  (win_hold),
        .o_window_busy  (window_busy[bank]),
        .i_gen          (gen),
        .i_sweep_start  (sweep_start),
        .i_scrub_urgent (scrub_urgent),
        .o_sweep_active (sweep_active[bank]),
        .o_sweep_done   (sweep_done[bank]),
        .o_gen_held     (gen_held[bank]),
        .o_host_ar_valid(host_ar_valid[bank]),
        .o_host_ar      (host_ar[bank]),
        .i_host_ar_ready(host_ar_ready[bank]),
        .i_host_r_valid (host_r_valid[bank]),
        .i_host_r       (host_r[bank]),
        .o_host_r_ready (host_r_ready[bank]),
        .o_host_aw_valid(host_aw_valid[bank]),
        .o_host_aw      (host_aw[bank]),
        .i_host_aw_ready(host_aw_ready[bank]),
        .o_host_w_valid (host_w_valid[bank]),
        .o_host_w       (host_w[bank]),
        .i_host_w_ready (host_w_ready[bank]),
        .i_host_b_valid (host_b_valid[bank]),
        .i_host_b       (host_b[bank]),
        .o_host_b_ready (host_b_ready[bank]),
        .o_wt_err_valid (wt_err_valid[bank]),
        .o_wt_err       (wt_err[bank])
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
