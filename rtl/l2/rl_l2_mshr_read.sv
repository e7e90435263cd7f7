// L2 MSHR read side: the AR arbiters and registers of the DRAM and host
// ports, and the R beats on their way into fill storage. Each port picks one
// requesting MSHR a cycle round robin and sends one INCR burst for its waiting
// span, with the MSHR in the ID. R beats are taken one a cycle, a DRAM beat
// first, and each is steered to its MSHR by ID.
module rl_l2_mshr_read
  import rl_pkg::*;
  import rl_l2_mshr_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_live,
    input  mshr_line_t                  i_line         [L2_MSHRS],
    input  logic        [ N_SECTOR-1:0] i_pend_span    [L2_MSHRS],
    input  sector_idx_t                 i_beat_sector  [L2_MSHRS],
    input  logic        [ L2_MSHRS-1:0] i_ar_req,
    output logic                        o_ar_load,
    output logic        [ L2_MSHRS-1:0] o_ar_grant,
    output sector_idx_t                 o_ar_first,
    output sector_idx_t                 o_ar_last,
    input  logic        [ L2_MSHRS-1:0] i_host_ar_req,
    output logic                        o_host_ar_load,
    output logic        [ L2_MSHRS-1:0] o_host_ar_grant,
    output sector_idx_t                 o_host_ar_first,
    output sector_idx_t                 o_host_ar_last,
    output logic                        o_beat_valid,
    output logic        [ L2_MSHRS-1:0] o_beat_hit,
    output logic        [L2_MSHR_W-1:0] o_beat_idx,
    output sector_idx_t                 o_beat_sector,
    output logic        [ SECTOR_W-1:0] o_beat_data,
    output logic                        o_beat_last,
    output logic                        o_beat_err,
    output logic                        o_dram_err,
    output logic                        o_host_err,
    output logic        [  LADDR_W-1:0] o_err_laddr,
    output logic                        o_ar_valid,
    output axi_ax_t                     o_ar,
    input  logic                        i_ar_ready,
    input  logic                        i_r_valid,
    input  axi_r_t                      i_r,
    output logic                        o_r_ready,
    output logic                        o_host_ar_valid,
    output axi_ax_t                     o_host_ar,
    input  logic                        i_host_ar_ready,
    input  logic                        i_host_r_valid,
    input  axi_r_t                      i_host_r,
    output logic                        o_host_r_ready
);

  localparam int unsigned HOST_R_DEPTH = 2;
  localparam int unsigned HOST_R_CNT_W = $clog2(HOST_R_DEPTH + 1);

  function automatic sector_idx_t first_of(input logic [N_SECTOR-1:0] sectors);
    sector_idx_t first;
    first = '0;
    for (int sector = N_SECTOR - 1; sector >= 0; sector--) begin
      if (sectors[sector]) begin
        first = SECTOR_IDX_W'(sector);
      end
    end
    return first;
  endfunction

  function automatic sector_idx_t last_of(input logic [N_SECTOR-1:0] sectors);
    sector_idx_t last;
    last = '0;
    for (int unsigned sector = 0; sector < N_SECTOR; sector++) begin
      if (sectors[sector]) begin
        last = SECTOR_IDX_W'(sector);
      end
    end
    return last;
  endfunction

  logic    [   L2_MSHR_W-1:0] ar_idx;
  logic                       ar_any;
  logic    [    N_SECTOR-1:0] ar_span;
  logic    [     LADDR_W-1:0] ar_laddr;
  logic                       ar_valid_r;
  axi_ax_t                    ar_r;

  logic    [   L2_MSHR_W-1:0] host_ar_idx;
  logic                       host_ar_any;
  logic    [    N_SECTOR-1:0] host_ar_span;
  logic    [     LADDR_W-1:0] host_ar_laddr;
  logic                       host_ar_valid_r;
  axi_ax_t                    host_ar_r;

  logic                       host_r_push;
  logic                       host_r_pop;
  axi_r_t                     host_r_head;
  logic                       host_r_empty;
  logic                       host_r_full;
  // The queue count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [HOST_R_CNT_W-1:0] host_r_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       r_fire;
  axi_r_t                     beat;
  logic    [    L2_MSHRS-1:0] r_entry;

  // DRAM read address
  rl_arb_rr_age #(
      .N        (L2_MSHRS),
      .AGE_LIMIT(L2_MSHRS)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ar_req),
      .i_advance  (o_ar_load),
      .o_grant    (o_ar_grant),
      .o_grant_idx(ar_idx),
      .o_valid    (ar_any)
  );

  assign o_ar_load  = ar_any && (!ar_valid_r || i_ar_ready);
  assign ar_span    = i_pend_span[ar_idx];
  assign o_ar_first = first_of(ar_span);
  assign o_ar_last  = last_of(ar_span);

  // The granted line goes through an AND-OR over the one-hot grants. An
  // indexed read of the line inside the address concatenation left Yosys with
  // an undriven wire.
  always_comb begin
    ar_laddr      = '0;
    host_ar_laddr = '0;
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      if (o_ar_grant[entry]) begin
        ar_laddr |= i_line[entry].laddr;
      end
      if (o_host_ar_grant[entry]) begin
        host_ar_laddr |= i_line[entry].laddr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (o_ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ar_load) begin
      ar_r.id    <= HOST_ID_W'({BANK[0], (DRAM_ID_W - 1)'(ar_idx)});
      ar_r.addr  <= {ar_laddr, o_ar_first, $clog2(SECTOR_BYTES)'(0)};
      ar_r.len   <= 8'(o_ar_last - o_ar_first);
      ar_r.size  <= AXI_SIZE_32B;
      ar_r.burst <= AXI_BURST_INCR;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar       = ar_r;

  // Host read address
  rl_arb_rr_age #(
      .N        (L2_MSHRS),
      .AGE_LIMIT(L2_MSHRS)
  ) u_host_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_host_ar_req),
      .i_advance  (o_host_ar_load),
      .o_grant    (o_host_ar_grant),
      .o_grant_idx(host_ar_idx),
      .o_valid    (host_ar_any)
  );

  assign o_host_ar_load  = host_ar_any && (!host_ar_valid_r || i_host_ar_ready);
  assign host_ar_span    = i_pend_span[host_ar_idx];
  assign o_host_ar_first = first_of(host_ar_span);
  assign o_host_ar_last  = last_of(host_ar_span);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_ar_valid_r <= 1'b0;
    end else if (o_host_ar_load) begin
      host_ar_valid_r <= 1'b1;
    end else if (i_host_ar_ready) begin
      host_ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_host_ar_load) begin
      host_ar_r.id    <= {BANK_W'(BANK), (HOST_ID_W - BANK_W)'(host_ar_idx)};
      host_ar_r.addr  <= {host_ar_laddr, o_host_ar_first, $clog2(SECTOR_BYTES)'(0)};
      host_ar_r.len   <= 8'(o_host_ar_last - o_host_ar_first);
      host_ar_r.size  <= AXI_SIZE_32B;
      host_ar_r.burst <= AXI_BURST_INCR;
    end
  end

  assign o_host_ar_valid = host_ar_valid_r;
  assign o_host_ar       = host_ar_r;

  // Host read data waits in a small queue, because fill storage has one
  // write port and a DRAM beat takes it first. Host RREADY is low only when
  // the queue is full.
  assign o_host_r_ready  = i_live && !host_r_full;
  assign host_r_push     = i_host_r_valid && o_host_r_ready;
  assign host_r_pop      = !host_r_empty && !r_fire;

  rl_fifo #(
      .WIDTH($bits(axi_r_t)),
      .DEPTH(HOST_R_DEPTH)
  ) u_host_r_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (host_r_push),
      .i_data (i_host_r),
      .i_pop  (host_r_pop),
      .o_data (host_r_head),
      .o_empty(host_r_empty),
      .o_full (host_r_full),
      .o_count(host_r_count)
  );

  // Read data into fill storage, one beat a cycle
  assign o_r_ready    = i_live;
  assign r_fire       = i_r_valid && o_r_ready;
  assign o_beat_valid = r_fire || host_r_pop;
  assign beat         = r_fire ? i_r : host_r_head;
  assign o_beat_idx   = beat.id[L2_MSHR_W-1:0];
  assign o_beat_data  = beat.data;
  assign o_beat_last  = beat.last;
  assign o_beat_err   = (beat.resp != AXI_RESP_OKAY);

  // The beat's MSHR is decoded once, and its sector and line come through an
  // AND-OR over the one-hot entry. Each entry then updates from its own
  // state, so the selected sector only reaches the fill storage.
  always_comb begin
    o_beat_sector = '0;
    o_err_laddr   = '0;
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      r_entry[entry]    = (o_beat_idx == L2_MSHR_W'(entry));
      o_beat_hit[entry] = o_beat_valid && r_entry[entry];
      if (r_entry[entry]) begin
        o_beat_sector |= i_beat_sector[entry];
        o_err_laddr |= i_line[entry].laddr;
      end
    end
  end

  assign o_dram_err = r_fire && o_beat_err;
  assign o_host_err = host_r_pop && o_beat_err;

`ifndef SYNTHESIS
  rl_axi_check #(
      .WIDTH($bits(axi_ax_t))
  ) u_ar_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_ar_valid),
      .i_ready  (i_ar_ready),
      .i_payload(o_ar)
  );

  rl_axi_check #(
      .WIDTH($bits(axi_ax_t))
  ) u_host_ar_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_host_ar_valid),
      .i_ready  (i_host_ar_ready),
      .i_payload(o_host_ar)
  );

  a_ar_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid |-> (32'(o_ar.addr[LINE_OFF_W-1:$clog2(
      SECTOR_BYTES
  )]) + 32'(o_ar.len) < N_SECTOR))
  else $error("rl_l2_mshr_read: read burst crosses its line");

  a_host_ar_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_ar_valid |-> (32'(o_host_ar.addr[LINE_OFF_W-1:$clog2(
      SECTOR_BYTES
  )]) + 32'(o_host_ar.len) < N_SECTOR))
  else $error("rl_l2_mshr_read: host read burst crosses its line");

  a_ar_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ar_load |-> !i_line[ar_idx].window) and (o_host_ar_load |-> i_line[host_ar_idx].window))
  else $error("rl_l2_mshr_read: fetch sent to the wrong port");

  // Whether the ID has a burst open is checked in the entry table
  a_r_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> (i_r.id[DRAM_ID_W-1] == BANK[0]) && !i_line[i_r.id[L2_MSHR_W-1:0]].window)
  else $error("rl_l2_mshr_read: DRAM R beat for another bank or a window MSHR");

  a_host_r_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_host_r_valid |-> (i_host_r.id[HOST_ID_W-1-:BANK_W] == BANK_W'(BANK))
                       && i_line[i_host_r.id[L2_MSHR_W-1:0]].window)
  else $error("rl_l2_mshr_read: host R beat for another bank or a DRAM MSHR");
`endif

endmodule
