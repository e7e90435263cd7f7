// Rillet-L2 top level: four L1 tiles, the crossbar, four L2 banks, the two
// DRAM port multiplexers, the system-scope unit and the register block. Banks
// 0 and 1 share DRAM port 0, banks 2 and 3 share DRAM port 1, and all four
// share the host port through the system-scope unit.
module rl_top
  import rl_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,

  // Compute-unit request
  input  logic [N_CU-1:0]                 i_cu_req_valid,
  output logic [N_CU-1:0]                 o_cu_req_ready,
  input  logic [N_CU-1:0][WARP_W-1:0]     i_cu_req_warp,
  input  logic [N_CU-1:0][TAG_W-1:0]      i_cu_req_tag,
  input  logic [N_CU-1:0][2:0]            i_cu_req_op,
  input  logic [N_CU-1:0][3:0]            i_cu_req_aop,
  input  logic [N_CU-1:0]                 i_cu_req_asize,
  input  logic [N_CU-1:0][1:0]            i_cu_req_scope,
  input  logic [N_CU-1:0][1:0]            i_cu_req_sem,
  input  logic [N_CU-1:0][PADDR_W-1:0]    i_cu_req_addr,
  input  logic [N_CU-1:0][N_SECTOR-1:0]   i_cu_req_sectors,
  input  logic [N_CU-1:0]                 i_cu_req_half,
  input  logic [N_CU-1:0]                 i_cu_req_last,
  input  logic [N_CU-1:0][BEAT_BYTES-1:0] i_cu_req_be,
  input  logic [N_CU-1:0][BEAT_W-1:0]     i_cu_req_data,

  // Compute-unit response
  output logic [N_CU-1:0]             o_cu_rsp_valid,
  output logic [N_CU-1:0][WARP_W-1:0] o_cu_rsp_warp,
  output logic [N_CU-1:0][TAG_W-1:0]  o_cu_rsp_tag,
  output logic [N_CU-1:0]             o_cu_rsp_half,
  output logic [N_CU-1:0]             o_cu_rsp_err,
  output logic [N_CU-1:0]             o_cu_rsp_last,
  output logic [N_CU-1:0][BEAT_W-1:0] o_cu_rsp_data,

  // DRAM manager ports
  output logic [N_DRAM-1:0]                 o_dram_awvalid,
  input  logic [N_DRAM-1:0]                 i_dram_awready,
  output logic [N_DRAM-1:0][DRAM_ID_W-1:0]  o_dram_awid,
  output logic [N_DRAM-1:0][AXI_ADDR_W-1:0] o_dram_awaddr,
  output logic [N_DRAM-1:0][7:0]            o_dram_awlen,
  output logic [N_DRAM-1:0][2:0]            o_dram_awsize,
  output logic [N_DRAM-1:0][1:0]            o_dram_awburst,
  output logic [N_DRAM-1:0]                 o_dram_awlock,
  output logic [N_DRAM-1:0][3:0]            o_dram_awcache,
  output logic [N_DRAM-1:0][2:0]            o_dram_awprot,
  output logic [N_DRAM-1:0][3:0]            o_dram_awqos,
  output logic [N_DRAM-1:0]                 o_dram_wvalid,
  input  logic [N_DRAM-1:0]                 i_dram_wready,
  output logic [N_DRAM-1:0][AXI_DATA_W-1:0] o_dram_wdata,
  output logic [N_DRAM-1:0][AXI_STRB_W-1:0] o_dram_wstrb,
  output logic [N_DRAM-1:0]                 o_dram_wlast,
  input  logic [N_DRAM-1:0]                 i_dram_bvalid,
  output logic [N_DRAM-1:0]                 o_dram_bready,
  input  logic [N_DRAM-1:0][DRAM_ID_W-1:0]  i_dram_bid,
  input  logic [N_DRAM-1:0][1:0]            i_dram_bresp,
  output logic [N_DRAM-1:0]                 o_dram_arvalid,
  input  logic [N_DRAM-1:0]                 i_dram_arready,
  output logic [N_DRAM-1:0][DRAM_ID_W-1:0]  o_dram_arid,
  output logic [N_DRAM-1:0][AXI_ADDR_W-1:0] o_dram_araddr,
  output logic [N_DRAM-1:0][7:0]            o_dram_arlen,
  output logic [N_DRAM-1:0][2:0]            o_dram_arsize,
  output logic [N_DRAM-1:0][1:0]            o_dram_arburst,
  output logic [N_DRAM-1:0]                 o_dram_arlock,
  output logic [N_DRAM-1:0][3:0]            o_dram_arcache,
  output logic [N_DRAM-1:0][2:0]            o_dram_arprot,
  output logic [N_DRAM-1:0][3:0]            o_dram_arqos,
  input  logic [N_DRAM-1:0]                 i_dram_rvalid,
  output logic [N_DRAM-1:0]                 o_dram_rready,
  input  logic [N_DRAM-1:0][DRAM_ID_W-1:0]  i_dram_rid,
  input  logic [N_DRAM-1:0][AXI_DATA_W-1:0] i_dram_rdata,
  input  logic [N_DRAM-1:0][1:0]            i_dram_rresp,
  input  logic [N_DRAM-1:0]                 i_dram_rlast,

  // Host manager port
  output logic                  o_host_awvalid,
  input  logic                  i_host_awready,
  output logic [HOST_ID_W-1:0]  o_host_awid,
  output logic [AXI_ADDR_W-1:0] o_host_awaddr,
  output logic [7:0]            o_host_awlen,
  output logic [2:0]            o_host_awsize,
  output logic [1:0]            o_host_awburst,
  output logic                  o_host_awlock,
  output logic [3:0]            o_host_awcache,
  output logic [2:0]            o_host_awprot,
  output logic [3:0]            o_host_awqos,
  output logic                  o_host_wvalid,
  input  logic                  i_host_wready,
  output logic [AXI_DATA_W-1:0] o_host_wdata,
  output logic [AXI_STRB_W-1:0] o_host_wstrb,
  output logic                  o_host_wlast,
  input  logic                  i_host_bvalid,
  output logic                  o_host_bready,
  input  logic [HOST_ID_W-1:0]  i_host_bid,
  input  logic [1:0]            i_host_bresp,
  output logic                  o_host_arvalid,
  input  logic                  i_host_arready,
  output logic [HOST_ID_W-1:0]  o_host_arid,
  output logic [AXI_ADDR_W-1:0] o_host_araddr,
  output logic [7:0]            o_host_arlen,
  output logic [2:0]            o_host_arsize,
  output logic [1:0]            o_host_arburst,
  output logic                  o_host_arlock,
  output logic [3:0]            o_host_arcache,
  output logic [2:0]            o_host_arprot,
  output logic [3:0]            o_host_arqos,
  input  logic                  i_host_rvalid,
  output logic                  o_host_rready,
  input  logic [HOST_ID_W-1:0]  i_host_rid,
  input  logic [AXI_DATA_W-1:0] i_host_rdata,
  input  logic [1:0]            i_host_rresp,
  input  logic                  i_host_rlast,

  // APB
  input  logic                  i_apb_psel,
  input  logic                  i_apb_penable,
  input  logic                  i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0] i_apb_paddr,
  input  logic [APB_DATA_W-1:0] i_apb_pwdata,
  input  logic [3:0]            i_apb_pstrb,
  input  logic [2:0]            i_apb_pprot,
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic                  o_apb_pready,
  output logic                  o_apb_pslverr,

  output logic o_irq
);

  localparam int unsigned RELEASE_WAIT_W = 16;

  // Tile to crossbar
  logic [N_CU-1:0]                    tile_xreq_valid;
  logic [N_CU-1:0][BANK_W-1:0]        tile_xreq_bank;
  xreq_t [N_CU-1:0]                   tile_xreq;
  logic [N_CU-1:0][N_BANK-1:0]        tile_xreq_ready;
  logic [N_CU-1:0][N_BANK-1:0]        tile_xreq_grant;
  logic [N_CU-1:0]                    tile_xrsp_valid;
  xrsp_t [N_CU-1:0]                   tile_xrsp;
  logic [N_CU-1:0]                    tile_xrsp_ready;

  // Crossbar to bank
  logic [N_BANK-1:0]                  bank_req_valid;
  xreq_t [N_BANK-1:0]                 bank_req;
  logic [N_BANK-1:0]                  bank_req_ready;
  logic [N_BANK-1:0][N_CU-1:0]        bank_rsp_room;
  logic [N_BANK-1:0]                  bank_rsp_valid;
  xrsp_t [N_BANK-1:0]                 bank_rsp;
  logic [N_BANK-1:0][N_CU-1:0]        bank_rsp_credit;

  // Bank to memory port multiplexer
  logic [N_BANK-1:0]                  bank_ar_valid;
  axi_ax_t [N_BANK-1:0]               bank_ar;
  logic [N_BANK-1:0]                  bank_ar_ready;
  logic [N_BANK-1:0]                  bank_r_valid;
  axi_r_t [N_DRAM-1:0]                port_r;
  logic [N_BANK-1:0]                  bank_r_ready;
  logic [N_BANK-1:0]                  bank_aw_valid;
  axi_ax_t [N_BANK-1:0]               bank_aw;
  logic [N_BANK-1:0]                  bank_aw_ready;
  logic [N_BANK-1:0]                  bank_w_valid;
  axi_w_t [N_BANK-1:0]                bank_w;
  logic [N_BANK-1:0]                  bank_w_ready;
  logic [N_BANK-1:0]                  bank_b_valid;
  axi_b_t [N_DRAM-1:0]                port_b;
  logic [N_BANK-1:0]                  bank_b_ready;

  logic [N_BANK-1:0]                  bank_init_done;
  logic                               init_done;
  logic [N_CU-1:0]                    tile_err_valid;
  err_evt_t [N_CU-1:0]                tile_err;
  logic [N_BANK-1:0]                  bank_err_valid;
  err_evt_t [N_BANK-1:0]              bank_err;
  logic [N_BANK-1:0]                  bank_atomic_done;
  logic [N_CU-1:0]                    tile_sys_acq_req;
  logic [N_CU-1:0]                    tile_sys_acq_done;
  logic [N_CU-1:0]                    tile_release_valid;
  logic [N_CU-1:0][RELEASE_WAIT_W-1:0] tile_release_wait;

  // Window, generation and sweeps between the banks and the system-scope unit
  logic [LADDR_W-1:0]                 bank_window_base;
  logic [LADDR_W-1:0]                 bank_window_limit;
  logic                               bank_window_enable;
  logic                               bank_window_hold;
  logic [N_BANK-1:0]                  bank_window_busy;
  logic [L2_GEN_W-1:0]                bank_gen;
  logic                               bank_sweep_start;
  logic                               bank_scrub_urgent;
  logic [N_BANK-1:0]                  bank_sweep_active;
  logic [N_BANK-1:0]                  bank_sweep_done;
  logic [N_BANK-1:0][N_GEN-1:0]       bank_gen_held;
  logic [N_BANK-1:0]                  bank_wt_err_valid;
  err_evt_t [N_BANK-1:0]              bank_wt_err;

  // Banks' host channels
  logic [N_BANK-1:0]                  host_ar_valid;
  axi_ax_t [N_BANK-1:0]               host_ar;
  logic [N_BANK-1:0]                  host_ar_ready;
  logic [N_BANK-1:0]                  host_r_valid;
  axi_r_t                             host_r;
  logic [N_BANK-1:0]                  host_r_ready;
  logic [N_BANK-1:0]                  host_aw_valid;
  axi_ax_t [N_BANK-1:0]               host_aw;
  logic [N_BANK-1:0]                  host_aw_ready;
  logic [N_BANK-1:0]                  host_w_valid;
  axi_w_t [N_BANK-1:0]                host_w;
  logic [N_BANK-1:0]                  host_w_ready;
  logic [N_BANK-1:0]                  host_b_valid;
  axi_b_t                             host_b;
  logic [N_BANK-1:0]                  host_b_ready;

  assign init_done = &bank_init_done;

  // L1 tiles
  for (genvar cu = 0; cu < N_CU; cu++) begin : g_tile
    cu_req_t req;
    cu_rsp_t rsp;

    assign req.hdr.warp    = i_cu_req_warp[cu];
    assign req.hdr.tag     = i_cu_req_tag[cu];
    assign req.hdr.op      = i_cu_req_op[cu];
    assign req.hdr.aop     = i_cu_req_aop[cu];
    assign req.hdr.asize   = i_cu_req_asize[cu];
    assign req.hdr.scope   = i_cu_req_scope[cu];
    assign req.hdr.sem     = i_cu_req_sem[cu];
    assign req.hdr.addr    = i_cu_req_addr[cu];
    assign req.hdr.sectors = i_cu_req_sectors[cu];
    assign req.half        = i_cu_req_half[cu];
    assign req.last        = i_cu_req_last[cu];
    assign req.be          = i_cu_req_be[cu];
    assign req.data        = i_cu_req_data[cu];

    rl_l1 #(
      .CU            (cu),
      .RELEASE_WAIT_W(RELEASE_WAIT_W)
    ) u_l1 (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done),
      .i_cu_req_valid (i_cu_req_valid[cu]),
      .o_cu_req_ready (o_cu_req_ready[cu]),
      .i_cu_req       (req),
      .o_cu_rsp_valid (o_cu_rsp_valid[cu]),
      .o_cu_rsp       (rsp),
      .o_xreq_valid   (tile_xreq_valid[cu]),
      .o_xreq_bank    (tile_xreq_bank[cu]),
      .o_xreq         (tile_xreq[cu]),
      .i_xreq_ready   (tile_xreq_ready[cu]),
      .i_xreq_grant   (tile_xreq_grant[cu]),
      .i_xrsp_valid   (tile_xrsp_valid[cu]),
      .o_xrsp_ready   (tile_xrsp_ready[cu]),
      .i_xrsp         (tile_xrsp[cu]),
      .o_sys_acq_req  (tile_sys_acq_req[cu]),
      .i_sys_acq_done (tile_sys_acq_done[cu]),
      .o_release_valid(tile_release_valid[cu]),
      .o_release_wait (tile_release_wait[cu]),
      .o_err_valid    (tile_err_valid[cu]),
      .o_err          (tile_err[cu])
    );

    assign o_cu_rsp_warp[cu] = rsp.warp;
    assign o_cu_rsp_tag[cu]  = rsp.tag;
    assign o_cu_rsp_half[cu] = rsp.half;
    assign o_cu_rsp_err[cu]  = rsp.err;
    assign o_cu_rsp_last[cu] = rsp.last;
    assign o_cu_rsp_data[cu] = rsp.data;
  end

  // Crossbar
  rl_xbar u_xbar (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_req_valid      (tile_xreq_valid),
    .i_req_bank       (tile_xreq_bank),
    .i_req            (tile_xreq),
    .o_req_ready      (tile_xreq_ready),
    .o_req_grant      (tile_xreq_grant),
    .o_rsp_valid      (tile_xrsp_valid),
    .o_rsp            (tile_xrsp),
    .i_rsp_ready      (tile_xrsp_ready),
    .o_bank_req_valid (bank_req_valid),
    .o_bank_req       (bank_req),
    .i_bank_req_ready (bank_req_ready),
    .i_bank_rsp_room  (bank_rsp_room),
    .i_bank_rsp_valid (bank_rsp_valid),
    .i_bank_rsp       (bank_rsp),
    .o_bank_rsp_credit(bank_rsp_credit)
  );

  // L2 banks
  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank
    rl_l2_bank #(
      .BANK(bank)
    ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (bank_init_done[bank]),
      .i_req_valid   (bank_req_valid[bank]),
      .i_req         (bank_req[bank]),
      .o_req_ready   (bank_req_ready[bank]),
      .o_rsp_room    (bank_rsp_room[bank]),
      .o_rsp_valid   (bank_rsp_valid[bank]),
      .o_rsp         (bank_rsp[bank]),
      .i_rsp_credit  (bank_rsp_credit[bank]),
      .o_atomic_done (bank_atomic_done[bank]),
      .o_ar_valid    (bank_ar_valid[bank]),
      .o_ar          (bank_ar[bank]),
      .i_ar_ready    (bank_ar_ready[bank]),
      .i_r_valid     (bank_r_valid[bank]),
      .i_r           (port_r[bank/2]),
      .o_r_ready     (bank_r_ready[bank]),
      .o_aw_valid    (bank_aw_valid[bank]),
      .o_aw          (bank_aw[bank]),
      .i_aw_ready    (bank_aw_ready[bank]),
      .o_w_valid     (bank_w_valid[bank]),
      .o_w           (bank_w[bank]),
      .i_w_ready     (bank_w_ready[bank]),
      .i_b_valid     (bank_b_valid[bank]),
      .i_b           (port_b[bank/2]),
      .o_b_ready     (bank_b_ready[bank]),
      .o_err_valid   (bank_err_valid[bank]),
      .o_err         (bank_err[bank]),
      .i_window_base  (bank_window_base),
      .i_window_limit (bank_window_limit),
      .i_window_enable(bank_window_enable),
      .i_window_hold  (bank_window_hold),
      .o_window_busy  (bank_window_busy[bank]),
      .i_gen          (bank_gen),
      .i_sweep_start  (bank_sweep_start),
      .i_scrub_urgent (bank_scrub_urgent),
      .o_sweep_active (bank_sweep_active[bank]),
      .o_sweep_done   (bank_sweep_done[bank]),
      .o_gen_held     (bank_gen_held[bank]),
      .o_host_ar_valid(host_ar_valid[bank]),
      .o_host_ar      (host_ar[bank]),
      .i_host_ar_ready(host_ar_ready[bank]),
      .i_host_r_valid (host_r_valid[bank]),
      .i_host_r       (host_r),
      .o_host_r_ready (host_r_ready[bank]),
      .o_host_aw_valid(host_aw_valid[bank]),
      .o_host_aw      (host_aw[bank]),
      .i_host_aw_ready(host_aw_ready[bank]),
      .o_host_w_valid (host_w_valid[bank]),
      .o_host_w       (host_w[bank]),
      .i_host_w_ready (host_w_ready[bank]),
      .i_host_b_valid (host_b_valid[bank]),
      .i_host_b       (host_b),
      .o_host_b_ready (host_b_ready[bank]),
      .o_wt_err_valid (bank_wt_err_valid[bank]),
      .o_wt_err       (bank_wt_err[bank])
    );
  end

  // DRAM port multiplexers
  for (genvar port = 0; port < N_DRAM; port++) begin : g_dram
    axi_ax_t m_ar;
    axi_ax_t m_aw;
    axi_w_t  m_w;
    axi_r_t  m_r;
    axi_b_t  m_b;

    rl_mem_mux #(
      .N_SOURCE(N_BANK / N_DRAM),
      .ID_W    (DRAM_ID_W)
    ) u_mux (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ar_valid (bank_ar_valid[2*port+:2]),
      .i_ar       (bank_ar[2*port+:2]),
      .o_ar_ready (bank_ar_ready[2*port+:2]),
      .o_r_valid  (bank_r_valid[2*port+:2]),
      .o_r        (port_r[port]),
      .i_r_ready  (bank_r_ready[2*port+:2]),
      .i_aw_valid (bank_aw_valid[2*port+:2]),
      .i_aw       (bank_aw[2*port+:2]),
      .o_aw_ready (bank_aw_ready[2*port+:2]),
      .i_w_valid  (bank_w_valid[2*port+:2]),
      .i_w        (bank_w[2*port+:2]),
      .o_w_ready  (bank_w_ready[2*port+:2]),
      .o_b_valid  (bank_b_valid[2*port+:2]),
      .o_b        (port_b[port]),
      .i_b_ready  (bank_b_ready[2*port+:2]),
      .o_m_ar_valid(o_dram_arvalid[port]),
      .o_m_ar     (m_ar),
      .i_m_ar_ready(i_dram_arready[port]),
      .i_m_r_valid(i_dram_rvalid[port]),
      .i_m_r      (m_r),
      .o_m_r_ready(o_dram_rready[port]),
      .o_m_aw_valid(o_dram_awvalid[port]),
      .o_m_aw     (m_aw),
      .i_m_aw_ready(i_dram_awready[port]),
      .o_m_w_valid(o_dram_wvalid[port]),
      .o_m_w      (m_w),
      .i_m_w_ready(i_dram_wready[port]),
      .i_m_b_valid(i_dram_bvalid[port]),
      .i_m_b      (m_b),
      .o_m_b_ready(o_dram_bready[port])
    );

    assign o_dram_arid[port]    = m_ar.id[DRAM_ID_W-1:0];
    assign o_dram_araddr[port]  = m_ar.addr;
    assign o_dram_arlen[port]   = m_ar.len;
    assign o_dram_arsize[port]  = m_ar.size;
    assign o_dram_arburst[port] = m_ar.burst;
    assign o_dram_arlock[port]  = 1'b0;
    assign o_dram_arcache[port] = AXI_CACHE;
    assign o_dram_arprot[port]  = '0;
    assign o_dram_arqos[port]   = '0;
    assign o_dram_awid[port]    = m_aw.id[DRAM_ID_W-1:0];
    assign o_dram_awaddr[port]  = m_aw.addr;
    assign o_dram_awlen[port]   = m_aw.len;
    assign o_dram_awsize[port]  = m_aw.size;
    assign o_dram_awburst[port] = m_aw.burst;
    assign o_dram_awlock[port]  = 1'b0;
    assign o_dram_awcache[port] = AXI_CACHE;
    assign o_dram_awprot[port]  = '0;
    assign o_dram_awqos[port]   = '0;
    assign o_dram_wdata[port]   = m_w.data;
    assign o_dram_wstrb[port]   = m_w.strb;
    assign o_dram_wlast[port]   = m_w.last;
    assign m_r.id   = HOST_ID_W'(i_dram_rid[port]);
    assign m_r.data = i_dram_rdata[port];
    assign m_r.resp = i_dram_rresp[port];
    assign m_r.last = i_dram_rlast[port];
    assign m_b.id   = HOST_ID_W'(i_dram_bid[port]);
    assign m_b.resp = i_dram_bresp[port];
  end

  // Registers and counters
  logic [N_DRAM-1:0]  dram_r_beat;
  logic [N_DRAM-1:0]  dram_w_beat;
  logic [LADDR_W-1:0] window_base;
  logic [LADDR_W-1:0] window_limit;
  logic               window_enable;
  logic               window_hold;
  logic               window_idle;
  logic [L2_GEN_W-1:0] generation;
  logic [N_BANK-1:0]  sweep_active;
  logic               advance_wait;
  logic               sys_err_valid;
  err_evt_t           sys_err;

  assign dram_r_beat = i_dram_rvalid & o_dram_rready;
  assign dram_w_beat = o_dram_wvalid & i_dram_wready;

  rl_csr #(
    .RELEASE_WAIT_W(RELEASE_WAIT_W)
  ) u_csr (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_apb_psel      (i_apb_psel),
    .i_apb_penable   (i_apb_penable),
    .i_apb_pwrite    (i_apb_pwrite),
    .i_apb_paddr     (i_apb_paddr),
    .i_apb_pwdata    (i_apb_pwdata),
    .i_apb_pstrb     (i_apb_pstrb),
    .o_apb_prdata    (o_apb_prdata),
    .o_apb_pready    (o_apb_pready),
    .o_apb_pslverr   (o_apb_pslverr),
    .i_tile_err_valid(tile_err_valid),
    .i_tile_err      (tile_err),
    .i_bank_err_valid(bank_err_valid),
    .i_bank_err      (bank_err),
    .i_sys_err_valid (sys_err_valid),
    .i_sys_err       (sys_err),
    .o_irq           (o_irq),
    .o_window_base   (window_base),
    .o_window_limit  (window_limit),
    .o_window_enable (window_enable),
    .o_window_hold   (window_hold),
    .i_window_idle   (window_idle),
    .i_generation    (generation),
    .i_sweep_active  (sweep_active),
    .i_advance_wait  (advance_wait),
    .i_cu_rsp_valid  (o_cu_rsp_valid),
    .i_dram_r_beat   (dram_r_beat),
    .i_dram_w_beat   (dram_w_beat),
    .i_atomic_done   (bank_atomic_done),
    .i_release_valid (tile_release_valid),
    .i_release_wait  (tile_release_wait)
  );

  // System-scope unit and the host port
  axi_ax_t m_host_ar;
  axi_ax_t m_host_aw;
  axi_w_t  m_host_w;
  axi_r_t  m_host_r;
  axi_b_t  m_host_b;

  rl_sys u_sys (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_window_base  (window_base),
    .i_window_limit (window_limit),
    .i_window_enable(window_enable),
    .i_window_hold  (window_hold),
    .o_window_idle  (window_idle),
    .o_generation   (generation),
    .o_sweep_active (sweep_active),
    .o_advance_wait (advance_wait),
    .i_sys_acq_req  (tile_sys_acq_req),
    .o_sys_acq_done (tile_sys_acq_done),
    .o_window_base  (bank_window_base),
    .o_window_limit (bank_window_limit),
    .o_window_enable(bank_window_enable),
    .o_window_hold  (bank_window_hold),
    .i_window_busy  (bank_window_busy),
    .o_gen          (bank_gen),
    .o_sweep_start  (bank_sweep_start),
    .o_scrub_urgent (bank_scrub_urgent),
    .i_sweep_active (bank_sweep_active),
    .i_sweep_done   (bank_sweep_done),
    .i_gen_held     (bank_gen_held),
    .i_wt_err_valid (bank_wt_err_valid),
    .i_wt_err       (bank_wt_err),
    .o_err_valid    (sys_err_valid),
    .o_err          (sys_err),
    .i_bank_ar_valid(host_ar_valid),
    .i_bank_ar      (host_ar),
    .o_bank_ar_ready(host_ar_ready),
    .o_bank_r_valid (host_r_valid),
    .o_bank_r       (host_r),
    .i_bank_r_ready (host_r_ready),
    .i_bank_aw_valid(host_aw_valid),
    .i_bank_aw      (host_aw),
    .o_bank_aw_ready(host_aw_ready),
    .i_bank_w_valid (host_w_valid),
    .i_bank_w       (host_w),
    .o_bank_w_ready (host_w_ready),
    .o_bank_b_valid (host_b_valid),
    .o_bank_b       (host_b),
    .i_bank_b_ready (host_b_ready),
    .o_host_ar_valid(o_host_arvalid),
    .o_host_ar      (m_host_ar),
    .i_host_ar_ready(i_host_arready),
    .i_host_r_valid (i_host_rvalid),
    .i_host_r       (m_host_r),
    .o_host_r_ready (o_host_rready),
    .o_host_aw_valid(o_host_awvalid),
    .o_host_aw      (m_host_aw),
    .i_host_aw_ready(i_host_awready),
    .o_host_w_valid (o_host_wvalid),
    .o_host_w       (m_host_w),
    .i_host_w_ready (i_host_wready),
    .i_host_b_valid (i_host_bvalid),
    .i_host_b       (m_host_b),
    .o_host_b_ready (o_host_bready)
  );

  assign o_host_arid    = m_host_ar.id;
  assign o_host_araddr  = m_host_ar.addr;
  assign o_host_arlen   = m_host_ar.len;
  assign o_host_arsize  = m_host_ar.size;
  assign o_host_arburst = m_host_ar.burst;
  assign o_host_arlock  = 1'b0;
  assign o_host_arcache = AXI_CACHE;
  assign o_host_arprot  = '0;
  assign o_host_arqos   = '0;
  assign o_host_awid    = m_host_aw.id;
  assign o_host_awaddr  = m_host_aw.addr;
  assign o_host_awlen   = m_host_aw.len;
  assign o_host_awsize  = m_host_aw.size;
  assign o_host_awburst = m_host_aw.burst;
  assign o_host_awlock  = 1'b0;
  assign o_host_awcache = AXI_CACHE;
  assign o_host_awprot  = '0;
  assign o_host_awqos   = '0;
  assign o_host_wdata   = m_host_w.data;
  assign o_host_wstrb   = m_host_w.strb;
  assign o_host_wlast   = m_host_w.last;
  assign m_host_r.id    = i_host_rid;
  assign m_host_r.data  = i_host_rdata;
  assign m_host_r.resp  = i_host_rresp;
  assign m_host_r.last  = i_host_rlast;
  assign m_host_b.id    = i_host_bid;
  assign m_host_b.resp  = i_host_bresp;

endmodule
