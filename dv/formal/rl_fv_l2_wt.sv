// Formal harness of rl_l2_wt: writes leave and acknowledgments come back in
// push order, one each. Every push carries a running number in the low bits
// of its line address and of its response's old value.
module rl_fv_l2_wt
  import rl_pkg::*;
#(
    localparam int unsigned SEQ_W = 4
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_push_valid,
    input l2_wt_req_t               i_push,
    input logic       [LADDR_W-1:0] i_lookup_laddr,
    input logic                     i_ack_take,
    input logic                     i_aw_ready,
    input logic                     i_w_ready,
    input logic                     i_b_valid,
    input axi_b_t                   i_b,
    // Error pattern of the B responses, fixed for the run
    input logic                     i_err_key
);

  logic       [L2_WT_CNT_W-1:0] free;
  logic                         lookup_hit;
  logic                         ack_valid;
  l2_wt_ack_t                   ack;
  logic                         busy;
  logic                         aw_valid;
  axi_ax_t                      aw;
  logic                         w_valid;
  axi_w_t                       w;
  logic                         b_ready;
  logic                         err_valid;
  err_evt_t                     err;

  rl_l2_wt #(
      .BANK(1)
  ) u_wt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (i_push_valid),
      .i_push        (i_push),
      .o_free        (free),
      .i_lookup_laddr(i_lookup_laddr),
      .o_lookup_hit  (lookup_hit),
      .o_ack_valid   (ack_valid),
      .o_ack         (ack),
      .i_ack_take    (i_ack_take),
      .o_busy        (busy),
      .o_aw_valid    (aw_valid),
      .o_aw          (aw),
      .i_aw_ready    (i_aw_ready),
      .o_w_valid     (w_valid),
      .o_w           (w),
      .i_w_ready     (i_w_ready),
      .i_b_valid     (i_b_valid),
      .i_b           (i_b),
      .o_b_ready     (b_ready),
      .o_err_valid   (err_valid),
      .o_err         (err)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  logic check;
  assign check = started && i_rst_n;

  // Running counts, modulo 16: pushes, AWs, W bursts, Bs and acknowledgments
  logic [SEQ_W-1:0] pushed_r;
  logic [SEQ_W-1:0] aw_r;
  logic [SEQ_W-1:0] wlast_r;
  logic [SEQ_W-1:0] b_r;
  logic [SEQ_W-1:0] taken_r;
  logic             err_key_r;
  logic             aw_fire;
  logic             wlast_fire;
  logic             b_fire;
  logic             b_err;

  assign aw_fire    = aw_valid && i_aw_ready;
  assign wlast_fire = w_valid && i_w_ready && w.last;
  assign b_fire     = i_b_valid && b_ready;
  assign b_err      = (i_b.resp != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    err_key_r <= i_err_key;
    if (!i_rst_n) begin
      pushed_r <= '0;
      aw_r     <= '0;
      wlast_r  <= '0;
      b_r      <= '0;
      taken_r  <= '0;
    end else begin
      pushed_r <= pushed_r + SEQ_W'(i_push_valid);
      aw_r     <= aw_r + SEQ_W'(aw_fire);
      wlast_r  <= wlast_r + SEQ_W'(wlast_fire);
      b_r      <= b_r + SEQ_W'(b_fire);
      taken_r  <= taken_r + SEQ_W'(i_ack_take);
    end
  end

  // Environment: pushes only with room, a B only for a burst whose last
  // beat has gone, acknowledgments taken only while offered
  always_comb begin
    if (started) begin
      assume (i_err_key == err_key_r);
    end
    if (check) begin
      assume (!i_push_valid || (free != '0));
      assume (!i_push_valid || (i_push.laddr[SEQ_W-1:0] == pushed_r));
      assume (!i_push_valid || (i_push.rsp.old[SEQ_W-1:0] == pushed_r));
      assume (!i_b_valid || (wlast_r != b_r));
      assume (!i_b_valid || (b_err == (b_r[0] ^ i_err_key)));
      assume (!i_ack_take || ack_valid);
    end
  end

  // Invariants on the unit's own state that make the properties inductive:
  // pointers follow the counts, and every occupied entry holds the running
  // number that its slot and the counts say
  localparam int unsigned PTR_W = $clog2(L2_WT);

  logic       [SEQ_W-1:0] rsp_held;
  logic       [SEQ_W-1:0] result_held;
  logic       [PTR_W-1:0] slot_offset [L2_WT];
  l2_wt_rsp_t             rsp_entry   [L2_WT];

  assign rsp_held    = pushed_r - taken_r;
  assign result_held = b_r - taken_r;

  always_comb begin
    for (int unsigned entry = 0; entry < L2_WT; entry++) begin
      slot_offset[entry] = PTR_W'(entry) - taken_r[PTR_W-1:0];
      rsp_entry[entry]   = u_wt.u_rsp_fifo.mem_r[entry];
    end
  end

  always_comb begin
    if (check) begin
      h_push_ptr : assert (u_wt.push_ptr_r == pushed_r);
      h_aw_reg : assert (!aw_valid || (aw.addr[LINE_OFF_W+:SEQ_W] == aw_r));
      h_aw_ptr : assert (u_wt.aw_ptr_r == aw_r + SEQ_W'(aw_valid));
      h_aw_loaded : assert (SEQ_W'(u_wt.aw_ptr_r - taken_r) <= rsp_held);
      h_w_due : assert (SEQ_W'(aw_r - wlast_r) == SEQ_W'(u_wt.w_due_r) + SEQ_W'(w_valid && w.last));
      h_lines :
      assert (SEQ_W'(u_wt.u_line_fifo.count_r)
                        == SEQ_W'(pushed_r - wlast_r - SEQ_W'(w_valid && w.last)));
      h_line_range :
      assert ((u_wt.u_line_fifo.count_r <= 2'd2)
                             && (32'(u_wt.w_due_r) <= 32'(u_wt.u_line_fifo.count_r)));
      h_beat :
      assert ((w_valid && !w.last) ? ((u_wt.beat_r != '0) && (u_wt.w_due_r != '0))
                                            : (u_wt.beat_r == '0));
      h_b_ptr : assert (u_wt.b_ptr_r == b_r[PTR_W-1:0]);
      h_rsp_count : assert (SEQ_W'(u_wt.u_rsp_fifo.count_r) == rsp_held);
      h_rsp_rd : assert (u_wt.u_rsp_fifo.rd_ptr_r == taken_r[PTR_W-1:0]);
      h_rsp_wr : assert (u_wt.u_rsp_fifo.wr_ptr_r == pushed_r[PTR_W-1:0]);
      h_result_count : assert (SEQ_W'(u_wt.u_result_fifo.count_r) == result_held);
      h_result_rd : assert (u_wt.u_result_fifo.rd_ptr_r == taken_r[PTR_W-1:0]);
      h_result_wr : assert (u_wt.u_result_fifo.wr_ptr_r == b_r[PTR_W-1:0]);
      h_b_behind : assert (SEQ_W'(b_r - taken_r) <= SEQ_W'(wlast_r - taken_r));
      h_w_behind : assert (SEQ_W'(wlast_r - taken_r) <= SEQ_W'(aw_r - taken_r));
      for (int unsigned entry = 0; entry < L2_WT; entry++) begin
        if (SEQ_W'(slot_offset[entry]) < rsp_held) begin
          assert (rsp_entry[entry].old[SEQ_W-1:0] == taken_r + SEQ_W'(slot_offset[entry]));
          assert (u_wt.laddr_r[entry][SEQ_W-1:0] == taken_r + SEQ_W'(slot_offset[entry]));
        end
        if (SEQ_W'(slot_offset[entry]) < result_held) begin
          assert (u_wt.u_result_fifo.mem_r[entry] == (slot_offset[entry][0] ^ taken_r[0] ^ i_err_key));
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (check) begin
      p_aw_order : assert (!aw_fire || (aw.addr[LINE_OFF_W+:SEQ_W] == aw_r));
      p_ack_order : assert (!ack_valid || (ack.rsp.old[SEQ_W-1:0] == taken_r));
      p_ack_err : assert (!ack_valid || (ack.err == (taken_r[0] ^ i_err_key)));
      p_ack_after_b : assert (ack_valid == (b_r != taken_r));
      p_held : assert (SEQ_W'(pushed_r - taken_r) <= SEQ_W'(L2_WT));
      p_aw_pushed : assert (SEQ_W'(aw_r - taken_r) <= SEQ_W'(pushed_r - taken_r));
    end
  end

  // Reachability: every entry in use, and an entry used a second time
  always_comb begin
    if (check) begin
      c_full : cover (SEQ_W'(pushed_r - taken_r) == SEQ_W'(L2_WT));
      c_wrap : cover (i_ack_take && (taken_r == SEQ_W'(L2_WT)));
    end
  end

endmodule
