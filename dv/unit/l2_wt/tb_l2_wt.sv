// One write-through unit with its structures flattened for the testbench.
module tb_l2_wt
  import rl_pkg::*;
#(
    parameter int unsigned BANK = 2
) (
    input logic clk,
    input logic rst_n,

    // Pipeline side
    input  logic                          push_valid,
    input  logic [           LADDR_W-1:0] push_laddr,
    input  logic [        LINE_BYTES-1:0] push_strb,
    input  logic [            LINE_W-1:0] push_data,
    input  logic [$bits(l2_wt_rsp_t)-1:0] push_rsp,
    output logic [       L2_WT_CNT_W-1:0] free,
    input  logic [           LADDR_W-1:0] lookup_laddr,
    output logic                          lookup_hit,
    output logic                          ack_valid,
    output logic [$bits(l2_wt_rsp_t)-1:0] ack_rsp,
    output logic                          ack_err,
    input  logic                          ack_take,
    output logic                          busy,
    output logic                          err_valid,
    output logic [                   2:0] err_cause,
    output logic [           PADDR_W-1:0] err_addr,

    // Host write channels
    output logic                  awvalid,
    input  logic                  awready,
    output logic [ HOST_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  wvalid,
    input  logic                  wready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic                  wlast,
    input  logic                  bvalid,
    output logic                  bready,
    input  logic [ HOST_ID_W-1:0] bid,
    input  logic [           1:0] bresp
);

  // With random initial values the simulator may see a clock edge at time zero,
  // before the test drives reset, so reset is held until the test starts.
  logic started = 1'b0;
  logic rst_dut_n;

  assign rst_dut_n = rst_n && started;

  l2_wt_req_t push;
  l2_wt_ack_t ack;
  axi_ax_t    aw;
  axi_w_t     w;
  axi_b_t     b;
  err_evt_t   err;

  assign push.laddr = push_laddr;
  assign push.strb  = push_strb;
  assign push.data  = push_data;
  assign push.rsp   = push_rsp;
  assign ack_rsp    = ack.rsp;
  assign ack_err    = ack.err;
  assign awid       = aw.id;
  assign awaddr     = aw.addr;
  assign awlen      = aw.len;
  assign awsize     = aw.size;
  assign awburst    = aw.burst;
  assign wdata      = w.data;
  assign wstrb      = w.strb;
  assign wlast      = w.last;
  assign b.id       = bid;
  assign b.resp     = bresp;
  assign err_cause  = err.cause;
  assign err_addr   = err.addr;

  rl_l2_wt #(
      .BANK(BANK)
  ) u_wt (
      .i_clk         (clk),
      .i_rst_n       (rst_dut_n),
      .i_push_valid  (push_valid),
      .i_push        (push),
      .o_free        (free),
      .i_lookup_laddr(lookup_laddr),
      .o_lookup_hit  (lookup_hit),
      .o_ack_valid   (ack_valid),
      .o_ack         (ack),
      .i_ack_take    (ack_take),
      .o_busy        (busy),
      .o_aw_valid    (awvalid),
      .o_aw          (aw),
      .i_aw_ready    (awready),
      .o_w_valid     (wvalid),
      .o_w           (w),
      .i_w_ready     (wready),
      .i_b_valid     (bvalid),
      .i_b           (b),
      .o_b_ready     (bready),
      .o_err_valid   (err_valid),
      .o_err         (err)
  );

endmodule
