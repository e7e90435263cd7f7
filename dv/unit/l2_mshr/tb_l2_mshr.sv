// Two MSHR files behind one DRAM port multiplexer, with a stand-in for the
// P2 decision of each bank pipeline.
module tb_l2_mshr
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pipeline stand-in, per bank
    input  logic [N_DRAM-1:0]                cmd_valid,
    input  logic [N_DRAM-1:0][  LADDR_W-1:0] cmd_laddr,
    input  logic [N_DRAM-1:0][ N_SECTOR-1:0] cmd_sectors,
    input  logic [N_DRAM-1:0]                cmd_wb,
    input  logic [N_DRAM-1:0][ L2_WAY_W-1:0] cmd_way,
    input  logic [N_DRAM-1:0]                cmd_window,
    input  logic [N_DRAM-1:0][ L2_GEN_W-1:0] cmd_gen,
    output logic [N_DRAM-1:0][          1:0] res_kind,
    output logic [N_DRAM-1:0][L2_MSHR_W-1:0] res_idx,
    output logic [N_DRAM-1:0][  L2_WB_W-1:0] res_wb_idx,

    // Lookup results, per bank
    output logic [N_DRAM-1:0]                lk_mshr_hit,
    output logic [N_DRAM-1:0][L2_MSHR_W-1:0] lk_mshr_idx,
    output logic [N_DRAM-1:0][ N_SECTOR-1:0] lk_mshr_sectors,
    output logic [N_DRAM-1:0]                lk_merge_ok,
    output logic [N_DRAM-1:0]                lk_wb_hit,
    output logic [N_DRAM-1:0][  L2_WB_W-1:0] lk_wb_idx,
    output logic [N_DRAM-1:0][  L2_WAYS-1:0] lk_held_ways,
    output logic [N_DRAM-1:0]                mshr_free,
    output logic [N_DRAM-1:0][L2_MSHR_W-1:0] mshr_free_idx,
    output logic [N_DRAM-1:0]                wb_free,
    output logic [N_DRAM-1:0][  L2_WB_W-1:0] wb_free_idx,

    // Victim data, fills, releases and errors, per bank
    input  logic [N_DRAM-1:0]                 wb_data_valid,
    input  logic [N_DRAM-1:0][   L2_WB_W-1:0] wb_data_idx,
    input  logic [N_DRAM-1:0][   LADDR_W-1:0] wb_data_laddr,
    input  logic [N_DRAM-1:0][LINE_BYTES-1:0] wb_data_strb,
    input  logic [N_DRAM-1:0][    LINE_W-1:0] wb_data_data,
    output logic [N_DRAM-1:0]                 fill_valid,
    output logic [N_DRAM-1:0][ L2_MSHR_W-1:0] fill_mshr,
    output logic [N_DRAM-1:0][   LADDR_W-1:0] fill_laddr,
    output logic [N_DRAM-1:0][  L2_WAY_W-1:0] fill_way,
    output logic [N_DRAM-1:0][  N_SECTOR-1:0] fill_sectors,
    output logic [N_DRAM-1:0][  N_SECTOR-1:0] fill_err,
    output logic [N_DRAM-1:0]                 fill_window,
    output logic [N_DRAM-1:0][  L2_GEN_W-1:0] fill_gen,
    output logic [N_DRAM-1:0][    LINE_W-1:0] fill_data,
    input  logic [N_DRAM-1:0]                 fill_ready,
    input  logic [N_DRAM-1:0]                 fill_done_valid,
    input  logic [N_DRAM-1:0][ L2_MSHR_W-1:0] fill_done_idx,
    output logic [N_DRAM-1:0]                 wb_release_valid,
    output logic [N_DRAM-1:0][   L2_WB_W-1:0] wb_release_idx,
    output logic [N_DRAM-1:0]                 err_valid,
    output logic [N_DRAM-1:0][           2:0] err_cause,
    output logic [N_DRAM-1:0][   PADDR_W-1:0] err_addr,

    // Host port, per bank
    output logic [N_DRAM-1:0]                 host_arvalid,
    input  logic [N_DRAM-1:0]                 host_arready,
    output logic [N_DRAM-1:0][ HOST_ID_W-1:0] host_arid,
    output logic [N_DRAM-1:0][AXI_ADDR_W-1:0] host_araddr,
    output logic [N_DRAM-1:0][           7:0] host_arlen,
    output logic [N_DRAM-1:0][           2:0] host_arsize,
    output logic [N_DRAM-1:0][           1:0] host_arburst,
    input  logic [N_DRAM-1:0]                 host_rvalid,
    output logic [N_DRAM-1:0]                 host_rready,
    input  logic [N_DRAM-1:0][ HOST_ID_W-1:0] host_rid,
    input  logic [N_DRAM-1:0][AXI_DATA_W-1:0] host_rdata,
    input  logic [N_DRAM-1:0][           1:0] host_rresp,
    input  logic [N_DRAM-1:0]                 host_rlast,
    output logic [N_DRAM-1:0][     N_GEN-1:0] gen_held,
    output logic [N_DRAM-1:0]                 window_busy,
    output logic [N_DRAM-1:0]                 bank_r_fire,

    // DRAM port
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [ DRAM_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [ DRAM_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [ DRAM_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [ DRAM_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp
);

  // With random initial values the simulator may see a clock edge at time zero,
  // before the test drives reset, so reset is held until the test starts.
  logic started = 1'b0;
  logic rst_dut_n;

  assign rst_dut_n = rst_n && started;

  // Banks 2 and 3, so that host IDs carry both bank bits
  localparam int unsigned FIRST_BANK = 2;

  localparam logic [1:0] RES_NONE = 2'd0;
  localparam logic [1:0] RES_ALLOC = 2'd1;
  localparam logic [1:0] RES_MERGE = 2'd2;
  localparam logic [1:0] RES_RETRY = 2'd3;

  logic    [N_DRAM-1:0] ar_valid;
  axi_ax_t [N_DRAM-1:0] ar;
  logic    [N_DRAM-1:0] ar_ready;
  logic    [N_DRAM-1:0] r_valid;
  logic    [N_DRAM-1:0] r_ready;
  logic    [N_DRAM-1:0] aw_valid;
  axi_ax_t [N_DRAM-1:0] aw;
  logic    [N_DRAM-1:0] aw_ready;
  logic    [N_DRAM-1:0] w_valid;
  axi_w_t  [N_DRAM-1:0] w;
  logic    [N_DRAM-1:0] w_ready;
  logic    [N_DRAM-1:0] b_valid;
  logic    [N_DRAM-1:0] b_ready;
  axi_r_t               port_r;
  axi_b_t               port_b;
  axi_ax_t              m_ar;
  axi_ax_t              m_aw;
  axi_w_t               m_w;
  axi_r_t               m_r;
  axi_b_t               m_b;

  assign bank_r_fire = r_valid & r_ready;

  for (genvar bank = 0; bank < N_DRAM; bank++) begin : g_bank
    l2_alloc_t   alloc;
    l2_wb_data_t wb_data;
    l2_fill_t    fill;
    err_evt_t    err;
    logic        alloc_valid;
    logic        merge_valid;
    axi_ax_t     host_ar;
    axi_r_t      host_r;

    // P2 stand-in: merge, allocate or retry against this cycle's lookup
    always_comb begin
      res_kind[bank] = RES_NONE;
      res_idx[bank]  = mshr_free_idx[bank];
      alloc_valid    = 1'b0;
      merge_valid    = 1'b0;
      if (cmd_valid[bank]) begin
        if (lk_mshr_hit[bank]) begin
          res_idx[bank] = lk_mshr_idx[bank];
          if ((cmd_sectors[bank] & ~lk_mshr_sectors[bank]) == '0) begin
            res_kind[bank] = RES_NONE;
          end else if (lk_merge_ok[bank]) begin
            res_kind[bank] = RES_MERGE;
            merge_valid    = 1'b1;
          end else begin
            res_kind[bank] = RES_RETRY;
          end
        end else if (lk_wb_hit[bank] || (!mshr_free[bank] && (cmd_sectors[bank] != '0))
                     || (cmd_wb[bank] && !wb_free[bank])) begin
          res_kind[bank] = RES_RETRY;
        end else begin
          res_kind[bank] = RES_ALLOC;
          alloc_valid    = 1'b1;
        end
      end
    end

    assign res_wb_idx[bank]   = wb_free_idx[bank];
    assign alloc.laddr        = cmd_laddr[bank];
    assign alloc.way          = cmd_way[bank];
    assign alloc.sectors      = cmd_sectors[bank];
    assign alloc.wb           = cmd_wb[bank];
    assign alloc.window       = cmd_window[bank];
    assign alloc.gen          = cmd_gen[bank];
    assign wb_data.idx        = wb_data_idx[bank];
    assign wb_data.laddr      = wb_data_laddr[bank];
    assign wb_data.strb       = wb_data_strb[bank];
    assign wb_data.data       = wb_data_data[bank];
    assign fill_mshr[bank]    = fill.mshr;
    assign fill_laddr[bank]   = fill.laddr;
    assign fill_way[bank]     = fill.way;
    assign fill_sectors[bank] = fill.sectors;
    assign fill_err[bank]     = fill.err;
    assign fill_window[bank]  = fill.window;
    assign fill_gen[bank]     = fill.gen;
    assign fill_data[bank]    = fill.data;
    assign err_cause[bank]    = err.cause;
    assign host_arid[bank]    = host_ar.id;
    assign host_araddr[bank]  = host_ar.addr;
    assign host_arlen[bank]   = host_ar.len;
    assign host_arsize[bank]  = host_ar.size;
    assign host_arburst[bank] = host_ar.burst;
    assign host_r.id          = host_rid[bank];
    assign host_r.data        = host_rdata[bank];
    assign host_r.resp        = host_rresp[bank];
    assign host_r.last        = host_rlast[bank];
    assign err_addr[bank]     = err.addr;

    rl_l2_mshr #(
        .BANK(FIRST_BANK + bank)
    ) u_mshr (
        .i_clk                 (clk),
        .i_rst_n               (rst_dut_n),
        .i_lookup_laddr        (cmd_laddr[bank]),
        .o_lookup_mshr_hit     (lk_mshr_hit[bank]),
        .o_lookup_mshr_idx     (lk_mshr_idx[bank]),
        .o_lookup_mshr_sectors (lk_mshr_sectors[bank]),
        .o_lookup_mshr_merge_ok(lk_merge_ok[bank]),
        .o_lookup_wb_hit       (lk_wb_hit[bank]),
        .o_lookup_wb_idx       (lk_wb_idx[bank]),
        .o_lookup_held_ways    (lk_held_ways[bank]),
        .o_mshr_free           (mshr_free[bank]),
        .o_mshr_free_idx       (mshr_free_idx[bank]),
        .o_wb_free             (wb_free[bank]),
        .o_wb_free_idx         (wb_free_idx[bank]),
        .i_alloc_valid         (alloc_valid),
        .i_alloc               (alloc),
        .i_merge_valid         (merge_valid),
        .i_merge_idx           (lk_mshr_idx[bank]),
        .i_merge_sectors       (cmd_sectors[bank]),
        .i_wb_data_valid       (wb_data_valid[bank]),
        .i_wb_data             (wb_data),
        .o_fill_valid          (fill_valid[bank]),
        .o_fill                (fill),
        .i_fill_ready          (fill_ready[bank]),
        .i_fill_done_valid     (fill_done_valid[bank]),
        .i_fill_done_idx       (fill_done_idx[bank]),
        .o_wb_release_valid    (wb_release_valid[bank]),
        .o_wb_release_idx      (wb_release_idx[bank]),
        .o_ar_valid            (ar_valid[bank]),
        .o_ar                  (ar[bank]),
        .i_ar_ready            (ar_ready[bank]),
        .i_r_valid             (r_valid[bank]),
        .i_r                   (port_r),
        .o_r_ready             (r_ready[bank]),
        .o_host_ar_valid       (host_arvalid[bank]),
        .o_host_ar             (host_ar),
        .i_host_ar_ready       (host_arready[bank]),
        .i_host_r_valid        (host_rvalid[bank]),
        .i_host_r              (host_r),
        .o_host_r_ready        (host_rready[bank]),
        .o_gen_held            (gen_held[bank]),
        .o_window_busy         (window_busy[bank]),
        .o_aw_valid            (aw_valid[bank]),
        .o_aw                  (aw[bank]),
        .i_aw_ready            (aw_ready[bank]),
        .o_w_valid             (w_valid[bank]),
        .o_w                   (w[bank]),
        .i_w_ready             (w_ready[bank]),
        .i_b_valid             (b_valid[bank]),
        .i_b                   (port_b),
        .o_b_ready             (b_ready[bank]),
        .o_err_valid           (err_valid[bank]),
        .o_err                 (err)
    );
  end

  rl_mem_mux u_mux (
      .i_clk       (clk),
      .i_rst_n     (rst_dut_n),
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
      .o_m_ar_valid(m_axi_arvalid),
      .o_m_ar      (m_ar),
      .i_m_ar_ready(m_axi_arready),
      .i_m_r_valid (m_axi_rvalid),
      .i_m_r       (m_r),
      .o_m_r_ready (m_axi_rready),
      .o_m_aw_valid(m_axi_awvalid),
      .o_m_aw      (m_aw),
      .i_m_aw_ready(m_axi_awready),
      .o_m_w_valid (m_axi_wvalid),
      .o_m_w       (m_w),
      .i_m_w_ready (m_axi_wready),
      .i_m_b_valid (m_axi_bvalid),
      .i_m_b       (m_b),
      .o_m_b_ready (m_axi_bready)
  );

  assign m_axi_arid    = m_ar.id[DRAM_ID_W-1:0];
  assign m_axi_araddr  = m_ar.addr;
  assign m_axi_arlen   = m_ar.len;
  assign m_axi_arsize  = m_ar.size;
  assign m_axi_arburst = m_ar.burst;
  assign m_axi_awid    = m_aw.id[DRAM_ID_W-1:0];
  assign m_axi_awaddr  = m_aw.addr;
  assign m_axi_awlen   = m_aw.len;
  assign m_axi_awsize  = m_aw.size;
  assign m_axi_awburst = m_aw.burst;
  assign m_axi_wdata   = m_w.data;
  assign m_axi_wstrb   = m_w.strb;
  assign m_axi_wlast   = m_w.last;
  assign m_r.id        = HOST_ID_W'(m_axi_rid);
  assign m_r.data      = m_axi_rdata;
  assign m_r.resp      = m_axi_rresp;
  assign m_r.last      = m_axi_rlast;
  assign m_b.id        = HOST_ID_W'(m_axi_bid);
  assign m_b.resp      = m_axi_bresp;

endmodule
