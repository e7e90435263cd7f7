// L1 pipeline of one tile. P0 picks an MSHR replay or the next CU request and
// reads the tags, P1 compares tags and decides (hit, merge, allocate, or send
// to the crossbar with invalidation) and reads the data array for hits and
// replays, and P2 catches the array output in the response line buffer. A
// request that lacks a resource waits in P1, which stalls the request port.
module rl_l1_core
  import rl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Checked requests
    input  logic    i_req_valid,
    output logic    o_req_ready,
    input  cu_req_t i_req,
    input  logic    i_req_epoch,

    // Clears every valid bit and makes every pending MSHR sector stale
    input logic i_flash_inval,

    // Fixed-priority response slot
    input logic    i_slot_rsp_valid,
    input cu_rsp_t i_slot_rsp,

    output logic    o_cu_rsp_valid,
    output cu_rsp_t o_cu_rsp,
    output logic    o_cu_rsp_ack,
    output logic    o_cu_rsp_epoch,

    // Pipeline view for the scope engine
    output logic                 o_p1_busy,
    output logic [   WARP_W-1:0] o_p1_warp,
    output logic                 o_wait_busy,
    output logic [   WARP_W-1:0] o_wait_warp,
    output logic                 o_push,
    output logic [   BANK_W-1:0] o_push_bank,
    output logic                 o_load_queued,
    output logic                 o_load_merged,
    output logic [   WARP_W-1:0] o_load_warp,
    output logic                 o_alloc,
    output logic [L1_MSHR_W-1:0] o_alloc_idx,
    output logic [L1_MSHR_W-1:0] o_merge_idx,

    // Crossbar beat waiting for the CU port
    output logic              o_beat_valid,
    output logic [WARP_W-1:0] o_beat_warp,
    output logic [ TAG_W-1:0] o_beat_tag,
    output logic              o_beat_last,
    output logic              o_beat_take,
    input  logic              i_beat_hold,

    // Crossbar
    output logic               o_xreq_valid,
    output logic  [BANK_W-1:0] o_xreq_bank,
    output xreq_t              o_xreq,
    input  logic  [N_BANK-1:0] i_xreq_ready,
    input  logic               i_xrsp_valid,
    output logic               o_xrsp_ready,
    input  xrsp_t              i_xrsp
);

  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned RSP_AGE_LIMIT = 8;
  localparam int unsigned XQ_DEPTH = L1_XQ_DEPTH;
  localparam int unsigned XQ_CNT_W = $clog2(XQ_DEPTH + 1);
  localparam int unsigned XQ_W = $bits(xreq_t) + BANK_W;
  localparam int unsigned ROW_W = L1_SET_W + L1_WAY_W;
  localparam int unsigned TAG_ROW_W = L1_WAYS * L1_TAG_W;
  localparam int unsigned TAG_RAM_W = 128;
  localparam int unsigned RAM_ROWS = L1_SETS * L1_WAYS;

  typedef logic [L1_WAYS-1:0][L1_TAG_W-1:0] tag_row_t;
  typedef logic [2:0] plru_t;

  // Tile state in flops
  logic        [  L1_SETS-1:0][ L1_WAYS-1:0][N_SECTOR-1:0] valid_r;
  logic        [  L1_SETS-1:0][ L1_WAYS-1:0][N_SECTOR-1:0] valid_nxt;
  plru_t       [  L1_SETS-1:0]                             plru_r;

  // P0
  logic                                                    rep_valid;
  logic        [L1_MSHR_W-1:0]                             rep_idx;
  logic        [   WARP_W-1:0]                             rep_warp;
  logic        [    TAG_W-1:0]                             rep_tag;
  logic        [ N_SECTOR-1:0]                             rep_sectors;
  logic        [ N_SECTOR-1:0]                             rep_err;
  logic        [  LADDR_W-1:0]                             rep_laddr;
  logic        [ L1_WAY_W-1:0]                             rep_way;
  logic                                                    rep_last;
  logic                                                    rep_ok;
  logic                                                    rep_take;
  logic                                                    req_wants_rsp;
  logic                                                    rsp_room;
  logic        [RSP_CNT_W-1:0]                             rsp_count;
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
  logic        [  L1_WAYS-1:0]                             reserved;
  logic        [  L1_WAYS-1:0]                             usable_ways;
  logic        [  L1_WAYS-1:0]                             empty_ways;
  logic        [ L1_WAY_W-1:0]                             victim;
  logic        [ L1_WAY_W-1:0]                             alloc_way;
  logic                                                    alloc_new_line;
  logic                                                    way_ok;
  logic                                                    look_busy;
  logic        [ L1_WAY_W-1:0]                             look_way;
  logic                                                    look_merge;
  logic                                                    look_full;
  logic                                                    mshr_free;
  logic        [L1_MSHR_W-1:0]                             mshr_free_idx;
  logic                                                    p1_alloc_try;
  logic                                                    p1_hold;
  logic                                                    p1_stall;
  logic                                                    p1_park;
  logic                                                    p1_fire;
  logic                                                    do_alloc;
  logic                                                    do_merge;
  logic                                                    do_inval;
  logic                                                    do_retire;
  logic                                                    xq_push;
  logic                                                    xq_full;
  xreq_t                                                   xq_req;
  logic        [   BANK_W-1:0]                             xq_bank;
  logic        [     XQ_W-1:0]                             xq_head;
  logic                                                    xq_empty;
  logic                                                    xq_pop;
  // Fullness alone paces P1
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ XQ_CNT_W-1:0]                             xq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // P2
  logic                                                    p2_valid_r;
  logic        [   WARP_W-1:0]                             p2_warp_r;
  logic        [    TAG_W-1:0]                             p2_tag_r;
  logic        [ N_SECTOR-1:0]                             p2_sectors_r;
  logic        [ N_SECTOR-1:0]                             p2_err_r;
  logic        [ N_SECTOR-1:0][SECTOR_W-1:0]               ram_rdata;

  // Fill stage and MSHR state
  logic        [ L1_MSHRS-1:0]                             mshr_active;
  logic        [ L1_MSHRS-1:0]                             mshr_blocked;
  logic        [ L1_MSHRS-1:0][L1_SET_W-1:0]               mshr_set;
  logic        [ L1_MSHRS-1:0][L1_WAY_W-1:0]               mshr_way;
  logic        [ L1_MSHRS-1:0][N_SECTOR-1:0]               mshr_pending;
  logic        [ L1_MSHRS-1:0][N_SECTOR-1:0]               mshr_stale;
  logic                                                    wr_valid;
  logic        [L1_MSHR_W-1:0]                             wr_mshr;
  logic        [ L1_SET_W-1:0]                             wr_set;
  logic        [ L1_WAY_W-1:0]                             wr_way;
  logic        [ N_SECTOR-1:0]                             wr_sectors;
  logic        [ N_SECTOR-1:0]                             wr_err;
  logic        [ N_SECTOR-1:0]                             wr_install;
  logic        [ N_SECTOR-1:0][SECTOR_W-1:0]               wr_data;
  logic                                                    xrsp_rsp_valid;
  cu_rsp_t                                                 xrsp_rsp;
  logic                                                    xrsp_rsp_ack;
  logic                                                    xrsp_rsp_epoch;
  logic                                                    xrsp_rsp_take;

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

  // P0: replays first, then the parked request, then the queue. Every entry
  // into P1 reserves line buffer room.
  always_comb begin
    req_wants_rsp = (i_req.hdr.op == OP_LOAD) && (i_req.hdr.scope == SCOPE_WG);
    rsp_room = (32'(rsp_count) + 32'(p1_valid_r && p1_wants_rsp) + 32'(p2_valid_r)) < RSP_DEPTH;
    rep_ok = rep_valid && rsp_room;
    p1_open = !p1_valid_r || p1_fire || p1_park;
    rep_take = rep_ok && p1_open;
    park_take = park_valid_r && !rep_ok && rsp_room && p1_open;
    o_req_ready = !rep_ok && !park_valid_r && !p1_park && (rsp_room || !req_wants_rsp) && p1_open;
    cu_take = i_req_valid && o_req_ready;
    p0_req = i_req;
    if (park_valid_r) begin
      p0_req.hdr = park_hdr_r;
    end
    p0_epoch = park_valid_r ? park_epoch_r : i_req_epoch;
  end

  // Tags are read for the waiting request even when P1 holds, to keep the
  // hold decision off the register file enable.
  assign tag_re = (park_valid_r || i_req_valid) && !rep_ok;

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
    rep_req.hdr.warp    = rep_warp;
    rep_req.hdr.tag     = rep_tag;
    rep_req.hdr.op      = OP_LOAD;
    rep_req.hdr.scope   = SCOPE_WG;
    rep_req.hdr.sem     = SEM_RELAXED;
    rep_req.hdr.addr    = {rep_laddr, {LINE_OFF_W{1'b0}}};
    rep_req.hdr.sectors = rep_sectors;
    rep_req.last        = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r  <= 1'b0;
      p1_first_r  <= 1'b0;
      p1_replay_r <= 1'b0;
    end else begin
      if (rep_take || park_take || cu_take) begin
        p1_valid_r  <= 1'b1;
        p1_first_r  <= 1'b1;
        p1_replay_r <= rep_take;
      end else begin
        p1_first_r <= 1'b0;
        if (p1_fire || p1_park) begin
          p1_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rep_take) begin
      p1_req_r      <= rep_req;
      p1_epoch_r    <= 1'b0;
      p1_rep_idx_r  <= rep_idx;
      p1_rep_way_r  <= rep_way;
      p1_rep_err_r  <= rep_err;
      p1_rep_last_r <= rep_last;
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
      .i_raddr(l1_set_of(p0_req.hdr.addr[PADDR_W-1:LINE_OFF_W])),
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
    p1_forward   = !p1_replay_r && !p1_wg_load;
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
    usable_ways = ~reserved;
    for (int unsigned way = 0; way < L1_WAYS; way++) begin
      empty_ways[way] = usable_ways[way] && (line_valid[way] == '0);
    end
    victim = (|empty_ways) ? way_of(empty_ways & ~(empty_ways - 1'b1)) :
        plru_pick(plru_r[p1_set], usable_ways);
    alloc_new_line = !look_busy && !hit_any;
    way_ok = look_busy || hit_any || (|usable_ways);
    if (look_busy) begin
      alloc_way = look_way;
    end else if (hit_any) begin
      alloc_way = hit_way;
    end else begin
      alloc_way = victim;
    end
  end

  // P1 decision
  always_comb begin
    p1_alloc_try = p1_wg_load && !p1_hit && !look_merge;
    p1_read = p1_replay_r || p1_hit;
    read_way = p1_replay_r ? p1_rep_way_r : hit_way;
    read_conflict = wr_valid && ((wr_sectors & p1_sectors) != '0);
    // Only one MSHR of the tile may be blocked. A second one's fill could stall
    // the response port in front of the fill that unblocks the first.
    p1_stall = p1_alloc_try && (look_full || !mshr_free || !way_ok || (look_busy && |mshr_blocked));
    p1_park = p1_valid_r && p1_stall;
    p1_hold = p1_valid_r && !p1_stall
           && ((p1_read && read_conflict) || ((p1_alloc_try || p1_forward) && xq_full));
    p1_fire = p1_valid_r && !p1_hold && !p1_stall;
    do_alloc = p1_fire && p1_alloc_try;
    do_merge = p1_fire && p1_wg_load && !p1_hit && look_merge;
    do_inval = p1_fire && p1_forward;
    do_retire = p1_fire && p1_replay_r && p1_rep_last_r;
    xq_push = do_alloc || do_inval;
  end

  // Valid bits: fills set, invalidations and victims clear, flash clears all
  always_comb begin
    valid_nxt = valid_r;
    if (wr_valid) begin
      valid_nxt[wr_set][wr_way] = valid_r[wr_set][wr_way] | wr_install;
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

  rl_l1_mshr u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_look_laddr   (p1_laddr),
      .i_look_missing (missing),
      .o_look_busy    (look_busy),
      .o_look_way     (look_way),
      .o_look_merge   (look_merge),
      .o_look_full    (look_full),
      .o_look_reserved(reserved),
      .o_look_idx     (o_merge_idx),
      .o_free         (mshr_free),
      .o_free_idx     (mshr_free_idx),
      .i_alloc        (do_alloc),
      .i_merge        (do_merge),
      .i_inval        (do_inval),
      .i_warp         (p1_req_r.hdr.warp),
      .i_tag          (p1_req_r.hdr.tag),
      .i_sectors      (p1_sectors),
      .i_alloc_way    (alloc_way),
      .i_retire       (do_retire),
      .i_retire_idx   (p1_rep_idx_r),
      .i_flash        (i_flash_inval),
      .i_fill         (wr_valid),
      .i_fill_idx     (wr_mshr),
      .i_fill_sectors (wr_sectors),
      .i_fill_err     (wr_err),
      .o_active       (mshr_active),
      .o_blocked      (mshr_blocked),
      .o_set          (mshr_set),
      .o_way          (mshr_way),
      .o_pending      (mshr_pending),
      .o_stale        (mshr_stale),
      .o_rep_valid    (rep_valid),
      .o_rep_idx      (rep_idx),
      .o_rep_warp     (rep_warp),
      .o_rep_tag      (rep_tag),
      .o_rep_sectors  (rep_sectors),
      .o_rep_err      (rep_err),
      .o_rep_laddr    (rep_laddr),
      .o_rep_way      (rep_way),
      .o_rep_last     (rep_last),
      .i_rep_take     (rep_take)
  );

  // Crossbar request: a miss fetch, or the CU beat passed through
  always_comb begin
    xq_req              = '0;
    xq_req.hdr.id.warp  = p1_req_r.hdr.warp;
    xq_req.hdr.id.tag   = p1_req_r.hdr.tag;
    xq_req.hdr.id.fill  = p1_wg_load;
    xq_req.hdr.id.mshr  = p1_wg_load ? mshr_free_idx : '0;
    xq_req.hdr.id.epoch = p1_wg_load ? 1'b0 : p1_epoch_r;
    xq_req.hdr.op       = p1_req_r.hdr.op;
    xq_req.hdr.aop      = p1_req_r.hdr.aop;
    xq_req.hdr.asize    = p1_req_r.hdr.asize;
    xq_req.hdr.scope    = p1_req_r.hdr.scope;
    xq_req.hdr.sem      = p1_req_r.hdr.sem;
    xq_req.hdr.laddr    = p1_laddr;
    xq_req.hdr.sectors  = p1_wg_load ? missing : p1_sectors;
    xq_req.last         = 1'b1;
    if (p1_req_r.hdr.op != OP_LOAD) begin
      xq_req.half = p1_req_r.half;
      xq_req.last = p1_req_r.last;
      xq_req.be   = p1_req_r.be;
      xq_req.data = p1_req_r.data;
    end
    xq_bank = bank_of(p1_laddr);
  end

  rl_fifo #(
      .WIDTH(XQ_W),
      .DEPTH(XQ_DEPTH)
  ) u_xreq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (xq_push),
      .i_data ({xq_bank, xq_req}),
      .i_pop  (xq_pop),
      .o_data (xq_head),
      .o_empty(xq_empty),
      .o_full (xq_full),
      .o_count(xq_count)
  );

  assign o_xreq_valid = !xq_empty;
  assign {o_xreq_bank, o_xreq} = xq_head;
  assign xq_pop = o_xreq_valid && i_xreq_ready[o_xreq_bank];

  // Data array, one single-port macro per sector column, row {set, way}
  for (genvar column = 0; column < N_SECTOR; column++) begin : g_column
    logic             col_write;
    logic             col_read;
    logic [ROW_W-1:0] col_row;

    assign col_write = wr_valid && wr_sectors[column];
    assign col_read  = p1_fire && p1_read && p1_sectors[column];
    assign col_row   = col_write ? {wr_set, wr_way} : {p1_set, read_way};

    rl_ram_sp #(
        .DEPTH(RAM_ROWS),
        .WIDTH(SECTOR_W)
    ) u_data (
        .i_clk  (i_clk),
        .i_ce   (col_write || col_read),
        .i_we   (col_write),
        .i_addr (col_row),
        .i_wdata(wr_data[column]),
        .o_rdata(ram_rdata[column])
    );

`ifndef SYNTHESIS
    a_port_conflict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(col_write && col_read))
    else $error("rl_l1_core: read and write on one data column");
`endif
  end

  // P2 into the line buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_fire && p1_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_fire && p1_read) begin
      p2_warp_r    <= p1_req_r.hdr.warp;
      p2_tag_r     <= p1_req_r.hdr.tag;
      p2_sectors_r <= p1_sectors;
      p2_err_r     <= p1_replay_r ? p1_rep_err_r : '0;
    end
  end

  rl_l1_fill u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_xrsp_valid  (i_xrsp_valid),
      .o_xrsp_ready  (o_xrsp_ready),
      .i_xrsp        (i_xrsp),
      .i_mshr_active (mshr_active),
      .i_mshr_blocked(mshr_blocked),
      .i_mshr_set    (mshr_set),
      .i_mshr_way    (mshr_way),
      .i_mshr_pending(mshr_pending),
      .i_mshr_stale  (mshr_stale),
      .o_rsp_valid   (xrsp_rsp_valid),
      .o_rsp         (xrsp_rsp),
      .o_rsp_ack     (xrsp_rsp_ack),
      .o_rsp_epoch   (xrsp_rsp_epoch),
      .i_rsp_take    (xrsp_rsp_take),
      .o_wr_valid    (wr_valid),
      .o_wr_mshr     (wr_mshr),
      .o_wr_set      (wr_set),
      .o_wr_way      (wr_way),
      .o_wr_sectors  (wr_sectors),
      .o_wr_err      (wr_err),
      .o_wr_install  (wr_install),
      .o_wr_data     (wr_data)
  );

  rl_l1_rsp #(
      .DEPTH    (RSP_DEPTH),
      .AGE_LIMIT(RSP_AGE_LIMIT)
  ) u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slot_valid  (i_slot_rsp_valid),
      .i_slot        (i_slot_rsp),
      .i_xrsp_valid  (xrsp_rsp_valid),
      .i_xrsp        (xrsp_rsp),
      .i_xrsp_ack    (xrsp_rsp_ack),
      .i_xrsp_epoch  (xrsp_rsp_epoch),
      .i_xrsp_hold   (i_beat_hold),
      .o_xrsp_take   (xrsp_rsp_take),
      .i_push        (p2_valid_r),
      .i_push_warp   (p2_warp_r),
      .i_push_tag    (p2_tag_r),
      .i_push_sectors(p2_sectors_r),
      .i_push_err    (p2_err_r),
      .i_push_data   (ram_rdata),
      .o_count       (rsp_count),
      .o_cu_rsp_valid(o_cu_rsp_valid),
      .o_cu_rsp      (o_cu_rsp),
      .o_cu_rsp_ack  (o_cu_rsp_ack),
      .o_cu_rsp_epoch(o_cu_rsp_epoch)
  );

  // Pipeline view for the scope engine
  assign o_p1_busy     = p1_valid_r && !p1_replay_r;
  assign o_p1_warp     = p1_req_r.hdr.warp;
  assign o_wait_busy   = park_valid_r;
  assign o_wait_warp   = park_hdr_r.warp;
  assign o_push        = xq_push && xq_req.last;
  assign o_push_bank   = xq_bank;
  assign o_load_queued = do_alloc || (do_inval && p1_req_r.hdr.op == OP_LOAD);
  assign o_load_merged = do_merge;
  assign o_load_warp   = p1_req_r.hdr.warp;
  assign o_alloc       = do_alloc;
  assign o_alloc_idx   = mshr_free_idx;
  assign o_beat_valid  = xrsp_rsp_valid;
  assign o_beat_warp   = xrsp_rsp.warp;
  assign o_beat_tag    = xrsp_rsp.tag;
  assign o_beat_last   = xrsp_rsp.last;
  assign o_beat_take   = xrsp_rsp_take;

`ifndef SYNTHESIS
  a_xreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xreq_valid && !i_xreq_ready[o_xreq_bank] |=> o_xreq_valid && $stable(
      o_xreq
  ) && $stable(
      o_xreq_bank
  ))
  else $error("rl_l1_core: crossbar request changed before it was accepted");

  a_one_way_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r && !p1_replay_r |-> $onehot0(
      present
  ))
  else $error("rl_l1_core: line valid in two ways");

  a_own_way_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    do_alloc && !look_busy && hit_any |-> !reserved[hit_way])
  else $error("rl_l1_core: line held in a way reserved by another line");

  a_replay_no_side_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r && p1_replay_r |-> !do_alloc && !do_merge && !do_inval)
  else $error("rl_l1_core: replay changed MSHR state");

  a_new_line_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    do_alloc && alloc_new_line |-> !reserved[alloc_way])
  else $error("rl_l1_core: victim way reserved by an MSHR");

  a_one_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_park && park_valid_r))
  else $error("rl_l1_core: second request parked");

  a_park_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_park |-> p1_wg_load)
  else $error("rl_l1_core: parked request is not a workgroup load");

  a_park_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_valid_r |-> !cu_take)
  else $error("rl_l1_core: queue passed the parked request");

  a_line_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rsp_count) <= RSP_DEPTH)
  else $error("rl_l1_core: line buffer over its depth");
`endif

endmodule
