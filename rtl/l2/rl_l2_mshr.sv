// L2 bank miss handling: 32 MSHRs, their fill storage and the write-back
// buffer. Each MSHR queues one INCR burst for its span of missing sectors,
// and a merge either widens that burst or queues a second one on the same ID.
// Window lines fetch from the host port and all others from DRAM. R beats
// land in fill storage by MSHR and sector, and a finished line is read out in
// two halves and offered to the pipeline as one fill. An allocation with no
// sectors only reserves a write-back entry, for a store that takes a dirty
// victim without fetching.
module rl_l2_mshr
  import rl_pkg::*;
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

  localparam int unsigned SECTOR_IDX_W = $clog2(N_SECTOR);
  localparam int unsigned HALF_SECTORS = N_SECTOR / N_HALF;
  localparam int unsigned HALF_W = HALF_SECTORS * SECTOR_W;
  localparam int unsigned FILL_ROWS = L2_MSHRS * N_HALF;
  localparam int unsigned FILL_ROW_W = $clog2(FILL_ROWS);
  localparam int unsigned BURSTS_W = 2;
  localparam logic [BURSTS_W-1:0] MAX_BURSTS = 2'd2;
  localparam int unsigned HOST_R_DEPTH = 2;
  localparam int unsigned HOST_R_CNT_W = $clog2(HOST_R_DEPTH + 1);

  typedef logic [SECTOR_IDX_W-1:0] sector_idx_t;

  // Fixed for the life of an allocation
  typedef struct packed {
    logic [LADDR_W-1:0]  laddr;
    logic [L2_WAY_W-1:0] way;
    logic                window;
    logic [L2_GEN_W-1:0] gen;
  } mshr_line_t;

  // At most two bursts are open per MSHR, and the second one returns behind
  // the head burst because both use the same ID.
  typedef struct packed {
    logic                valid;
    logic [N_SECTOR-1:0] sectors;
    logic                pend;
    logic [N_SECTOR-1:0] pend_span;
    logic [BURSTS_W-1:0] bursts;
    sector_idx_t         beat_sector;
    sector_idx_t         head_last;
    sector_idx_t         next_first;
    sector_idx_t         next_last;
    logic [N_SECTOR-1:0] err;
    logic                merge_ok;
    logic                busy;
    logic                handed;
  } mshr_state_t;

  // Lowest to highest requested sector, inclusive
  function automatic logic [N_SECTOR-1:0] span_of(input logic [N_SECTOR-1:0] sectors);
    logic [N_SECTOR-1:0] from_low;
    logic [N_SECTOR-1:0] from_high;
    from_low[0] = sectors[0];
    for (int unsigned sector = 1; sector < N_SECTOR; sector++) begin
      from_low[sector] = from_low[sector-1] | sectors[sector];
    end
    from_high[N_SECTOR-1] = sectors[N_SECTOR-1];
    for (int sector = N_SECTOR - 2; sector >= 0; sector--) begin
      from_high[sector] = from_high[sector+1] | sectors[sector];
    end
    return from_low & from_high;
  endfunction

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

  logic                           live_r;

  mshr_line_t                     line_r          [L2_MSHRS];
  mshr_state_t                    state_r         [L2_MSHRS];
  mshr_state_t                    state_nxt       [L2_MSHRS];
  logic        [    L2_MSHRS-1:0] valid;
  logic        [    L2_MSHRS-1:0] lookup_match;
  logic        [    L2_MSHRS-1:0] set_match;
  logic                           mshr_alloc;
  logic        [    L2_MSHRS-1:0] alloc_hit;

  logic        [    L2_MSHRS-1:0] window_entry;

  logic        [    L2_MSHRS-1:0] ar_req;
  logic        [    L2_MSHRS-1:0] ar_grant;
  logic        [   L2_MSHR_W-1:0] ar_idx;
  logic                           ar_any;
  logic                           ar_load;
  logic        [    N_SECTOR-1:0] ar_span;
  logic        [     LADDR_W-1:0] ar_laddr;
  sector_idx_t                    ar_first;
  sector_idx_t                    ar_last;
  logic                           ar_valid_r;
  axi_ax_t                        ar_r;

  logic        [    L2_MSHRS-1:0] host_ar_req;
  logic        [    L2_MSHRS-1:0] host_ar_grant;
  logic        [   L2_MSHR_W-1:0] host_ar_idx;
  logic                           host_ar_any;
  logic                           host_ar_load;
  logic        [    N_SECTOR-1:0] host_ar_span;
  logic        [     LADDR_W-1:0] host_ar_laddr;
  sector_idx_t                    host_ar_first;
  sector_idx_t                    host_ar_last;
  logic                           host_ar_valid_r;
  axi_ax_t                        host_ar_r;

  logic                           host_r_push;
  logic                           host_r_pop;
  axi_r_t                         host_r_head;
  logic                           host_r_empty;
  logic                           host_r_full;
  // The queue count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [HOST_R_CNT_W-1:0] host_r_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                           r_fire;
  logic                           beat_valid;
  axi_r_t                         beat;
  logic        [   L2_MSHR_W-1:0] r_idx;
  logic        [    L2_MSHRS-1:0] r_entry;
  logic        [    L2_MSHRS-1:0] r_hit;
  sector_idx_t                    r_sector;
  logic        [     LADDR_W-1:0] r_laddr;
  logic                           r_err;
  logic        [  FILL_ROW_W-1:0] ram_waddr;
  logic        [HALF_SECTORS-1:0] ram_we;
  logic                           ram_re;
  logic        [  FILL_ROW_W-1:0] ram_raddr;
  logic        [      HALF_W-1:0] ram_rdata;

  logic        [    L2_MSHRS-1:0] fill_req;
  logic        [    L2_MSHRS-1:0] fill_grant;
  logic        [   L2_MSHR_W-1:0] fill_idx;
  logic                           fill_any;
  logic                           fill_start;
  logic                           fill_cancel;
  logic                           fill_go;
  logic                           f1_valid_r;
  logic        [   L2_MSHR_W-1:0] f1_idx_r;
  logic                           f2_valid_r;
  logic        [   L2_MSHR_W-1:0] f2_idx_r;
  logic        [      HALF_W-1:0] half_r;
  logic                           out_load;
  logic                           out_abort;
  logic                           out_valid_r;
  l2_fill_t                       out_r;
  logic                           fill_accept;

  logic                           wb_err_valid;
  logic        [     LADDR_W-1:0] wb_err_laddr;
  logic                           rd_err_pend_r;
  logic        [     PADDR_W-1:0] rd_err_addr_r;
  logic                           host_err_pend_r;
  logic        [     PADDR_W-1:0] host_err_addr_r;
  logic                           wb_err_pend_r;
  logic        [     PADDR_W-1:0] wb_err_addr_r;
  logic                           rd_err_new;
  logic                           host_err_new;
  logic                           rd_err_sent;
  logic                           host_err_sent;
  logic                           wb_err_sent;

  // Ready outputs stay low through reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Lookup against registered MSHR state
  always_comb begin
    o_lookup_mshr_idx      = '0;
    o_lookup_mshr_sectors  = '0;
    o_lookup_mshr_merge_ok = 1'b0;
    o_lookup_held_ways     = '0;
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      valid[entry] = state_r[entry].valid;
      lookup_match[entry] = valid[entry] && (line_r[entry].laddr == i_lookup_laddr);
      set_match[entry] = valid[entry] &&
          (l2_set_of(line_r[entry].laddr) == l2_set_of(i_lookup_laddr));
      if (lookup_match[entry]) begin
        o_lookup_mshr_idx |= L2_MSHR_W'(entry);
        o_lookup_mshr_sectors |= state_r[entry].sectors;
        o_lookup_mshr_merge_ok |= state_r[entry].merge_ok;
      end
      if (set_match[entry]) begin
        o_lookup_held_ways |= L2_WAYS'(1) << line_r[entry].way;
      end
    end
  end

  assign o_lookup_mshr_hit = |lookup_match;

  // Free entry for the next allocation
  always_comb begin
    o_mshr_free_idx = '0;
    for (int entry = L2_MSHRS - 1; entry >= 0; entry--) begin
      if (!valid[entry]) begin
        o_mshr_free_idx = L2_MSHR_W'(entry);
      end
    end
  end

  assign o_mshr_free = live_r && !(&valid);

  // Window MSHRs and the generations they hold
  always_comb begin
    o_gen_held = '0;
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      window_entry[entry] = valid[entry] && line_r[entry].window;
      if (window_entry[entry]) begin
        o_gen_held |= N_GEN'(1) << line_r[entry].gen;
      end
    end
  end

  assign o_window_busy = |window_entry;

  // Read address arbitration, one arbiter per port
  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      logic issue;
      issue              = state_r[entry].pend && (state_r[entry].bursts != MAX_BURSTS);
      ar_req[entry]      = issue && !line_r[entry].window;
      host_ar_req[entry] = issue && line_r[entry].window;
    end
  end

  rl_arb_rr_age #(
      .N        (L2_MSHRS),
      .AGE_LIMIT(L2_MSHRS)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ar_req),
      .i_advance  (ar_load),
      .o_grant    (ar_grant),
      .o_grant_idx(ar_idx),
      .o_valid    (ar_any)
  );

  assign ar_load  = ar_any && (!ar_valid_r || i_ar_ready);
  assign ar_span  = state_r[ar_idx].pend_span;
  assign ar_first = first_of(ar_span);
  assign ar_last  = last_of(ar_span);

  // The granted line goes through an AND-OR over the one-hot grants. An
  // indexed read of line_r inside the address concatenation left Yosys with
  // an undriven wire.
  always_comb begin
    ar_laddr      = '0;
    host_ar_laddr = '0;
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      if (ar_grant[entry]) begin
        ar_laddr |= line_r[entry].laddr;
      end
      if (host_ar_grant[entry]) begin
        host_ar_laddr |= line_r[entry].laddr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_r.id    <= HOST_ID_W'({BANK[0], (DRAM_ID_W - 1)'(ar_idx)});
      ar_r.addr  <= {ar_laddr, ar_first, $clog2(SECTOR_BYTES)'(0)};
      ar_r.len   <= 8'(ar_last - ar_first);
      ar_r.size  <= AXI_SIZE_32B;
      ar_r.burst <= AXI_BURST_INCR;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar       = ar_r;

  rl_arb_rr_age #(
      .N        (L2_MSHRS),
      .AGE_LIMIT(L2_MSHRS)
  ) u_host_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (host_ar_req),
      .i_advance  (host_ar_load),
      .o_grant    (host_ar_grant),
      .o_grant_idx(host_ar_idx),
      .o_valid    (host_ar_any)
  );

  assign host_ar_load  = host_ar_any && (!host_ar_valid_r || i_host_ar_ready);
  assign host_ar_span  = state_r[host_ar_idx].pend_span;
  assign host_ar_first = first_of(host_ar_span);
  assign host_ar_last  = last_of(host_ar_span);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_ar_valid_r <= 1'b0;
    end else if (host_ar_load) begin
      host_ar_valid_r <= 1'b1;
    end else if (i_host_ar_ready) begin
      host_ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_ar_load) begin
      host_ar_r.id    <= {BANK_W'(BANK), (HOST_ID_W - BANK_W)'(host_ar_idx)};
      host_ar_r.addr  <= {host_ar_laddr, host_ar_first, $clog2(SECTOR_BYTES)'(0)};
      host_ar_r.len   <= 8'(host_ar_last - host_ar_first);
      host_ar_r.size  <= AXI_SIZE_32B;
      host_ar_r.burst <= AXI_BURST_INCR;
    end
  end

  assign o_host_ar_valid = host_ar_valid_r;
  assign o_host_ar       = host_ar_r;

  // Host read data waits in a small queue, because fill storage has one
  // write port and a DRAM beat takes it first. Host RREADY is low only when
  // the queue is full.
  assign o_host_r_ready  = live_r && !host_r_full;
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
  assign o_r_ready  = live_r;
  assign r_fire     = i_r_valid && o_r_ready;
  assign beat_valid = r_fire || host_r_pop;
  assign beat       = r_fire ? i_r : host_r_head;
  assign r_idx      = beat.id[L2_MSHR_W-1:0];
  assign r_err      = (beat.resp != AXI_RESP_OKAY);

  // The beat's MSHR is decoded once, and its sector and line come through an
  // AND-OR over the one-hot entry. Each entry then updates from its own
  // state, so the selected sector only reaches the fill storage.
  always_comb begin
    r_sector = '0;
    r_laddr  = '0;
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      r_entry[entry] = (r_idx == L2_MSHR_W'(entry));
      r_hit[entry]   = beat_valid && r_entry[entry];
      if (r_entry[entry]) begin
        r_sector |= state_r[entry].beat_sector;
        r_laddr  |= line_r[entry].laddr;
      end
    end
  end

  assign ram_waddr = {r_idx, r_sector[SECTOR_IDX_W-1]};

  // Fill storage, one RAM per sector column of a half line. Rows are
  // {MSHR, half}, so a line comes out in two reads. Each beat writes a whole
  // row of one column, which keeps the write enable on a few macro pins
  // instead of a mask that fans out over the full row.
  for (genvar column = 0; column < HALF_SECTORS; column++) begin : g_fill_col
    assign ram_we[column] = beat_valid && (r_sector[0] == column[0]);

    rl_ram_1r1w #(
        .DEPTH(FILL_ROWS),
        .WIDTH(SECTOR_W)
    ) u_fill_ram (
        .i_clk  (i_clk),
        .i_re   (ram_re),
        .i_raddr(ram_raddr),
        .o_rdata(ram_rdata[column*SECTOR_W+:SECTOR_W]),
        .i_we   (ram_we[column]),
        .i_waddr(ram_waddr),
        .i_wdata(beat.data),
        .i_wmask('1)
    );
  end

  // Fill read-out
  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      fill_req[entry] = state_r[entry].valid && !state_r[entry].pend
                        && (state_r[entry].bursts == '0) && !state_r[entry].busy
                        && !state_r[entry].handed;
    end
  end

  rl_arb_rr_age #(
      .N        (L2_MSHRS),
      .AGE_LIMIT(L2_MSHRS)
  ) u_fill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fill_req),
      .i_advance  (fill_start),
      .o_grant    (fill_grant),
      .o_grant_idx(fill_idx),
      .o_valid    (fill_any)
  );

  // A merge that lands on the entry being picked wins, and the pick is
  // dropped. The entry comes back once its new burst has returned.
  assign fill_start  = fill_any && !f1_valid_r && (!out_valid_r || i_fill_ready);
  assign fill_cancel = i_merge_valid && (i_merge_idx == fill_idx);
  assign fill_go     = fill_start && !fill_cancel;
  assign ram_re      = fill_start || f1_valid_r;
  assign ram_raddr   = f1_valid_r ? {f1_idx_r, 1'b1} : {fill_idx, 1'b0};

  // The output register may still hold an unaccepted fill when the second
  // half arrives. The read is then abandoned and the entry picked again.
  assign fill_accept = out_valid_r && i_fill_ready;
  assign out_load    = f2_valid_r && (!out_valid_r || i_fill_ready);
  assign out_abort   = f2_valid_r && !out_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r  <= 1'b0;
      f2_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= fill_go;
      f2_valid_r <= f1_valid_r;
      if (out_load) begin
        out_valid_r <= 1'b1;
      end else if (i_fill_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    f1_idx_r <= fill_idx;
    f2_idx_r <= f1_idx_r;
    if (f1_valid_r) begin
      half_r <= ram_rdata;
    end
    if (out_load) begin
      out_r.mshr    <= f2_idx_r;
      out_r.laddr   <= line_r[f2_idx_r].laddr;
      out_r.way     <= line_r[f2_idx_r].way;
      out_r.sectors <= state_r[f2_idx_r].sectors;
      out_r.err     <= state_r[f2_idx_r].err;
      out_r.window  <= line_r[f2_idx_r].window;
      out_r.gen     <= line_r[f2_idx_r].gen;
      out_r.data    <= {ram_rdata, half_r};
    end
  end

  assign o_fill_valid = out_valid_r;
  assign o_fill       = out_r;

  // MSHR state
  assign mshr_alloc   = i_alloc_valid && (i_alloc.sectors != '0);

  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      logic                       merge_hit;
      logic                       dram_take;
      logic                       ar_take;
      sector_idx_t                take_first;
      sector_idx_t                take_last;
      logic                       r_close;
      logic        [BURSTS_W-1:0] still_open;
      logic        [N_SECTOR-1:0] new_sectors;

      alloc_hit[entry] = mshr_alloc && (o_mshr_free_idx == L2_MSHR_W'(entry));
      merge_hit        = i_merge_valid && (i_merge_idx == L2_MSHR_W'(entry));
      dram_take        = ar_load && ar_grant[entry];
      ar_take          = dram_take || (host_ar_load && host_ar_grant[entry]);
      take_first       = dram_take ? ar_first : host_ar_first;
      take_last        = dram_take ? ar_last : host_ar_last;
      new_sectors      = i_merge_sectors & ~state_r[entry].sectors;
      state_nxt[entry] = state_r[entry];

      // Burst leaves for the AR register
      if (ar_take) begin
        state_nxt[entry].pend = 1'b0;
      end

      // Widen a waiting burst, or queue another behind the issued one
      if (merge_hit && (new_sectors != '0)) begin
        state_nxt[entry].pend = 1'b1;
        if (state_r[entry].pend && !ar_take) begin
          state_nxt[entry].pend_span = span_of(state_r[entry].pend_span | new_sectors);
        end else begin
          state_nxt[entry].pend_span = span_of(new_sectors);
        end
        state_nxt[entry].sectors = state_r[entry].sectors | state_nxt[entry].pend_span;
      end

      // Open and close bursts
      if (r_hit[entry] && r_err) begin
        state_nxt[entry].err[state_r[entry].beat_sector] = 1'b1;
      end
      r_close    = r_hit[entry] && beat.last;
      still_open = state_r[entry].bursts - BURSTS_W'(r_close);
      if (r_close) begin
        state_nxt[entry].beat_sector = state_r[entry].next_first;
        state_nxt[entry].head_last   = state_r[entry].next_last;
      end else if (r_hit[entry]) begin
        state_nxt[entry].beat_sector = state_r[entry].beat_sector + 1'b1;
      end
      if (ar_take && (still_open == '0)) begin
        state_nxt[entry].beat_sector = take_first;
        state_nxt[entry].head_last   = take_last;
      end else if (ar_take) begin
        state_nxt[entry].next_first = take_first;
        state_nxt[entry].next_last  = take_last;
      end
      state_nxt[entry].bursts = still_open + BURSTS_W'(ar_take);

      // Fill hand-over
      if (fill_go && fill_grant[entry]) begin
        state_nxt[entry].busy     = 1'b1;
        state_nxt[entry].merge_ok = 1'b0;
      end
      if (out_abort && (f2_idx_r == L2_MSHR_W'(entry))) begin
        state_nxt[entry].busy = 1'b0;
      end
      if (fill_accept && (out_r.mshr == L2_MSHR_W'(entry))) begin
        state_nxt[entry].handed = 1'b1;
      end
      if (i_fill_done_valid && (i_fill_done_idx == L2_MSHR_W'(entry))) begin
        state_nxt[entry].valid = 1'b0;
      end

      // New allocation
      if (alloc_hit[entry]) begin
        state_nxt[entry]           = '0;
        state_nxt[entry].valid     = 1'b1;
        state_nxt[entry].sectors   = span_of(i_alloc.sectors);
        state_nxt[entry].pend      = 1'b1;
        state_nxt[entry].pend_span = span_of(i_alloc.sectors);
        state_nxt[entry].merge_ok  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
        state_r[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
        state_r[entry] <= state_nxt[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      if (alloc_hit[entry]) begin
        line_r[entry].laddr  <= i_alloc.laddr;
        line_r[entry].way    <= i_alloc.way;
        line_r[entry].window <= i_alloc.window;
        line_r[entry].gen    <= i_alloc.gen;
      end
    end
  end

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
  assign rd_err_new    = r_fire && r_err;
  assign host_err_new  = host_r_pop && r_err;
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
  logic [L2_MSHRS-1:0] alloc_dup;
  logic [L2_MSHRS-1:0] busy_entries;

  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      alloc_dup[entry]    = valid[entry] && (line_r[entry].laddr == i_alloc.laddr)
                            && !(i_fill_done_valid && (i_fill_done_idx == L2_MSHR_W'(entry)));
      busy_entries[entry] = state_r[entry].busy && !state_r[entry].handed;
    end
  end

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
  else $error("rl_l2_mshr: read burst crosses its line");

  a_host_ar_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_ar_valid |-> (32'(o_host_ar.addr[LINE_OFF_W-1:$clog2(
      SECTOR_BYTES
  )]) + 32'(o_host_ar.len) < N_SECTOR))
  else $error("rl_l2_mshr: host read burst crosses its line");

  a_ar_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ar_load |-> !line_r[ar_idx].window) and (host_ar_load |-> line_r[host_ar_idx].window))
  else $error("rl_l2_mshr: fetch sent to the wrong port");

  a_r_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> (i_r.id[DRAM_ID_W-1] == BANK[0])
                  && (state_r[i_r.id[L2_MSHR_W-1:0]].bursts != '0)
                  && !line_r[i_r.id[L2_MSHR_W-1:0]].window)
  else $error("rl_l2_mshr: DRAM R beat for an ID with no open DRAM burst");

  a_host_r_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_host_r_valid |-> (i_host_r.id[HOST_ID_W-1-:BANK_W] == BANK_W'(BANK))
                       && (state_r[i_host_r.id[L2_MSHR_W-1:0]].bursts != '0)
                       && line_r[i_host_r.id[L2_MSHR_W-1:0]].window)
  else $error("rl_l2_mshr: host R beat for an ID with no open host burst");

  a_rlast_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid |-> (beat.last == (r_sector == state_r[r_idx].head_last)))
  else $error("rl_l2_mshr: RLAST does not match the burst length");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (!mshr_alloc || o_mshr_free) && (!i_alloc.wb || o_wb_free))
  else $error("rl_l2_mshr: allocation without a free entry");

  a_alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_alloc |-> (alloc_dup == '0))
  else $error("rl_l2_mshr: line allocated twice");

  a_alloc_something :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (i_alloc.sectors != '0) || i_alloc.wb)
  else $error("rl_l2_mshr: allocation with no sector to fetch and no victim");

  a_merge_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid |-> state_r[i_merge_idx].valid && state_r[i_merge_idx].merge_ok)
  else $error("rl_l2_mshr: merge into an MSHR that cannot take it");

  a_merge_alloc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_merge_valid && mshr_alloc && (i_merge_idx == o_mshr_free_idx)))
  else $error("rl_l2_mshr: merge and allocation of one entry");

  a_fill_done_handed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_done_valid |-> state_r[i_fill_done_idx].valid && state_r[i_fill_done_idx].handed)
  else $error("rl_l2_mshr: fill done for an MSHR whose fill was not handed over");

  // The fill hand-over follows the same rules as a channel
  rl_axi_check #(
      .WIDTH($bits(l2_fill_t))
  ) u_fill_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_fill_valid),
      .i_ready  (i_fill_ready),
      .i_payload(o_fill)
  );

  a_fill_path_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(busy_entries) <= 3)
  else $error("rl_l2_mshr: more fills in flight than the read-out path holds");

  a_lookup_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_match))
  else $error("rl_l2_mshr: two MSHRs hold one line");

  a_bursts_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r[r_idx].bursts <= MAX_BURSTS) && (state_r[ar_idx].bursts <= MAX_BURSTS)
    && (state_r[host_ar_idx].bursts <= MAX_BURSTS))
  else $error("rl_l2_mshr: more than two bursts open on one MSHR");

  a_err_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_err_valid))
  else $error("rl_l2_mshr: unknown error event");

  a_gen_held_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window_busy == (o_gen_held != '0))
  else $error("rl_l2_mshr: held generations disagree with the window MSHRs");
`endif


  // Size set checks
  if (L2_MSHR_W > DRAM_ID_W - 1 || L2_MSHR_W > HOST_ID_W - BANK_W) begin : g_bad_id
    $error("rl_l2_mshr: the MSHR index does not fit the AXI IDs");
  end

endmodule
