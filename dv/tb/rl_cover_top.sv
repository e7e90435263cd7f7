// Cover points across units, bound into rl_top
module rl_cover_top
  import rl_pkg::*;
(
    // Only some fields of the structures are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_clk,
    input logic i_rst_n,

    // CU request ports
    input logic [N_CU-1:0]             i_cu_req_valid,
    input logic [N_CU-1:0]             i_cu_req_ready,
    input logic [N_CU-1:0][WARP_W-1:0] i_cu_req_warp,
    input logic [N_CU-1:0][       2:0] i_cu_req_op,

    // Parked store-releases of each tile's scope engine
    input logic [N_CU-1:0][N_WARP-1:0]      i_parked,
    input logic [N_CU-1:0][N_WARP-1:0]      i_park_epoch,
    input logic [N_CU-1:0][N_WARP-1:0][1:0] i_count_zero,

    // Crossbar source queues of each bank
    input logic  [N_CU-1:0] i_queue_full[N_BANK],
    input xreq_t            i_head_bank0[N_CU],
    input xreq_t            i_head_bank1[N_CU],
    input xreq_t            i_head_bank2[N_CU],
    input xreq_t            i_head_bank3[N_CU],

    // Host window and generation
    input logic              i_window_hold,
    input logic [N_BANK-1:0] i_window_busy,
    input logic              i_advance_wait,

    // Host write responses
    input logic       i_host_b_valid,
    input logic       i_host_b_ready,
    input logic [1:0] i_host_b_resp

    /* verilator lint_on UNUSEDSIGNAL */
);

  xreq_t head[N_BANK][N_CU];

  // The bind below lists the tiles and banks one by one
  if ((N_CU != 4) || (N_BANK != 4)) begin : g_size_check
    $error("rl_cover_top: the bind lists four tiles and four banks");
  end

  always_comb begin
    head[0] = i_head_bank0;
    head[1] = i_head_bank1;
    head[2] = i_head_bank2;
    head[3] = i_head_bank3;
  end

  default clocking @(posedge i_clk);
  endclocking

  // A store-release of warp w waits in tile c for older stores, one of which
  // is at the head of the full queue from c to bank b, while a younger store
  // of w is accepted at the CU port
  for (genvar cu = 0; cu < N_CU; cu++) begin : g_cu
    logic [WARP_W-1:0] warp;
    logic              epoch;
    logic              store_in;
    logic              release_waits;

    assign warp          = i_cu_req_warp[cu];
    assign epoch         = i_park_epoch[cu][warp];
    assign store_in      = i_cu_req_valid[cu] && i_cu_req_ready[cu] && (i_cu_req_op[cu] == OP_STORE);
    assign release_waits = i_parked[cu][warp] && !i_count_zero[cu][warp][epoch];

    for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank
      c_release_behind_full_queue :
      cover property (disable iff (!i_rst_n)
        store_in && release_waits && i_queue_full[bank][cu]
        && (head[bank][cu].hdr.op == OP_STORE) && (head[bank][cu].hdr.id.warp == warp)
        && (head[bank][cu].hdr.id.epoch == epoch));
    end
  end

  // A WIN_CTRL write waits while window traffic is still in a bank
  c_window_change_under_traffic :
  cover property (disable iff (!i_rst_n) i_window_hold && (i_window_busy != '0));

  // A system acquire's advance waits for the next value to be swept
  c_gen_advance_waits :
  cover property (disable iff (!i_rst_n) i_advance_wait);

  c_host_write_error :
  cover property (disable iff (!i_rst_n) i_host_b_valid && i_host_b_ready && i_host_b_resp[1]);

endmodule

bind rl_top rl_cover_top u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cu_req_valid(i_cu_req_valid),
    .i_cu_req_ready(o_cu_req_ready),
    .i_cu_req_warp (i_cu_req_warp),
    .i_cu_req_op   (i_cu_req_op),
    .i_parked      ({
      g_tile[3].u_l1.u_scope.parked,
      g_tile[2].u_l1.u_scope.parked,
      g_tile[1].u_l1.u_scope.parked,
      g_tile[0].u_l1.u_scope.parked
    }),
    .i_park_epoch  ({
      g_tile[3].u_l1.u_scope.park_epoch_r,
      g_tile[2].u_l1.u_scope.park_epoch_r,
      g_tile[1].u_l1.u_scope.park_epoch_r,
      g_tile[0].u_l1.u_scope.park_epoch_r
    }),
    .i_count_zero  ({
      g_tile[3].u_l1.u_scope.count_zero,
      g_tile[2].u_l1.u_scope.count_zero,
      g_tile[1].u_l1.u_scope.count_zero,
      g_tile[0].u_l1.u_scope.count_zero
    }),
    .i_queue_full  ('{
      u_xbar.g_req_bank[0].u_req_bank.queue_full,
      u_xbar.g_req_bank[1].u_req_bank.queue_full,
      u_xbar.g_req_bank[2].u_req_bank.queue_full,
      u_xbar.g_req_bank[3].u_req_bank.queue_full
    }),
    .i_head_bank0  (u_xbar.g_req_bank[0].u_req_bank.queue_head),
    .i_head_bank1  (u_xbar.g_req_bank[1].u_req_bank.queue_head),
    .i_head_bank2  (u_xbar.g_req_bank[2].u_req_bank.queue_head),
    .i_head_bank3  (u_xbar.g_req_bank[3].u_req_bank.queue_head),
    .i_window_hold (u_sys.i_window_hold),
    .i_window_busy (u_sys.i_window_busy),
    .i_advance_wait(u_sys.u_gen.o_advance_wait),
    .i_host_b_valid(i_host_bvalid),
    .i_host_b_ready(o_host_bready),
    .i_host_b_resp (i_host_bresp)
);
