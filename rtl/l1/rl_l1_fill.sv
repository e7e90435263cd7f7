// Crossbar response stage of an L1 tile. Each beat is registered first, then
// either leaves for the CU port (bypass loads, store and atomic
// acknowledgments) or is written into its MSHR's way. A fill for an MSHR that
// is still queued behind an older one on the same line is parked in a
// one-line holding buffer and written once the older entry retires. A last
// beat with an error completes every sector still pending, because a failed
// fetch can come back as a single error beat. Sectors completed with an error
// are never written, since an older entry of the line may have installed them.
module rl_l1_fill
  import rl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Crossbar responses
    input  logic  i_xrsp_valid,
    output logic  o_xrsp_ready,
    input  xrsp_t i_xrsp,

    // MSHR state
    // Only the assertions read the active MSHRs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [L1_MSHRS-1:0]               i_mshr_active,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [L1_MSHRS-1:0]               i_mshr_blocked,
    input logic [L1_MSHRS-1:0][L1_SET_W-1:0] i_mshr_set,
    input logic [L1_MSHRS-1:0][L1_WAY_W-1:0] i_mshr_way,
    input logic [L1_MSHRS-1:0][N_SECTOR-1:0] i_mshr_pending,
    input logic [L1_MSHRS-1:0][N_SECTOR-1:0] i_mshr_stale,

    // Beats for the CU port
    output logic    o_rsp_valid,
    output cu_rsp_t o_rsp,
    output logic    o_rsp_ack,
    output logic    o_rsp_epoch,
    input  logic    i_rsp_take,

    // Array write and the MSHR sectors it completes
    output logic                               o_wr_valid,
    output logic [L1_MSHR_W-1:0]               o_wr_mshr,
    output logic [ L1_SET_W-1:0]               o_wr_set,
    output logic [ L1_WAY_W-1:0]               o_wr_way,
    output logic [ N_SECTOR-1:0]               o_wr_sectors,
    output logic [ N_SECTOR-1:0]               o_wr_err,
    output logic [ N_SECTOR-1:0]               o_wr_written,
    output logic [ N_SECTOR-1:0]               o_wr_install,
    output logic [ N_SECTOR-1:0][SECTOR_W-1:0] o_wr_data
);

  // Response register
  logic                                x1_valid_r;
  // The destination of a response is not needed past the crossbar
  /* verilator lint_off UNUSEDSIGNAL */
  xrsp_t                               x1_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                x1_leave;
  logic                                x1_fill;
  logic  [L1_MSHR_W-1:0]               x1_idx;
  logic  [ N_SECTOR-1:0]               x1_half_mask;
  logic  [ N_SECTOR-1:0]               x1_sectors;
  logic  [ N_SECTOR-1:0]               x1_held;
  logic  [ N_SECTOR-1:0]               x1_span;
  logic                                x1_blocked;
  logic                                x1_direct;
  logic                                x1_park;

  // Holding buffer
  logic                                hold_valid_r;
  logic  [L1_MSHR_W-1:0]               hold_idx_r;
  logic  [ N_SECTOR-1:0]               hold_sectors_r;
  logic  [ N_SECTOR-1:0]               hold_err_r;
  logic  [ N_SECTOR-1:0][SECTOR_W-1:0] hold_data_r;
  logic                                hold_take;
  logic                                drain;

  // Beat classification
  always_comb begin
    x1_fill      = x1_valid_r && x1_r.id.fill;
    x1_idx       = x1_r.id.mshr;
    x1_half_mask = x1_r.half ? 4'b1100 : 4'b0011;
    x1_held      = (hold_valid_r && hold_idx_r == x1_idx) ? hold_sectors_r : '0;
    x1_span      = (x1_r.last && x1_r.err) ? '1 : x1_half_mask;
    x1_sectors   = i_mshr_pending[x1_idx] & x1_span & ~x1_held;
    x1_blocked   = i_mshr_blocked[x1_idx];
    hold_take    = !hold_valid_r || (hold_idx_r == x1_idx);
    x1_direct    = x1_fill && !x1_blocked;
    x1_park      = x1_fill && x1_blocked && hold_take;
    x1_leave     = x1_direct || x1_park || (x1_valid_r && !x1_r.id.fill && i_rsp_take);
  end

  assign o_xrsp_ready = i_rst_n && (!x1_valid_r || x1_leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_valid_r <= 1'b0;
    end else if (o_xrsp_ready) begin
      x1_valid_r <= i_xrsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_xrsp_valid && o_xrsp_ready) begin
      x1_r <= i_xrsp;
    end
  end

  assign o_rsp_valid = x1_valid_r && !x1_r.id.fill;
  assign o_rsp.warp = x1_r.id.warp;
  assign o_rsp.tag = x1_r.id.tag;
  assign o_rsp.half = x1_r.half;
  assign o_rsp.err = x1_r.err;
  assign o_rsp.last = x1_r.last;
  assign o_rsp.data = x1_r.data;
  assign o_rsp_ack = (x1_r.op == OP_STORE) || (x1_r.op == OP_ATOMIC);
  assign o_rsp_epoch = x1_r.id.epoch;

  // Holding buffer drains once its MSHR is at the head of its chain
  assign drain = hold_valid_r && !i_mshr_blocked[hold_idx_r] && !x1_direct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r   <= 1'b0;
      hold_sectors_r <= '0;
      hold_err_r     <= '0;
    end else if (x1_park) begin
      hold_valid_r   <= 1'b1;
      hold_sectors_r <= (hold_valid_r ? hold_sectors_r : '0) | x1_sectors;
      hold_err_r     <= (hold_valid_r ? hold_err_r : '0) | (x1_r.err ? x1_sectors : '0);
    end else if (drain) begin
      hold_valid_r   <= 1'b0;
      hold_sectors_r <= '0;
      hold_err_r     <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x1_park) begin
      hold_idx_r <= x1_idx;
      for (int unsigned sector = 0; sector < N_SECTOR; sector++) begin
        if (x1_sectors[sector]) begin
          hold_data_r[sector] <= x1_r.data[(sector%2)*SECTOR_W+:SECTOR_W];
        end
      end
    end
  end

  // Array write, a direct fill ahead of a drain
  always_comb begin
    o_wr_valid = x1_direct || drain;
    if (x1_direct) begin
      o_wr_mshr    = x1_idx;
      o_wr_sectors = x1_sectors;
      o_wr_err     = x1_r.err ? x1_sectors : '0;
      for (int unsigned sector = 0; sector < N_SECTOR; sector++) begin
        o_wr_data[sector] = x1_r.data[(sector%2)*SECTOR_W+:SECTOR_W];
      end
    end else begin
      o_wr_mshr    = hold_idx_r;
      o_wr_sectors = hold_sectors_r;
      o_wr_err     = hold_err_r;
      o_wr_data    = hold_data_r;
    end
    o_wr_set     = i_mshr_set[o_wr_mshr];
    o_wr_way     = i_mshr_way[o_wr_mshr];
    o_wr_written = o_wr_sectors & ~o_wr_err;
    o_wr_install = o_wr_written & ~i_mshr_stale[o_wr_mshr];
  end

`ifndef SYNTHESIS
  a_fill_for_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x1_fill |-> i_mshr_active[x1_idx] && x1_sectors != '0)
  else $error("rl_l1_fill: fill beat for an MSHR with nothing pending in that half");

  a_park_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_valid_r && x1_park |-> hold_idx_r == x1_idx)
  else $error("rl_l1_fill: holding buffer shared by two MSHRs");

  a_hold_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_valid_r |-> i_mshr_active[hold_idx_r] && hold_sectors_r != '0)
  else $error("rl_l1_fill: holding buffer for an idle MSHR");

  // The response register must never wait on a replay, which can wait on the
  // crossbar request queue
  a_one_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_mshr_blocked))
  else $error("rl_l1_fill: more than one blocked MSHR");

  a_fill_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x1_fill && !x1_leave |=> x1_leave)
  else $error("rl_l1_fill: fill beat stalled for more than one cycle");

  a_install_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> (o_wr_install & (i_mshr_stale[o_wr_mshr] | o_wr_err | ~o_wr_sectors)) == '0)
  else $error("rl_l1_fill: stale, failed or unwritten sector installed");

  a_failed_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> (o_wr_written & (x1_direct ? {N_SECTOR{x1_r.err}} : hold_err_r)) == '0)
  else $error("rl_l1_fill: data of a failed sector written into the array");

  a_xrsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_xrsp_valid && !o_xrsp_ready |=> i_xrsp_valid && $stable(
      i_xrsp
  ))
  else $error("rl_l1_fill: crossbar response changed while stalled");
`endif

endmodule
