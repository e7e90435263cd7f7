// Cover points of an L1 tile, bound into every rl_l1
module rl_cover_tile
  import rl_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(L1_MERGE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Scope engine
    input logic              i_acq_clear,
    input logic [N_WARP-1:0] i_acq_wait,

    // MSHR file
    input logic [L1_MSHRS-1:0]               i_active,
    input logic [L1_MSHRS-1:0]               i_match,
    input logic [L1_MSHRS-1:0][N_SECTOR-1:0] i_pending,
    input logic [L1_MSHRS-1:0][N_SECTOR-1:0] i_stale,
    input logic [L1_MSHRS-1:0][ COUNT_W-1:0] i_count,
    input logic                              i_inval,
    input logic [  WARP_W-1:0]               i_warp,
    input logic [N_SECTOR-1:0]               i_sectors,
    input logic                              i_fill,
    input logic [N_SECTOR-1:0]               i_fill_err
);

  logic [L1_MSHRS-1:0] in_flight;
  logic [L1_MSHRS-1:0] hit_in_flight;
  logic [L1_MSHRS-1:0] merges_full;

  always_comb begin
    for (int unsigned k = 0; k < L1_MSHRS; k++) begin
      in_flight[k]     = i_active[k] && ((i_pending[k] & ~i_stale[k]) != '0);
      hit_in_flight[k] = i_match[k] && ((i_pending[k] & ~i_stale[k] & i_sectors) != '0);
      merges_full[k]   = i_active[k] && (i_count[k] == COUNT_W'(L1_MERGE));
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  // An acquire's L1 clear while a fetch of old data is still on its way
  c_acquire_clear_meets_fill :
  cover property (disable iff (!i_rst_n) i_acq_clear && (in_flight != '0));

  // A load-acquire passes P1 and invalidates a sector that an MSHR still fetches
  c_acquire_load_meets_fill :
  cover property (disable iff (!i_rst_n) i_inval && i_acq_wait[i_warp] && (hit_in_flight != '0));

  c_mshr_full_merges_full :
  cover property (disable iff (!i_rst_n) (&i_active) && (merges_full != '0));

  // Reset is sampled with the MSHR state of the cycle before it clears
  c_reset_mshr_full :
  cover property (!i_rst_n && (&i_active) && (merges_full != '0));

  c_l1_fill_error :
  cover property (disable iff (!i_rst_n) i_fill && (i_fill_err != '0));

endmodule

// The MSHR file sits in the L1 pipeline (u_core.u_mshr), so these paths
// follow any change of the pipeline's instance tree.
bind rl_l1 rl_cover_tile u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_acq_clear((u_scope.fence_rsp_valid_r && u_scope.fence_flash_r) || u_scope.sys_done
                 || (u_scope.beat_done && !u_scope.beat_sys)),
    .i_acq_wait (u_scope.acq_valid_r),
    .i_active   (u_core.u_mshr.o_active),
    .i_match    (u_core.u_mshr.match),
    .i_pending  (u_core.u_mshr.o_pending),
    .i_stale    (u_core.u_mshr.o_stale),
    .i_count    (u_core.u_mshr.count_r),
    .i_inval    (u_core.u_mshr.i_inval),
    .i_warp     (u_core.u_mshr.i_warp),
    .i_sectors  (u_core.u_mshr.i_sectors),
    .i_fill     (u_core.u_mshr.i_fill),
    .i_fill_err (u_core.u_mshr.i_fill_err)
);
