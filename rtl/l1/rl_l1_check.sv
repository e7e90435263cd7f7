// Request checks at the CU port of an L1 tile. Well-formed requests wait in a
// three-beat queue for the L1 pipeline, and every other request is answered
// here with one error beat. The first beat of a two-beat store sits at the
// queue tail, hidden from the pipeline, until its second beat has been checked,
// and it is taken back out if either beat is bad. A fence goes into one of
// five fence registers instead. Once the requests of its own warp have left
// the queue, the oldest such fence is offered ahead of the queue head, so a
// fence does not wait behind requests of other warps.
module rl_l1_check
  import rl_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_init_done,
    input  logic     i_cu_req_valid,
    output logic     o_cu_req_ready,
    input  cu_req_t  i_cu_req,
    output logic     o_req_valid,
    input  logic     i_req_ready,
    output cu_req_t  o_req,
    output logic     o_err_rsp_valid,
    input  logic     i_err_rsp_ready,
    output cu_rsp_t  o_err_rsp,
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int unsigned DEPTH = 3;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned CNT_W = 2;
  localparam int unsigned SECTOR_BYTES_W = 32;
  // Up to DEPTH fences wait for queued requests of their own warps. While the
  // engine takes every fence offered and no store is between its beats, at
  // most two others wait to be offered, so a new fence finds a free register.
  localparam int unsigned FENCE_REGS = DEPTH + 2;
  localparam int unsigned FENCE_W = $clog2(FENCE_REGS);
  localparam int unsigned PASS_LIMIT = N_WARP;
  localparam int unsigned PASS_MAX = PASS_LIMIT + FENCE_REGS;
  localparam int unsigned PASS_W = $clog2(PASS_MAX + 1);

  typedef enum logic [1:0] {
    PEND_NONE,
    PEND_QUEUED,
    PEND_MALFORMED
  } pend_e;

  cu_req_hdr_t                                  hdr;
  logic                                         accept;
  logic                                         init_r;

  logic                                         is_load;
  logic                                         is_store;
  logic                                         is_atomic;
  logic                                         is_fence;
  logic                                         bad_hdr;
  logic                                         bad_sem;
  logic                                         bad_aop;
  logic                                         bad_atomic;
  logic                                         bad_lanes;
  logic                                         bad_store_first;
  logic                                         bad_store_second;
  logic        [BEAT_BYTES-1:0]                 lanes;
  logic                                         both_halves;
  logic                                         first_half;

  pend_e                                        pend_r;
  pend_e                                        pend_nxt;
  logic                                         push;
  logic                                         unpush;
  logic                                         pop;
  logic                                         wait_set;
  logic                                         rsp_now;

  cu_req_t                                      queue_r          [DEPTH];
  logic        [     PTR_W-1:0]                 wr_ptr_r;
  logic        [     PTR_W-1:0]                 rd_ptr_r;
  logic        [     CNT_W-1:0]                 count_r;
  logic                                         tail_wait_r;

  logic        [     DEPTH-1:0]                 occupied;
  logic                                         queue_valid;
  cu_req_t                                      head;
  logic                                         mid_store_r;
  logic                                         mid_store_nxt;

  logic        [FENCE_REGS-1:0][     DEPTH-1:0] own_r;
  logic        [FENCE_REGS-1:0][     DEPTH-1:0] own_keep;
  logic        [FENCE_REGS-1:0][     DEPTH-1:0] own_pop;
  logic        [    PASS_W-1:0]                 pass_r;
  logic                                         fence_room;
  logic                                         fence_load;
  logic                                         fence_take;
  logic        [   FENCE_W-1:0]                 load_idx;
  logic        [FENCE_REGS-1:0]                 fence_load_one;
  logic        [FENCE_REGS-1:0]                 fence_held;
  logic        [FENCE_REGS-1:0]                 fence_valid_r;
  logic        [FENCE_REGS-1:0]                 fence_valid_nxt;
  logic        [FENCE_REGS-1:0][FENCE_REGS-1:0] fence_older_r;
  logic        [FENCE_REGS-1:0][FENCE_REGS-1:0] fence_older_nxt;
  logic        [FENCE_REGS-1:0]                 offer_keep;
  logic        [FENCE_REGS-1:0]                 offer_pop;
  logic                                         any_keep;
  logic                                         any_pop;
  logic        [   FENCE_W-1:0]                 sel_keep;
  logic        [   FENCE_W-1:0]                 sel_pop;
  logic                                         fence_out_r;
  logic                                         fence_out_nxt;
  logic        [   FENCE_W-1:0]                 fence_sel_r;
  logic        [   FENCE_W-1:0]                 fence_sel_nxt;
  logic        [FENCE_REGS-1:0][    WARP_W-1:0] fence_warp_r;
  logic        [FENCE_REGS-1:0][     TAG_W-1:0] fence_tag_r;
  logic        [FENCE_REGS-1:0][           1:0] fence_scope_r;
  logic        [FENCE_REGS-1:0][           1:0] fence_sem_r;

  logic                                         err_rsp_valid_r;
  cu_rsp_t                                      err_rsp_r;
  logic                                         err_valid_r;
  err_evt_t                                     err_r;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PTR_W-1:0] ptr_dec(input logic [PTR_W-1:0] ptr);
    return (ptr == '0) ? PTR_W'(DEPTH - 1) : ptr - 1'b1;
  endfunction

  // One naturally aligned word of the atomic's size inside its one sector
  function automatic logic atomic_word_ok(input logic [N_SECTOR-1:0] sectors, input logic half,
                                          input logic asize, input logic [BEAT_BYTES-1:0] be);
    logic [               1:0] sector;
    logic [SECTOR_BYTES_W-1:0] word_lanes;
    logic [    BEAT_BYTES-1:0] own_lanes;
    logic                      aligned;
    logic                      one_sector;
    sector = {sectors[3] | sectors[2], sectors[3] | sectors[1]};
    word_lanes = sector[0] ? be[BEAT_BYTES-1-:SECTOR_BYTES_W] : be[SECTOR_BYTES_W-1:0];
    own_lanes  = sector[0] ? {{SECTOR_BYTES_W{1'b1}}, {SECTOR_BYTES_W{1'b0}}}
                          : {{SECTOR_BYTES_W{1'b0}}, {SECTOR_BYTES_W{1'b1}}};
    aligned = 1'b0;
    for (int unsigned word = 0; word < 8; word++) begin
      if (!asize && word_lanes == (SECTOR_BYTES_W'(32'h0000_000F) << (4 * word))) begin
        aligned = 1'b1;
      end
      if (asize && word < 4 && word_lanes == (SECTOR_BYTES_W'(32'h0000_00FF) << (8 * word))) begin
        aligned = 1'b1;
      end
    end
    one_sector = (sectors != '0) && ((sectors & (sectors - 1'b1)) == '0);
    return one_sector && (half == sector[1]) && ((be & ~own_lanes) == '0) && aligned;
  endfunction

  assign hdr = i_cu_req.hdr;

  // Header checks
  always_comb begin
    is_load = (hdr.op == OP_LOAD);
    is_store = (hdr.op == OP_STORE);
    is_atomic = (hdr.op == OP_ATOMIC);
    is_fence = (hdr.op == OP_FENCE);

    bad_sem = (is_store && (hdr.sem == SEM_ACQUIRE || hdr.sem == SEM_ACQ_REL))
           || (is_load && (hdr.sem == SEM_RELEASE || hdr.sem == SEM_ACQ_REL))
           || (is_fence && hdr.sem == SEM_RELAXED);
    bad_aop = is_atomic && ((hdr.aop > AOP_FADD16X2)
           || (hdr.asize && (hdr.aop == AOP_FADD32 || hdr.aop == AOP_FADD16X2)));
    bad_hdr = (hdr.op > OP_FENCE) || (hdr.scope > SCOPE_SYSTEM) || (hdr.warp >= WARP_W'(N_WARP))
           || ((is_load || is_store || is_atomic) && hdr.sectors == '0) || bad_sem || bad_aop;
    bad_atomic = is_atomic && !atomic_word_ok(hdr.sectors, i_cu_req.half, hdr.asize, i_cu_req.be);
  end

  // Store framing and byte lanes
  always_comb begin
    both_halves = (|hdr.sectors[1:0]) && (|hdr.sectors[3:2]);
    first_half = ~|hdr.sectors[1:0];
    lanes = i_cu_req.half ? {{SECTOR_BYTES_W{hdr.sectors[3]}}, {SECTOR_BYTES_W{hdr.sectors[2]}}}
                          : {{SECTOR_BYTES_W{hdr.sectors[1]}}, {SECTOR_BYTES_W{hdr.sectors[0]}}};
    bad_lanes = (i_cu_req.be & ~lanes) != '0;
    bad_store_first = is_store && (bad_lanes || (i_cu_req.half != first_half)
                   || (i_cu_req.last == both_halves));
    bad_store_second = !is_store || bad_lanes || !i_cu_req.half || !i_cu_req.last;
  end

  // Occupied queue entries
  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      logic [PTR_W-1:0] offset;
      if (PTR_W'(entry) >= rd_ptr_r) begin
        offset = PTR_W'(entry) - rd_ptr_r;
      end else begin
        offset = PTR_W'(entry + DEPTH) - rd_ptr_r;
      end
      occupied[entry] = (CNT_W'(offset) < count_r);
    end
  end

  // Beat outcome
  assign accept = i_cu_req_valid && o_cu_req_ready;

  always_comb begin
    pend_nxt   = pend_r;
    push       = 1'b0;
    unpush     = 1'b0;
    wait_set   = 1'b0;
    rsp_now    = 1'b0;
    fence_load = 1'b0;
    if (accept) begin
      if (pend_r == PEND_NONE) begin
        if (is_store && !i_cu_req.last) begin
          if (bad_hdr || bad_store_first) begin
            pend_nxt = PEND_MALFORMED;
          end else begin
            pend_nxt = PEND_QUEUED;
            push     = 1'b1;
            wait_set = 1'b1;
          end
        end else if (bad_hdr || bad_store_first || bad_atomic) begin
          rsp_now = 1'b1;
        end else if (is_fence && fence_room) begin
          fence_load = 1'b1;
        end else begin
          push = 1'b1;
        end
      end else begin
        pend_nxt = PEND_NONE;
        if (pend_r == PEND_QUEUED && !bad_store_second) begin
          push = 1'b1;
        end else begin
          unpush  = (pend_r == PEND_QUEUED);
          rsp_now = 1'b1;
        end
      end
    end
  end

  // Ready only from registered state
  assign o_cu_req_ready = i_rst_n && init_r && (count_r != CNT_W'(DEPTH))
                       && (!err_rsp_valid_r || i_err_rsp_ready);

  // Towards the pipeline, a fence register ahead of the queue head. The
  // selects are registers, so the fence adds two multiplexers beside the
  // queue read. A fence is never offered between the two beats of a store.
  assign head = queue_r[rd_ptr_r];
  assign queue_valid = (count_r != '0) && !(tail_wait_r && count_r == CNT_W'(1));
  assign o_req_valid = fence_out_r || queue_valid;
  assign pop = queue_valid && !fence_out_r && i_req_ready;
  assign fence_take = fence_out_r && i_req_ready;

  // The lowest free register takes a new fence. Once PASS_LIMIT fences went
  // ahead of a queue head, none is refilled until the head has left, so at
  // most PASS_MAX fences pass it.
  always_comb begin
    load_idx = '0;
    for (int fence = FENCE_REGS - 1; fence >= 0; fence--) begin
      if (!fence_valid_r[fence]) begin
        load_idx = FENCE_W'(fence);
      end
    end
  end

  assign fence_room = (fence_valid_r != '1) && (pass_r < PASS_W'(PASS_LIMIT));

  always_comb begin
    o_req = head;
    if (fence_out_r) begin
      o_req.hdr.warp  = fence_warp_r[fence_sel_r];
      o_req.hdr.tag   = fence_tag_r[fence_sel_r];
      o_req.hdr.op    = OP_FENCE;
      o_req.hdr.scope = fence_scope_r[fence_sel_r];
      o_req.hdr.sem   = fence_sem_r[fence_sel_r];
      o_req.half      = 1'b0;
      o_req.last      = 1'b1;
    end
  end

  // Queue entries of each fence's own warp, which it must not pass, and the
  // age order of the fences. A new fence is younger than every other.
  always_comb begin
    for (int unsigned fence = 0; fence < FENCE_REGS; fence++) begin
      fence_load_one[fence] = fence_load && (load_idx == FENCE_W'(fence));
      fence_held[fence] = fence_load_one[fence] || fence_valid_r[fence];
      fence_valid_nxt[fence] = fence_held[fence] && !(fence_take && fence_sel_r == FENCE_W'(fence));
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (fence_load_one[fence]) begin
          own_keep[fence][entry] = occupied[entry] && (queue_r[entry].hdr.warp == hdr.warp);
        end else begin
          own_keep[fence][entry] = own_r[fence][entry];
        end
        own_pop[fence][entry] = own_keep[fence][entry] && (PTR_W'(entry) != rd_ptr_r);
      end
      for (int unsigned other = 0; other < FENCE_REGS; other++) begin
        if (fence_load_one[fence]) begin
          fence_older_nxt[fence][other] = 1'b0;
        end else if (fence_load_one[other]) begin
          fence_older_nxt[fence][other] = 1'b1;
        end else begin
          fence_older_nxt[fence][other] = fence_older_r[fence][other];
        end
      end
    end
  end

  // Next fence to offer, oldest first, once without and once with a pop of
  // the queue head. The engine's ready arrives late in the cycle, so it only
  // chooses between the two results and the fence on offer.
  always_comb begin
    for (int unsigned fence = 0; fence < FENCE_REGS; fence++) begin
      offer_keep[fence] = fence_held[fence] && (own_keep[fence] == '0)
                       && !(fence_out_r && fence_sel_r == FENCE_W'(fence));
      offer_pop[fence] = fence_held[fence] && (own_pop[fence] == '0);
    end
    any_keep = (offer_keep != '0);
    any_pop  = (offer_pop != '0);
    sel_keep = '0;
    sel_pop  = '0;
    for (int unsigned fence = 0; fence < FENCE_REGS; fence++) begin
      logic first_keep;
      logic first_pop;
      first_keep = offer_keep[fence];
      first_pop  = offer_pop[fence];
      for (int unsigned other = 0; other < FENCE_REGS; other++) begin
        if (fence_older_nxt[other][fence]) begin
          first_keep &= !offer_keep[other];
          first_pop &= !offer_pop[other];
        end
      end
      if (first_keep) begin
        sel_keep = FENCE_W'(fence);
      end
      if (first_pop) begin
        sel_pop = FENCE_W'(fence);
      end
    end
  end

  // An offered fence stays on offer until taken, and nothing leaves the
  // queue meanwhile
  always_comb begin
    mid_store_nxt = pop ? !head.last : mid_store_r;
    if (fence_out_r) begin
      fence_out_nxt = !fence_take || (any_keep && !mid_store_r);
      fence_sel_nxt = fence_take ? sel_keep : fence_sel_r;
    end else if (pop) begin
      fence_out_nxt = any_pop && head.last;
      fence_sel_nxt = sel_pop;
    end else begin
      fence_out_nxt = any_keep && !mid_store_r;
      fence_sel_nxt = sel_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r        <= 1'b0;
      pend_r        <= PEND_NONE;
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      count_r       <= '0;
      tail_wait_r   <= 1'b0;
      mid_store_r   <= 1'b0;
      fence_valid_r <= '0;
      fence_older_r <= '0;
      fence_out_r   <= 1'b0;
      fence_sel_r   <= '0;
      own_r         <= '0;
      pass_r        <= '0;
    end else begin
      init_r        <= i_init_done;
      pend_r        <= pend_nxt;
      mid_store_r   <= mid_store_nxt;
      fence_valid_r <= fence_valid_nxt;
      fence_older_r <= fence_older_nxt;
      fence_out_r   <= fence_out_nxt;
      fence_sel_r   <= fence_sel_nxt;
      own_r         <= pop ? own_pop : own_keep;
      if (pop) begin
        pass_r <= '0;
      end else if (fence_take && queue_valid) begin
        pass_r <= pass_r + 1'b1;
      end
      rd_ptr_r <= pop ? ptr_inc(rd_ptr_r) : rd_ptr_r;
      if (push) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end else if (unpush) begin
        wr_ptr_r <= ptr_dec(wr_ptr_r);
      end
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop) - CNT_W'(unpush);
      if (wait_set) begin
        tail_wait_r <= 1'b1;
      end else if (push || unpush) begin
        tail_wait_r <= 1'b0;
      end
    end
  end

  // Every accepted beat is written into the free entry at the tail, and only
  // a push keeps it there. This keeps the fence registers' choice, which
  // depends on the scope engine taking an old fence, off the write enable.
  always_ff @(posedge i_clk) begin
    if (accept) begin
      queue_r[wr_ptr_r] <= i_cu_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_load) begin
      fence_warp_r[load_idx]  <= hdr.warp;
      fence_tag_r[load_idx]   <= hdr.tag;
      fence_scope_r[load_idx] <= hdr.scope;
      fence_sem_r[load_idx]   <= hdr.sem;
    end
  end

  // Error beat and event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_rsp_valid_r <= 1'b0;
      err_valid_r     <= 1'b0;
    end else begin
      if (rsp_now) begin
        err_rsp_valid_r <= 1'b1;
      end else if (i_err_rsp_ready) begin
        err_rsp_valid_r <= 1'b0;
      end
      err_valid_r <= rsp_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_now) begin
      err_rsp_r.warp <= hdr.warp;
      err_rsp_r.tag  <= hdr.tag;
      err_rsp_r.half <= 1'b0;
      err_rsp_r.err  <= 1'b1;
      err_rsp_r.last <= 1'b1;
      err_rsp_r.data <= '0;
      err_r.cause    <= ERR_MALFORMED;
      err_r.addr     <= hdr.addr;
    end
  end

  assign o_err_rsp_valid = err_rsp_valid_r;
  assign o_err_rsp       = err_rsp_r;
  assign o_err_valid     = err_valid_r;
  assign o_err           = err_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r != CNT_W'(DEPTH))
  else $error("rl_l1_check: push into a full queue");

  a_unpush_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpush |-> tail_wait_r && count_r != '0)
  else $error("rl_l1_check: removing a beat that is not a held store beat");

  // The queue head stays until it is taken, but the fence register may be
  // offered in front of it for a cycle
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_valid && !pop |=> queue_valid && $stable(
      head
  ))
  else $error("rl_l1_check: request changed before it was taken");

  a_cu_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cu_req_valid && !o_cu_req_ready && init_r |=> i_cu_req_valid && $stable(
      i_cu_req
  ))
  else $error("rl_l1_check: CU request changed before it was accepted");

  a_one_error_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rsp_now && push))
  else $error("rl_l1_check: request both queued and answered with an error");

  // Fence registers
  logic [FENCE_REGS-1:0] fence_warp_queued;
  logic [FENCE_REGS-1:0] own_wrong;
  logic [FENCE_REGS-1:0] fence_ready_now;
  logic                  fence_same_warp;

  always_comb begin
    fence_same_warp = 1'b0;
    for (int unsigned fence = 0; fence < FENCE_REGS; fence++) begin
      fence_warp_queued[fence] = 1'b0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (occupied[entry] && queue_r[entry].hdr.warp == fence_warp_r[fence]) begin
          fence_warp_queued[fence] = 1'b1;
        end
      end
      own_wrong[fence] = fence_valid_r[fence] && ((own_r[fence] != '0) != fence_warp_queued[fence]);
      fence_ready_now[fence] = fence_valid_r[fence] && (own_r[fence] == '0);
      for (int unsigned other = fence + 1; other < FENCE_REGS; other++) begin
        if (fence_valid_r[fence] && fence_valid_r[other] && fence_warp_r[fence] == fence_warp_r[other]) begin
          fence_same_warp = 1'b1;
        end
      end
    end
  end

  // The CU sends nothing of a warp behind its fence, so the marked entries
  // are exactly the queued requests of the fence's warp
  a_fence_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_wrong == '0)
  else $error("rl_l1_check: own-warp marks of a fence register out of step with the queue");

  a_fence_one_per_warp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fence_same_warp)
  else $error("rl_l1_check: two fences of one warp in the fence registers");

  a_fence_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_out_r |-> !fence_warp_queued[fence_sel_r])
  else $error("rl_l1_check: fence offered while a request of its warp is queued");

  a_fence_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_load |-> !fence_valid_r[load_idx] && !push)
  else $error("rl_l1_check: fence written over a waiting fence");



  a_fence_outside_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_out_r |-> fence_valid_r[fence_sel_r] && !mid_store_r)
  else $error("rl_l1_check: fence offered between the beats of a store");

  a_head_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_take && queue_valid |-> pass_r < PASS_W'(PASS_MAX))
  else $error("rl_l1_check: queue head passed by too many fences");

  a_fence_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_out_r && !i_req_ready |=> fence_out_r && $stable(
      o_req.hdr.warp
  ) && $stable(
      o_req.hdr.tag
  ) && $stable(
      o_req.hdr.scope
  ) && $stable(
      o_req.hdr.sem
  ))
  else $error("rl_l1_check: fence changed before it was taken");

  a_fence_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fence_ready_now != '0) && !mid_store_r |-> fence_out_r)
  else $error("rl_l1_check: waiting fence not offered");
`endif

endmodule
