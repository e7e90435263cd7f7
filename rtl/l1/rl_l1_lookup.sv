// Lookup stages of the L1 pipeline. P0 picks the clear pass of a parked
// release, an MSHR replay, the parked request or the next CU request and reads
// its tag row, P1 compares tags, checks the sector valid bits and the MSHR
// lookup, and decides hit, merge, allocate, forward or clear, and P2 holds the
// hit or replay that the data array is reading. A load that lacks an MSHR,
// merge slot or way moves to the park register.
module rl_l1_lookup
  import rl_pkg::*;
#(
    parameter int unsigned RSP_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Checked requests
    input  logic    i_req_valid,
    output logic    o_req_ready,
    input  cu_req_t i_req,
    input  logic    i_req_epoch,

    input logic i_flash_inval,

    // Clear pass of a parked release
    input  logic                i_clear_valid,
    output logic                o_clear_take,
    input  logic [ LADDR_W-1:0] i_clear_laddr,
    input  logic [N_SECTOR-1:0] i_clear_sectors,

    // Replay offered by the MSHR file
    input  logic                 i_rep_valid,
    input  logic [L1_MSHR_W-1:0] i_rep_idx,
    input  logic [   WARP_W-1:0] i_rep_warp,
    input  logic [    TAG_W-1:0] i_rep_tag,
    input  logic [ N_SECTOR-1:0] i_rep_sectors,
    input  logic [ N_SECTOR-1:0] i_rep_err,
    input  logic [  LADDR_W-1:0] i_rep_laddr,
    input  logic [ L1_WAY_W-1:0] i_rep_way,
    input  logic                 i_rep_last,
    output logic                 o_rep_take,

    // Line buffer entries in use
    input logic [$clog2(RSP_DEPTH+1)-1:0] i_rsp_count,

    // MSHR lookup by the request in P1
    output logic [ LADDR_W-1:0] o_look_laddr,
    output logic [N_SECTOR-1:0] o_look_missing,
    input  logic                i_look_busy,
    input  logic [L1_WAY_W-1:0] i_look_way,
    input  logic                i_look_merge,
    input  logic                i_look_full,
    input  logic [ L1_WAYS-1:0] i_look_reserved,
    input  logic                i_mshr_free,
    input  logic [L1_MSHRS-1:0] i_mshr_blocked,

    // P1 request and its decision
    output cu_req_t                 o_p1_req,
    output logic                    o_p1_epoch,
    output logic                    o_p1_wg_load,
    output logic                    o_alloc,
    output logic                    o_merge,
    output logic                    o_inval,
    output logic                    o_forward,
    output logic    [ L1_WAY_W-1:0] o_alloc_way,
    output logic                    o_retire,
    output logic    [L1_MSHR_W-1:0] o_retire_idx,
    input  logic                    i_xq_full,

    // Array write by the fill stage
    input logic                i_wr_valid,
    input logic [L1_SET_W-1:0] i_wr_set,
    input logic [L1_WAY_W-1:0] i_wr_way,
    input logic [N_SECTOR-1:0] i_wr_sectors,
    input logic [N_SECTOR-1:0] i_wr_install,

    // Data array read in P1
    output logic                o_read,
    output logic [L1_SET_W-1:0] o_read_set,
    output logic [L1_WAY_W-1:0] o_read_way,
    output logic [N_SECTOR-1:0] o_read_sectors,

    // P2 towards the line buffer
    output logic                o_p2_valid,
    output logic [  WARP_W-1:0] o_p2_warp,
    output logic [   TAG_W-1:0] o_p2_tag,
    output logic [N_SECTOR-1:0] o_p2_sectors,
    output logic [N_SECTOR-1:0] o_p2_err,

    // CU requests in P1 and in the park register
    output logic              o_p1_busy,
    output logic [WARP_W-1:0] o_p1_warp,
    output logic              o_wait_busy,
    output logic [WARP_W-1:0] o_wait_warp
);

  localparam int unsigned TAG_ROW_W = L1_WAYS * L1_TAG_W;
  localparam int unsigned TAG_RAM_W = 128;

  typedef logic [L1_WAYS-1:0][L1_TAG_W-1:0] tag_row_t;
  typedef logic [2:0] plru_t;

  // Tile state in flops
  logic        [  L1_SETS-1:0][ L1_WAYS-1:0][N_SECTOR-1:0] valid_r;
  logic        [  L1_SETS-1:0][ L1_WAYS-1:0][N_SECTOR-1:0] valid_nxt;
  plru_t       [  L1_SETS-1:0]                             plru_r;

  // P0
  logic                                                    clear_take;
  cu_req_hdr_t                                             clear_hdr;
  logic        [ L1_SET_W-1:0]                             p0_set;
  logic                                                    rep_ok;
  logic                                                    rep_take;
  logic                                                    req_wants_rsp;
  logic                                                    rsp_room;
  logic                                                    p1_open;
  logic                                                    cu_take;
  logic                                                    tag_re;
  logic                                                    park_valid_r;
  cu_req_hdr_t                                             park_hdr_r;
  logic                                                    park_epoch_r;
  logic                                                    park_take;
  cu_req_t                                                 p0_req;
  logic                                                    p0_epoch;
  cu_req_t                                                 rep_req;

  // P1
  logic                                                    p1_valid_r;
  logic                                                    p1_first_r;
  logic                                                    p1_replay_r;
  logic                                                    p1_clear_r;
  cu_req_t                                                 p1_req_r;
  logic                                                    p1_epoch_r;
  logic        [L1_MSHR_W-1:0]                             p1_rep_idx_r;
  logic        [ L1_WAY_W-1:0]                             p1_rep_way_r;
  logic        [ N_SECTOR-1:0]                             p1_rep_err_r;
  logic                                                    p1_rep_last_r;
  tag_row_t                                                tag_rdata;
  // The row is padded to the two 64-bit macro columns it occupies anyway
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [TAG_RAM_W-1:0]                             tag_ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_row_t                                                tags_held_r;
  tag_row_t                                                tags_now;
  logic                                                    tag_wr_valid_r;
  logic        [ L1_SET_W-1:0]                             tag_wr_set_r;
  logic        [ L1_WAY_W-1:0]                             tag_wr_way_r;
  logic        [ L1_TAG_W-1:0]                             tag_wr_tag_r;

  logic        [  LADDR_W-1:0]                             p1_laddr;
  logic        [ L1_SET_W-1:0]                             p1_set;
  logic        [ L1_TAG_W-1:0]                             p1_tag;
  logic        [ N_SECTOR-1:0]                             p1_sectors;
  logic                                                    p1_wants_rsp;
  logic                                                    p1_wg_load;
  logic                                                    p1_forward;
  logic        [  L1_WAYS-1:0]                             tag_eq;
  logic        [  L1_WAYS-1:0]                             present;
  logic        [  L1_WAYS-1:0][N_SECTOR-1:0]               line_valid;
  logic                                                    hit_any;
  logic        [ L1_WAY_W-1:0]                             hit_way;
  logic        [ N_SECTOR-1:0]                             missing;
  logic                                                    p1_hit;
  logic                                                    p1_read;
  logic        [ L1_WAY_W-1:0]                             read_way;
  logic                                                    read_conflict;
  logic        [  L1_WAYS-1:0]                             usable_ways;
  logic        [  L1_WAYS-1:0]                             empty_ways;
  logic        [ L1_WAY_W-1:0]                             victim;
  logic        [ L1_WAY_W-1:0]                             alloc_way;
  logic                                                    alloc_new_line;
  logic                                                    way_ok;
  logic                                                    p1_alloc_try;
  logic                                                    p1_hold;
  logic                                                    p1_stall;
  logic                                                    p1_park;
  logic                                                    p1_fire;
  logic                                                    do_alloc;
  logic                                                    do_merge;
  logic                                                    do_inval;
  logic                                                    do_forward;
  logic                                                    do_retire;
  logic                                                    do_read;

  // P2
  logic                                                    p2_valid_r;
  logic        [   WARP_W-1:0]                             p2_warp_r;
  logic        [    TAG_W-1:0]                             p2_tag_r;
  logic        [ N_SECTOR-1:0]                             p2_sectors_r;
  logic        [ N_SECTOR-1:0]                             p2_err_r;

  // Victim among the ways no MSHR holds, tree pseudo-LRU otherwise
  function automatic logic [L1_WAY_W-1:0] plru_pick(input plru_t tree,
                                                    input logic [L1_WAYS-1:0] allowed);
    logic go_right;
    go_right = (allowed[2] || allowed[3]) && (tree[0] || !(allowed[0] || allowed[1]));
    if (go_right) begin
      return (tree[2] && allowed[3]) || !allowed[2] ? 2'd3 : 2'd2;
    end
    return (tree[1] && allowed[1]) || !allowed[0] ? 2'd1 : 2'd0;
  endfunction

  function automatic plru_t plru_touch(input plru_t tree, input logic [L1_WAY_W-1:0] way);
    plru_t next;
    next    = tree;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  // One-hot to index, way 0 being the default
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [L1_WAY_W-1:0] way_of(input logic [L1_WAYS-1:0] ways);
    return {ways[3] | ways[2], ways[3] | ways[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // P0: a clear pass first, then replays, then the parked request, then the
  // queue. Every entry into P1 that can produce data reserves line buffer room.
  always_comb begin
    req_wants_rsp = (i_req.hdr.op == OP_LOAD) && (i_req.hdr.scope == SCOPE_WG);
    rsp_room = (32'(i_rsp_count) + 32'(p1_valid_r && p1_wants_rsp) + 32'(p2_valid_r)) < RSP_DEPTH;
    rep_ok = i_rep_valid && rsp_room;
    p1_open = !p1_valid_r || p1_fire || p1_park;
    clear_take = i_clear_valid && p1_open;
    rep_take = rep_ok && p1_open && !i_clear_valid;
    park_take = park_valid_r && !rep_ok && rsp_room && p1_open && !i_clear_valid;
    o_req_ready = !i_clear_valid && !rep_ok && !park_valid_r && !p1_park
               && (rsp_room || !req_wants_rsp) && p1_open;
    cu_take = i_req_valid && o_req_ready;
    p0_req = i_req;
    if (park_valid_r) begin
      p0_req.hdr = park_hdr_r;
    end
    p0_epoch = park_valid_r ? park_epoch_r : i_req_epoch;
    p0_set   = l1_set_of(p0_req.hdr.addr[PADDR_W-1:LINE_OFF_W]);
    if (i_clear_valid) begin
      p0_set = l1_set_of(i_clear_laddr);
    end
  end

  // Tags are read for the waiting request even when P1 holds, to keep the
  // hold decision off the register file enable.
  assign tag_re = i_clear_valid || ((park_valid_r || i_req_valid) && !rep_ok);

  // A load that finds no MSHR, merge slot or way leaves P1 for the park
  // register, so replays can still pass through P1 and free what it waits for.
  // Only loads park, so the register keeps the header and no beat data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= 1'b0;
    end else if (p1_park) begin
      park_valid_r <= 1'b1;
    end else if (park_take) begin
      park_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_park) begin
      park_hdr_r   <= p1_req_r.hdr;
      park_epoch_r <= p1_epoch_r;
    end
  end

  always_comb begin
    rep_req             = '0;
    rep_req.hdr.warp    = i_rep_warp;
    rep_req.hdr.tag     = i_rep_tag;
    rep_req.hdr.op      = OP_LOAD;
    rep_req.hdr.scope   = SCOPE_WG;
    rep_req.hdr.sem     = SEM_RELAXED;
    rep_req.hdr.addr    = {i_rep_laddr, {LINE_OFF_W{1'b0}}};
    rep_req.hdr.sectors = i_rep_sectors;
    rep_req.last        = 1'b1;
  end

  // The clear pass invalidates like a store and sends nothing on, so it needs
  // a header and no beat data
  always_comb begin
    clear_hdr         = '0;
    clear_hdr.op      = OP_STORE;
    clear_hdr.scope   = SCOPE_WG;
    clear_hdr.sem     = SEM_RELAXED;
    clear_hdr.addr    = {i_clear_laddr, {LINE_OFF_W{1'b0}}};
    clear_hdr.sectors = i_clear_sectors;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r  <= 1'b0;
      p1_first_r  <= 1'b0;
      p1_replay_r <= 1'b0;
      p1_clear_r  <= 1'b0;
    end else begin
      if (clear_take || rep_take || park_take || cu_take) begin
        p1_valid_r  <= 1'b1;
        p1_first_r  <= 1'b1;
        p1_replay_r <= rep_take;
        p1_clear_r  <= clear_take;
      end else begin
        p1_first_r <= 1'b0;
        if (p1_fire || p1_park) begin
          p1_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear_take) begin
      p1_req_r.hdr <= clear_hdr;
    end else if (rep_take) begin
      p1_req_r      <= rep_req;
      p1_epoch_r    <= 1'b0;
      p1_rep_idx_r  <= i_rep_idx;
      p1_rep_way_r  <= i_rep_way;
      p1_rep_err_r  <= i_rep_err;
      p1_rep_last_r <= i_rep_last;
    end else if (park_take || cu_take) begin
      p1_req_r   <= p0_req;
      p1_epoch_r <= p0_epoch;
    end
  end

  // Tag register file, one row per set
  rl_ram_1r1w #(
      .DEPTH(L1_SETS),
      .WIDTH(TAG_RAM_W)
  ) u_tags (
      .i_clk  (i_clk),
      .i_re   (tag_re),
      .i_raddr(p0_set),
      .o_rdata(tag_ram_rdata),
      .i_we   (do_alloc && alloc_new_line),
      .i_waddr(p1_set),
      .i_wdata(TAG_RAM_W'({L1_WAYS{p1_tag}})),
      .i_wmask(TAG_RAM_W'({L1_TAG_W{1'b1}}) << (L1_TAG_W * alloc_way))
  );

  assign tag_rdata = tag_ram_rdata[TAG_ROW_W-1:0];

  // A tag written in the cycle the next request read its row is patched in
  always_comb begin
    tags_now = p1_first_r ? tag_rdata : tags_held_r;
    if (p1_first_r && tag_wr_valid_r && tag_wr_set_r == p1_set) begin
      tags_now[tag_wr_way_r] = tag_wr_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_wr_valid_r <= 1'b0;
    end else begin
      tag_wr_valid_r <= do_alloc && alloc_new_line;
    end
  end

  always_ff @(posedge i_clk) begin
    tags_held_r  <= tags_now;
    tag_wr_set_r <= p1_set;
    tag_wr_way_r <= alloc_way;
    tag_wr_tag_r <= p1_tag;
  end

  // P1 decode and lookup
  assign p1_laddr   = p1_req_r.hdr.addr[PADDR_W-1:LINE_OFF_W];
  assign p1_set     = l1_set_of(p1_laddr);
  assign p1_tag     = l1_tag_of(p1_laddr);
  assign p1_sectors = p1_req_r.hdr.sectors;

  always_comb begin
    p1_wg_load   = !p1_replay_r && p1_req_r.hdr.op == OP_LOAD && p1_req_r.hdr.scope == SCOPE_WG;
    p1_forward   = !p1_replay_r && !p1_clear_r && !p1_wg_load;
    p1_wants_rsp = p1_replay_r || p1_wg_load;
    for (int unsigned way = 0; way < L1_WAYS; way++) begin
      line_valid[way] = valid_r[p1_set][way];
      tag_eq[way]     = (tags_now[way] == p1_tag);
      present[way]    = tag_eq[way] && (|line_valid[way]);
    end
    hit_any = |present;
    hit_way = way_of(present);
    missing = p1_sectors & ~(hit_any ? line_valid[hit_way] : '0);
    p1_hit  = p1_wg_load && (missing == '0);
  end

  // Way for a new MSHR: the line's chain, the line's own way, or a victim
  always_comb begin
    usable_ways = ~i_look_reserved;
    for (int unsigned way = 0; way < L1_WAYS; way++) begin
      empty_ways[way] = usable_ways[way] && (line_valid[way] == '0);
    end
    victim = (|empty_ways) ? way_of(empty_ways & ~(empty_ways - 1'b1)) :
        plru_pick(plru_r[p1_set], usable_ways);
    alloc_new_line = !i_look_busy && !hit_any;
    way_ok = i_look_busy || hit_any || (|usable_ways);
    if (i_look_busy) begin
      alloc_way = i_look_way;
    end else if (hit_any) begin
      alloc_way = hit_way;
    end else begin
      alloc_way = victim;
    end
  end

  // P1 decision
  always_comb begin
    p1_alloc_try = p1_wg_load && !p1_hit && !i_look_merge;
    p1_read = p1_replay_r || p1_hit;
    read_way = p1_replay_r ? p1_rep_way_r : hit_way;
    read_conflict = i_wr_valid && ((i_wr_sectors & p1_sectors) != '0);
    // Only one MSHR of the tile may be blocked. A second one's fill could stall
    // the response port in front of the fill that unblocks the first.
    p1_stall = p1_alloc_try && (i_look_full || !i_mshr_free || !way_ok
                                || (i_look_busy && (|i_mshr_blocked)));
    p1_park = p1_valid_r && p1_stall;
    p1_hold = p1_valid_r && !p1_stall
           && ((p1_read && read_conflict) || ((p1_alloc_try || p1_forward) && i_xq_full));
    p1_fire = p1_valid_r && !p1_hold && !p1_stall;
    do_alloc = p1_fire && p1_alloc_try;
    // Only an allocation stalls. A read (hit or replay) waits only for a fill
    // write to the same sectors of any line, a merge never waits and a
    // forward waits only for the crossbar queue. We write each from its own
    // terms, so that no synthesis leaves them a path from the stall terms
    // that the unit's timing lacks.
    do_read = p1_valid_r && p1_read && !read_conflict;
    do_merge = p1_valid_r && p1_wg_load && !p1_hit && i_look_merge;
    do_forward = p1_valid_r && p1_forward && !i_xq_full;
    do_inval = do_forward || (p1_fire && p1_clear_r);
    do_retire = do_read && p1_replay_r && p1_rep_last_r;
  end

  // Valid bits: fills set, invalidations and victims clear, flash clears all
  always_comb begin
    valid_nxt = valid_r;
    if (i_wr_valid) begin
      valid_nxt[i_wr_set][i_wr_way] = valid_r[i_wr_set][i_wr_way] | i_wr_install;
    end
    if (do_inval) begin
      for (int unsigned way = 0; way < L1_WAYS; way++) begin
        if (tag_eq[way]) begin
          valid_nxt[p1_set][way] = valid_nxt[p1_set][way] & ~p1_sectors;
        end
      end
    end
    if (do_alloc && alloc_new_line) begin
      valid_nxt[p1_set][alloc_way] = '0;
    end
    if (i_flash_inval) begin
      valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      plru_r  <= '0;
    end else begin
      valid_r <= valid_nxt;
      if (do_alloc) begin
        plru_r[p1_set] <= plru_touch(plru_r[p1_set], alloc_way);
      end else if (p1_fire && p1_hit) begin
        plru_r[p1_set] <= plru_touch(plru_r[p1_set], hit_way);
      end
    end
  end

  // P2 into the line buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= do_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_read) begin
      p2_warp_r    <= p1_req_r.hdr.warp;
      p2_tag_r     <= p1_req_r.hdr.tag;
      p2_sectors_r <= p1_sectors;
      p2_err_r     <= p1_replay_r ? p1_rep_err_r : '0;
    end
  end

  assign o_clear_take   = clear_take;
  assign o_rep_take     = rep_take;
  assign o_look_laddr   = p1_laddr;
  assign o_look_missing = missing;
  assign o_p1_req       = p1_req_r;
  assign o_p1_epoch     = p1_epoch_r;
  assign o_p1_wg_load   = p1_wg_load;
  assign o_alloc        = do_alloc;
  assign o_merge        = do_merge;
  assign o_inval        = do_inval;
  assign o_forward      = do_forward;
  assign o_alloc_way    = alloc_way;
  assign o_retire       = do_retire;
  assign o_retire_idx   = p1_rep_idx_r;
  assign o_read         = do_read;
  assign o_read_set     = p1_set;
  assign o_read_way     = read_way;
  assign o_read_sectors = p1_sectors;
  assign o_p2_valid     = p2_valid_r;
  assign o_p2_warp      = p2_warp_r;
  assign o_p2_tag       = p2_tag_r;
  assign o_p2_sectors   = p2_sectors_r;
  assign o_p2_err       = p2_err_r;
  assign o_p1_busy      = p1_valid_r && !p1_replay_r && !p1_clear_r;
  assign o_p1_warp      = p1_req_r.hdr.warp;
  assign o_wait_busy    = park_valid_r;
  assign o_wait_warp    = park_hdr_r.warp;

`ifndef SYNTHESIS
  a_one_way_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r && !p1_replay_r |-> $onehot0(
      present
  ))
  else $error("rl_l1_lookup: line valid in two ways");

  a_own_way_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    do_alloc && !i_look_busy && hit_any |-> !i_look_reserved[hit_way])
  else $error("rl_l1_lookup: line held in a way reserved by another line");

  a_replay_no_side_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r && p1_replay_r |-> !do_alloc && !do_merge && !do_inval)
  else $error("rl_l1_lookup: replay changed MSHR state");

  a_new_line_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    do_alloc && alloc_new_line |-> !i_look_reserved[alloc_way])
  else $error("rl_l1_lookup: victim way reserved by an MSHR");

  a_clear_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r && p1_clear_r |-> p1_fire && !p1_wg_load && !do_forward)
  else $error("rl_l1_lookup: clear pass held in P1 or sent on");

  a_decisions_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    do_read == (p1_fire && p1_read) && do_forward == (p1_fire && p1_forward)
    && do_merge == (p1_fire && p1_wg_load && !p1_hit && i_look_merge)
    && do_retire == (p1_fire && p1_replay_r && p1_rep_last_r))
  else $error("rl_l1_lookup: read, merge, forward or retire decided apart from the P1 decision");

  a_clear_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear_valid |-> !rep_take && !park_take && !cu_take)
  else $error("rl_l1_lookup: request passed a waiting clear pass");

  a_one_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_park && park_valid_r))
  else $error("rl_l1_lookup: second request parked");

  a_park_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_park |-> p1_wg_load)
  else $error("rl_l1_lookup: parked request is not a workgroup load");

  a_park_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_valid_r |-> !cu_take)
  else $error("rl_l1_lookup: queue passed the parked request");
`endif

endmodule
