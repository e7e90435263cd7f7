// L2 bank miss handling: 32 MSHRs, their fill storage and the write-back
// buffer. The entry table holds the MSHRs, the read side sends their bursts
// to DRAM or, for window lines, to the host port and steers the R beats, and
// fill storage collects the beats and offers each finished line to the
// pipeline as one fill. An allocation with no sectors only reserves a
// write-back entry, for a store that takes a dirty victim without fetching.
module rl_l2_mshr
  import rl_pkg::*;
  import rl_l2_mshr_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic        [  LADDR_W-1:0] i_lookup_laddr,
    output logic                        o_lookup_mshr_hit,
    output logic        [L2_MSHR_W-1:0] o_lookup_mshr_idx,
    output logic        [ N_SECTOR-1:0] o_lookup_mshr_sectors,
    output logic                        o_lookup_mshr_merge_ok,
    output logic                        o_lookup_wb_hit,
    output logic        [  L2_WB_W-1:0] o_lookup_wb_idx,
    output logic        [  L2_WAYS-1:0] o_lookup_held_ways,
    output logic                        o_mshr_free,
    output logic        [L2_MSHR_W-1:0] o_mshr_free_idx,
    output logic                        o_wb_free,
    output logic        [  L2_WB_W-1:0] o_wb_free_idx,
    input  logic                        i_alloc_valid,
    input  l2_alloc_t                   i_alloc,
    input  logic                        i_merge_valid,
    input  logic        [L2_MSHR_W-1:0] i_merge_idx,
    input  logic        [ N_SECTOR-1:0] i_merge_sectors,
    input  logic                        i_wb_data_valid,
    input  l2_wb_data_t                 i_wb_data,
    output logic                        o_fill_valid,
    output l2_fill_t                    o_fill,
    input  logic                        i_fill_ready,
    input  logic                        i_fill_done_valid,
    input  logic        [L2_MSHR_W-1:0] i_fill_done_idx,
    output logic                        o_wb_release_valid,
    output logic        [  L2_WB_W-1:0] o_wb_release_idx,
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
    output logic                        o_host_r_ready,
    output logic        [    N_GEN-1:0] o_gen_held,
    output logic                        o_window_busy,
    output logic                        o_aw_valid,
    output axi_ax_t                     o_aw,
    input  logic                        i_aw_ready,
    output logic                        o_w_valid,
    output axi_w_t                      o_w,
    input  logic                        i_w_ready,
    input  logic                        i_b_valid,
    input  axi_b_t                      i_b,
    output logic                        o_b_ready,
    output logic                        o_err_valid,
    output err_evt_t                    o_err
);


  mshr_line_t                  line            [L2_MSHRS];
  logic        [ N_SECTOR-1:0] sectors         [L2_MSHRS];
  logic        [ N_SECTOR-1:0] err             [L2_MSHRS];
  logic        [ N_SECTOR-1:0] pend_span       [L2_MSHRS];
  sector_idx_t                 beat_sectors    [L2_MSHRS];

  logic                        live_r;

  logic        [ L2_MSHRS-1:0] ar_req;
  logic                        ar_load;
  logic        [ L2_MSHRS-1:0] ar_grant;
  sector_idx_t                 ar_first;
  sector_idx_t                 ar_last;
  logic        [ L2_MSHRS-1:0] host_ar_req;
  logic                        host_ar_load;
  logic        [ L2_MSHRS-1:0] host_ar_grant;
  sector_idx_t                 host_ar_first;
  sector_idx_t                 host_ar_last;

  logic                        beat_valid;
  logic        [ L2_MSHRS-1:0] beat_hit;
  logic        [L2_MSHR_W-1:0] beat_idx;
  sector_idx_t                 beat_sector;
  logic        [ SECTOR_W-1:0] beat_data;
  logic                        beat_last;
  logic                        beat_err;

  logic        [ L2_MSHRS-1:0] fill_req;
  logic                        fill_go;
  logic        [ L2_MSHRS-1:0] fill_grant;
  logic                        fill_abort;
  logic        [L2_MSHR_W-1:0] fill_abort_idx;
  logic                        fill_accept;
  logic        [L2_MSHR_W-1:0] fill_accept_idx;

  logic                        wb_err_valid;
  logic        [  LADDR_W-1:0] wb_err_laddr;
  logic        [  LADDR_W-1:0] r_laddr;
  logic                        rd_err_pend_r;
  logic        [  PADDR_W-1:0] rd_err_addr_r;
  logic                        host_err_pend_r;
  logic        [  PADDR_W-1:0] host_err_addr_r;
  logic                        wb_err_pend_r;
  logic        [  PADDR_W-1:0] wb_err_addr_r;
  logic                        rd_err_new;
  logic                        host_err_new;
  logic                        rd_err_sent;
  logic                        host_err_sent;
  logic                        wb_err_sent;

  // Ready outputs stay low through reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Entry table
  rl_l2_mshr_table u_table (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_live            (live_r),
      .i_lookup_laddr    (i_lookup_laddr),
      .o_lookup_hit      (o_lookup_mshr_hit),
      .o_lookup_idx      (o_lookup_mshr_idx),
      .o_lookup_sectors  (o_lookup_mshr_sectors),
      .o_lookup_merge_ok (o_lookup_mshr_merge_ok),
      .o_lookup_held_ways(o_lookup_held_ways),
      .o_free            (o_mshr_free),
      .o_free_idx        (o_mshr_free_idx),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc           (i_alloc),
      .i_merge_valid     (i_merge_valid),
      .i_merge_idx       (i_merge_idx),
      .i_merge_sectors   (i_merge_sectors),
      .i_fill_done_valid (i_fill_done_valid),
      .i_fill_done_idx   (i_fill_done_idx),
      .o_gen_held        (o_gen_held),
      .o_window_busy     (o_window_busy),
      .o_line            (line),
      .o_sectors         (sectors),
      .o_err             (err),
      .o_pend_span       (pend_span),
      .o_beat_sector     (beat_sectors),
      .o_ar_req          (ar_req),
      .o_host_ar_req     (host_ar_req),
      .i_ar_load         (ar_load),
      .i_ar_grant        (ar_grant),
      .i_ar_first        (ar_first),
      .i_ar_last         (ar_last),
      .i_host_ar_load    (host_ar_load),
      .i_host_ar_grant   (host_ar_grant),
      .i_host_ar_first   (host_ar_first),
      .i_host_ar_last    (host_ar_last),
      .i_beat_hit        (beat_hit),
      .i_beat_last       (beat_last),
      .i_beat_err        (beat_err),
      .o_fill_req        (fill_req),
      .i_fill_go         (fill_go),
      .i_fill_grant      (fill_grant),
      .i_fill_abort      (fill_abort),
      .i_fill_abort_idx  (fill_abort_idx),
      .i_fill_accept     (fill_accept),
      .i_fill_accept_idx (fill_accept_idx)
  );

  // Read address and data, DRAM and host ports
  rl_l2_mshr_read #(
      .BANK(BANK)
  ) u_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_live         (live_r),
      .i_line         (line),
      .i_pend_span    (pend_span),
      .i_beat_sector  (beat_sectors),
      .i_ar_req       (ar_req),
      .o_ar_load      (ar_load),
      .o_ar_grant     (ar_grant),
      .o_ar_first     (ar_first),
      .o_ar_last      (ar_last),
      .i_host_ar_req  (host_ar_req),
      .o_host_ar_load (host_ar_load),
      .o_host_ar_grant(host_ar_grant),
      .o_host_ar_first(host_ar_first),
      .o_host_ar_last (host_ar_last),
      .o_beat_valid   (beat_valid),
      .o_beat_hit     (beat_hit),
      .o_beat_idx     (beat_idx),
      .o_beat_sector  (beat_sector),
      .o_beat_data    (beat_data),
      .o_beat_last    (beat_last),
      .o_beat_err     (beat_err),
      .o_dram_err     (rd_err_new),
      .o_host_err     (host_err_new),
      .o_err_laddr    (r_laddr),
      .o_ar_valid     (o_ar_valid),
      .o_ar           (o_ar),
      .i_ar_ready     (i_ar_ready),
      .i_r_valid      (i_r_valid),
      .i_r            (i_r),
      .o_r_ready      (o_r_ready),
      .o_host_ar_valid(o_host_ar_valid),
      .o_host_ar      (o_host_ar),
      .i_host_ar_ready(i_host_ar_ready),
      .i_host_r_valid (i_host_r_valid),
      .i_host_r       (i_host_r),
      .o_host_r_ready (o_host_r_ready)
  );

  // Fill storage and read-out
  rl_l2_mshr_fill u_fill (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (beat_valid),
      .i_beat_idx   (beat_idx),
      .i_beat_sector(beat_sector),
      .i_beat_data  (beat_data),
      .i_line       (line),
      .i_sectors    (sectors),
      .i_err        (err),
      .i_req        (fill_req),
      .i_merge_valid(i_merge_valid),
      .i_merge_idx  (i_merge_idx),
      .o_go         (fill_go),
      .o_grant      (fill_grant),
      .o_abort      (fill_abort),
      .o_abort_idx  (fill_abort_idx),
      .o_accept     (fill_accept),
      .o_accept_idx (fill_accept_idx),
      .o_fill_valid (o_fill_valid),
      .o_fill       (o_fill),
      .i_fill_ready (i_fill_ready)
  );

  // Write-back buffer
  rl_l2_wb #(
      .BANK(BANK)
  ) u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_live         (live_r),
      .i_lookup_laddr (i_lookup_laddr),
      .o_lookup_hit   (o_lookup_wb_hit),
      .o_lookup_idx   (o_lookup_wb_idx),
      .o_free         (o_wb_free),
      .o_free_idx     (o_wb_free_idx),
      .i_reserve      (i_alloc_valid && i_alloc.wb),
      .i_data_valid   (i_wb_data_valid),
      .i_data         (i_wb_data),
      .o_release_valid(o_wb_release_valid),
      .o_release_idx  (o_wb_release_idx),
      .o_aw_valid     (o_aw_valid),
      .o_aw           (o_aw),
      .i_aw_ready     (i_aw_ready),
      .o_w_valid      (o_w_valid),
      .o_w            (o_w),
      .i_w_ready      (i_w_ready),
      .i_b_valid      (i_b_valid),
      .i_b            (i_b),
      .o_b_ready      (o_b_ready),
      .o_err_valid    (wb_err_valid),
      .o_err_laddr    (wb_err_laddr)
  );

  // Error events, DRAM reads first, then host reads, then write-backs. While
  // one of a cause waits, later events of the same cause are dropped, because
  // status keeps only the first address and the cause bit is already on its
  // way.
  assign rd_err_sent   = rd_err_pend_r;
  assign host_err_sent = host_err_pend_r && !rd_err_pend_r;
  assign wb_err_sent   = wb_err_pend_r && !rd_err_pend_r && !host_err_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_err_pend_r   <= 1'b0;
      host_err_pend_r <= 1'b0;
      wb_err_pend_r   <= 1'b0;
    end else begin
      if (rd_err_new) begin
        rd_err_pend_r <= 1'b1;
      end else if (rd_err_sent) begin
        rd_err_pend_r <= 1'b0;
      end
      if (host_err_new) begin
        host_err_pend_r <= 1'b1;
      end else if (host_err_sent) begin
        host_err_pend_r <= 1'b0;
      end
      if (wb_err_valid) begin
        wb_err_pend_r <= 1'b1;
      end else if (wb_err_sent) begin
        wb_err_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_err_new && (!rd_err_pend_r || rd_err_sent)) begin
      rd_err_addr_r <= {r_laddr, LINE_OFF_W'(0)};
    end
    if (host_err_new && (!host_err_pend_r || host_err_sent)) begin
      host_err_addr_r <= {r_laddr, LINE_OFF_W'(0)};
    end
    if (wb_err_valid && (!wb_err_pend_r || wb_err_sent)) begin
      wb_err_addr_r <= {wb_err_laddr, LINE_OFF_W'(0)};
    end
  end

  assign o_err_valid = rd_err_pend_r || host_err_pend_r || wb_err_pend_r;

  always_comb begin
    if (rd_err_pend_r) begin
      o_err.cause = ERR_DRAM_READ;
      o_err.addr  = rd_err_addr_r;
    end else if (host_err_pend_r) begin
      o_err.cause = ERR_HOST_READ;
      o_err.addr  = host_err_addr_r;
    end else begin
      o_err.cause = ERR_DRAM_WB;
      o_err.addr  = wb_err_addr_r;
    end
  end

`ifndef SYNTHESIS
  a_alloc_wb_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc_valid && i_alloc.wb) |-> o_wb_free)
  else $error("rl_l2_mshr: write-back reservation without a free entry");

  a_err_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_err_valid))
  else $error("rl_l2_mshr: unknown error event");

  // Shadow of every MSHR for the lifecycle checks: alive from allocation to
  // its fill done, whether its fill was taken, and the bursts of its read ID
  // that the port has accepted and not yet closed with RLAST
  localparam int unsigned OPEN_W = 2;

  logic                                 shadow_alloc;
  logic                                 shadow_fill;
  logic                                 shadow_ar;
  logic                                 shadow_host_ar;
  logic                                 shadow_r_last;
  logic                                 shadow_host_r_last;
  logic [L2_MSHR_W-1:0]                 shadow_ar_idx;
  logic [L2_MSHR_W-1:0]                 shadow_host_ar_idx;
  logic [ L2_MSHRS-1:0]                 alive_r;
  logic [ L2_MSHRS-1:0]                 filled_r;
  logic [ L2_MSHRS-1:0][    OPEN_W-1:0] dram_open_r;
  logic [ L2_MSHRS-1:0][    OPEN_W-1:0] host_open_r;

  assign shadow_alloc       = i_alloc_valid && (i_alloc.sectors != '0);
  assign shadow_fill        = o_fill_valid && i_fill_ready;
  assign shadow_ar          = o_ar_valid && i_ar_ready;
  assign shadow_host_ar     = o_host_ar_valid && i_host_ar_ready;
  assign shadow_r_last      = i_r_valid && o_r_ready && i_r.last;
  assign shadow_host_r_last = i_host_r_valid && o_host_r_ready && i_host_r.last;
  assign shadow_ar_idx      = o_ar.id[L2_MSHR_W-1:0];
  assign shadow_host_ar_idx = o_host_ar.id[L2_MSHR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r     <= '0;
      filled_r    <= '0;
      dram_open_r <= '0;
      host_open_r <= '0;
    end else begin
      for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
        dram_open_r[entry] <= dram_open_r[entry]
            + OPEN_W'(shadow_ar && (shadow_ar_idx == L2_MSHR_W'(entry)))
            - OPEN_W'(shadow_r_last && (i_r.id[L2_MSHR_W-1:0] == L2_MSHR_W'(entry)));
        host_open_r[entry] <= host_open_r[entry]
            + OPEN_W'(shadow_host_ar && (shadow_host_ar_idx == L2_MSHR_W'(entry)))
            - OPEN_W'(shadow_host_r_last && (i_host_r.id[L2_MSHR_W-1:0] == L2_MSHR_W'(entry)));
        if (shadow_fill && (o_fill.mshr == L2_MSHR_W'(entry))) begin
          filled_r[entry] <= 1'b1;
        end
        if (i_fill_done_valid && (i_fill_done_idx == L2_MSHR_W'(entry))) begin
          alive_r[entry] <= 1'b0;
        end
        if (shadow_alloc && (o_mshr_free_idx == L2_MSHR_W'(entry))) begin
          alive_r[entry]  <= 1'b1;
          filled_r[entry] <= 1'b0;
        end
      end
    end
  end

  // A new allocation takes an entry that is free and whose read ID has
  // nothing in flight, so IDs in flight belong to one allocation each
  a_alloc_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_alloc |-> !alive_r[o_mshr_free_idx] && (dram_open_r[o_mshr_free_idx] == '0)
                     && (host_open_r[o_mshr_free_idx] == '0))
  else $error("rl_l2_mshr: allocation of an entry that is live or has reads in flight");

  a_ar_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_ar |-> alive_r[shadow_ar_idx] && !filled_r[shadow_ar_idx]
                  && (dram_open_r[shadow_ar_idx] < OPEN_W'(2)))
  else $error("rl_l2_mshr: DRAM read for an entry that is not waiting for data");

  a_host_ar_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_host_ar |-> alive_r[shadow_host_ar_idx] && !filled_r[shadow_host_ar_idx]
                       && (host_open_r[shadow_host_ar_idx] < OPEN_W'(2)))
  else $error("rl_l2_mshr: host read for an entry that is not waiting for data");

  // One fill per allocation, after every burst of its entry has returned
  a_fill_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_fill |-> alive_r[o_fill.mshr] && !filled_r[o_fill.mshr]
                    && (dram_open_r[o_fill.mshr] == '0) && (host_open_r[o_fill.mshr] == '0))
  else $error("rl_l2_mshr: second fill, or a fill before its data returned");

  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live_r && !(&alive_r) |-> o_mshr_free)
  else $error("rl_l2_mshr: a freed entry is not offered for allocation");
`endif


  // Size set checks
  if (L2_MSHR_W > DRAM_ID_W - 1 || L2_MSHR_W > HOST_ID_W - BANK_W) begin : g_bad_id
    $error("rl_l2_mshr: the MSHR index does not fit the AXI IDs");
  end

endmodule
