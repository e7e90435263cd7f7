// Request checks at the CU port of an L1 tile. Well-formed requests wait in a
// three-beat queue for the L1 pipeline, and every other request is answered
// here with one error beat. The first beat of a two-beat store sits at the
// queue tail, hidden from the pipeline, until its second beat has been checked,
// and it is taken back out if either beat is bad. A fence goes into a
// one-entry fence register instead when that is free. Once the requests of its
// own warp have left the queue, the register is offered ahead of the queue
// head, so the fence does not wait behind requests of other warps.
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
  localparam int unsigned PASS_LIMIT = N_WARP;
  localparam int unsigned PASS_W = $clog2(PASS_LIMIT + 1);

  typedef enum logic [1:0] {
    PEND_NONE,
    PEND_QUEUED,
    PEND_MALFORMED
  } pend_e;

  cu_req_hdr_t                  hdr;
  logic                         accept;
  logic                         init_r;

  logic                         is_load;
  logic                         is_store;
  logic                         is_atomic;
  logic                         is_fence;
  logic                         bad_hdr;
  logic                         bad_sem;
  logic                         bad_aop;
  logic                         bad_atomic;
  logic                         bad_lanes;
  logic                         bad_store_first;
  logic                         bad_store_second;
  logic        [BEAT_BYTES-1:0] lanes;
  logic                         both_halves;
  logic                         first_half;

  pend_e                        pend_r;
  pend_e                        pend_nxt;
  logic                         push;
  logic                         unpush;
  logic                         pop;
  logic                         wait_set;
  logic                         rsp_now;

  cu_req_t                      queue_r          [DEPTH];
  logic        [     PTR_W-1:0] wr_ptr_r;
  logic        [     PTR_W-1:0] rd_ptr_r;
  logic        [     CNT_W-1:0] count_r;
  logic                         tail_wait_r;

  logic        [     DEPTH-1:0] occupied;
  logic                         queue_valid;
  cu_req_t                      head;
  logic                         mid_store_r;
  logic                         mid_store_nxt;

  logic        [     DEPTH-1:0] own_r;
  logic        [     DEPTH-1:0] own_nxt;
  logic        [    PASS_W-1:0] pass_r;
  logic                         fence_room;
  logic                         fence_load;
  logic                         fence_take;
  logic                         fence_valid_r;
  logic                         fence_valid_nxt;
  logic                         fence_out_r;
  logic        [    WARP_W-1:0] fence_warp_r;
  logic        [     TAG_W-1:0] fence_tag_r;
  logic        [           1:0] fence_scope_r;
  logic        [           1:0] fence_sem_r;

  logic                         err_rsp_valid_r;
  cu_rsp_t                      err_rsp_r;
  logic                         err_valid_r;
  err_evt_t                     err_r;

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

  // Towards the pipeline, the fence register ahead of the queue head. The
  // select is a register, so the fence adds one multiplexer to the request
  // path. The fence is never offered between the two beats of a store.
  assign head = queue_r[rd_ptr_r];
  assign queue_valid = (count_r != '0) && !(tail_wait_r && count_r == CNT_W'(1));
  assign o_req_valid = fence_out_r || queue_valid;
  assign pop = queue_valid && !fence_out_r && i_req_ready;
  assign fence_take = fence_out_r && i_req_ready;

  // The register takes a new fence as the old one leaves. A queue head lets
  // at most PASS_LIMIT fences go ahead of it, then the register is not
  // refilled until the head has left.
  assign fence_room = (!fence_valid_r || fence_take) && (pass_r != PASS_W'(PASS_LIMIT));

  always_comb begin
    o_req = head;
    if (fence_out_r) begin
      o_req.hdr.warp  = fence_warp_r;
      o_req.hdr.tag   = fence_tag_r;
      o_req.hdr.op    = OP_FENCE;
      o_req.hdr.scope = fence_scope_r;
      o_req.hdr.sem   = fence_sem_r;
      o_req.half      = 1'b0;
      o_req.last      = 1'b1;
    end
  end

  // Queue entries of the fence's own warp, which it must not pass
  always_comb begin
    mid_store_nxt   = pop ? !head.last : mid_store_r;
    fence_valid_nxt = fence_load || (fence_valid_r && !fence_take);
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (fence_load) begin
        own_nxt[entry] = occupied[entry] && (queue_r[entry].hdr.warp == hdr.warp);
      end else begin
        own_nxt[entry] = own_r[entry];
      end
      if (pop && PTR_W'(entry) == rd_ptr_r) begin
        own_nxt[entry] = 1'b0;
      end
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
      fence_valid_r <= 1'b0;
      fence_out_r   <= 1'b0;
      own_r         <= '0;
      pass_r        <= '0;
    end else begin
      init_r        <= i_init_done;
      pend_r        <= pend_nxt;
      mid_store_r   <= mid_store_nxt;
      fence_valid_r <= fence_valid_nxt;
      fence_out_r   <= fence_valid_nxt && !mid_store_nxt && (own_nxt == '0);
      own_r         <= own_nxt;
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
  // a push keeps it there. This keeps the fence register's choice, which
  // depends on the scope engine taking the old fence, off the write enable.
  always_ff @(posedge i_clk) begin
    if (accept) begin
      queue_r[wr_ptr_r] <= i_cu_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_load) begin
      fence_warp_r  <= hdr.warp;
      fence_tag_r   <= hdr.tag;
      fence_scope_r <= hdr.scope;
      fence_sem_r   <= hdr.sem;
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

  // Fence register
  logic fence_warp_queued;

  always_comb begin
    fence_warp_queued = 1'b0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (occupied[entry] && queue_r[entry].hdr.warp == fence_warp_r) begin
        fence_warp_queued = 1'b1;
      end
    end
  end

  // The CU sends nothing of a warp behind its fence, so the marked entries
  // are exactly the queued requests of the fence's warp
  a_fence_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_valid_r |-> (own_r != '0) == fence_warp_queued)
  else $error("rl_l1_check: own-warp marks of the fence register out of step with the queue");

  a_fence_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_out_r |-> !fence_warp_queued)
  else $error("rl_l1_check: fence offered while a request of its warp is queued");

  a_fence_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_load |-> (!fence_valid_r || fence_take) && !push)
  else $error("rl_l1_check: fence written over a waiting fence");

  a_fence_outside_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_out_r |-> fence_valid_r && !mid_store_r)
  else $error("rl_l1_check: fence offered between the beats of a store");

  a_head_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_r <= PASS_W'(PASS_LIMIT))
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
    fence_valid_r && !mid_store_r && (own_r == '0) |-> fence_out_r)
  else $error("rl_l1_check: waiting fence not offered");
`endif

endmodule
