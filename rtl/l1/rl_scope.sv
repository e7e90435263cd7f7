// Scope engine of one L1 tile, placed between the request checks and the L1
// pipeline. Every warp counts its outstanding stores and atomics in two epochs,
// and a release flips the epoch and waits for the old one to drain and for
// the warp's older loads to be granted by their banks. Fences wait in a
// per-warp table and answer on the response slot, store-releases wait in a
// parking slot while younger requests flow, and acquires clear the L1.
module rl_scope
  import rl_pkg::*;
#(
    parameter int unsigned RELEASE_WAIT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Checked requests
    input  logic    i_req_valid,
    output logic    o_req_ready,
    input  cu_req_t i_req,

    // Towards the L1 pipeline
    output logic    o_req_valid,
    input  logic    i_req_ready,
    output cu_req_t o_req,
    output logic    o_req_epoch,

    // CU requests still in P1 or waiting in the park register
    input logic              i_p1_busy,
    input logic [WARP_W-1:0] i_p1_warp,
    input logic              i_wait_busy,
    input logic [WARP_W-1:0] i_wait_warp,

    // P1 events and bank grants for load ordering
    input logic                 i_push,
    input logic [   BANK_W-1:0] i_push_bank,
    input logic                 i_load_queued,
    input logic                 i_load_merged,
    input logic [   WARP_W-1:0] i_load_warp,
    input logic                 i_alloc,
    input logic [L1_MSHR_W-1:0] i_alloc_idx,
    input logic [L1_MSHR_W-1:0] i_merge_idx,
    input logic [   N_BANK-1:0] i_xreq_grant,

    // Crossbar beat waiting for the CU port
    input  logic              i_beat_valid,
    input  logic [WARP_W-1:0] i_beat_warp,
    input  logic [ TAG_W-1:0] i_beat_tag,
    input  logic              i_beat_last,
    input  logic              i_beat_take,
    output logic              o_beat_hold,

    // Beat leaving on the CU port
    input logic              i_cu_rsp_valid,
    input logic [WARP_W-1:0] i_cu_rsp_warp,
    input logic              i_cu_rsp_ack,
    input logic              i_cu_rsp_epoch,

    // Response slot shared with the checker's error beats
    input  logic    i_err_rsp_valid,
    output logic    o_err_rsp_ready,
    input  cu_rsp_t i_err_rsp,
    output logic    o_slot_valid,
    output cu_rsp_t o_slot_rsp,
    input  logic    i_slot_ready,

    output logic o_flash,

    // Clear of the sectors a parked release writes
    output logic                o_clear_valid,
    input  logic                i_clear_take,
    output logic [ LADDR_W-1:0] o_clear_laddr,
    output logic [N_SECTOR-1:0] o_clear_sectors,

    // Generation advance for system-scope acquires
    output logic o_sys_acq_req,
    input  logic i_sys_acq_done,

    output logic                      o_release_valid,
    output logic [RELEASE_WAIT_W-1:0] o_release_wait
);

  localparam int unsigned CNT_W = 8;
  localparam int unsigned LAP_W = 2;
  localparam int unsigned REACH_W = $clog2(2 * N_WARP);

  typedef enum logic [1:0] {
    ACQ_NONE,
    ACQ_DEVICE,
    ACQ_SYSTEM
  } acq_e;

  typedef enum logic [1:0] {
    SYS_IDLE,
    SYS_WAIT,
    SYS_PASS
  } sys_e;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [RELEASE_WAIT_W-1:0] stamp_t;
  typedef logic [RELEASE_WAIT_W:0] wait_t;
  typedef logic [LAP_W-1:0] lap_t;

  // Request decode
  logic    [       LADDR_W-1:0]              in_laddr;
  logic                                      in_fence;
  logic                                      in_release;
  logic                                      in_acquire;
  logic                                      in_park;
  logic                                      in_forward;
  acq_e                                      in_acq_kind;
  logic    [    WARP_IDX_W-1:0]              in_row;
  logic                                      in_pipe;
  logic                                      look_parked;
  logic                                      look_line;
  logic                                      stall;
  logic                                      in_take;
  logic                                      fence_take;
  logic                                      park_in;
  logic                                      forward_take;
  logic                                      forward_block;
  logic                                      mid_store_r;
  logic    [        N_WARP-1:0]              pipe_has;

  // Parked releases
  logic    [        N_WARP-1:0]              parked;
  logic    [        N_WARP-1:0]              park_epoch_r;
  logic    [        N_WARP-1:0]              park_acq_r;
  logic    [        N_WARP-1:0]              park_ready;
  logic                                      park_allow;
  logic                                      park_busy;
  logic                                      park_req_valid;
  cu_req_t                                   park_req;
  logic                                      park_take;
  logic                                      park_done;
  logic                                      park_sys;

  // Load ordering
  logic    [        N_WARP-1:0]              loads_clear;
  logic    [        N_WARP-1:0]              snap_clear;
  logic                                      event_busy;
  logic    [        WARP_W-1:0]              event_warp;
  logic                                      snap;

  // Epochs and acknowledgment counters
  logic    [        N_WARP-1:0]              epoch_r;
  count_t  [        N_WARP-1:0][        1:0] count_r;
  logic    [        N_WARP-1:0][        1:0] count_zero;
  logic                                      out_epoch;
  logic                                      count_inc;
  logic    [        WARP_W-1:0]              inc_warp;
  logic                                      inc_epoch;
  logic                                      count_dec;
  logic                                      count_same;
  count_t                                    inc_value;
  count_t                                    dec_value;
  logic                                      flip;

  // Fence table
  logic    [        N_WARP-1:0]              fence_valid_r;
  logic    [        N_WARP-1:0][  TAG_W-1:0] fence_tag_r;
  logic    [        N_WARP-1:0]              fence_release_r;
  logic    [        N_WARP-1:0]              fence_epoch_r;
  acq_e    [        N_WARP-1:0]              fence_acq_r;
  logic    [        N_WARP-1:0]              fence_sys_done_r;
  logic    [        N_WARP-1:0]              fence_go;
  logic    [        N_WARP-1:0]              fence_ready;
  logic    [        N_WARP-1:0]              sys_want;
  logic                                      fence_load;
  logic                                      fence_fire;
  logic                                      direct_go;
  logic                                      direct_fire;
  logic    [        WARP_W-1:0]              fence_pick;
  logic    [        N_WARP-1:0]              fence_after_r;
  logic    [        WARP_W-1:0]              rr_pick;
  logic                                      fence_rsp_valid_r;
  cu_rsp_t                                   fence_rsp_r;
  logic                                      fence_flash_r;

  // Express pick of a fence whose last older acknowledgment just left
  logic    [    WARP_IDX_W-1:0]              ack_row;
  logic                                      ack_zero;
  logic                                      zero_r;
  logic    [        WARP_W-1:0]              zero_warp_r;
  logic                                      zero_epoch_r;
  logic                                      express_wait;
  logic                                      express_late;
  logic                                      express_r;
  logic    [        WARP_W-1:0]              express_warp_r;
  logic    [        N_WARP-1:0]              express_below;
  logic    [        N_WARP-1:0]              express_skip;
  logic    [        N_WARP-1:0]              express_unsafe;
  logic                                      express_hit;
  logic    [        N_WARP-1:0][REACH_W-1:0] reach_r;

  // Clear pass of the last parked release
  logic                                      clear_valid_r;
  logic    [       LADDR_W-1:0]              clear_laddr_r;
  logic    [      N_SECTOR-1:0]              clear_sectors_r;

  // Acquire accesses waiting for their response
  logic    [        N_WARP-1:0]              acq_valid_r;
  logic    [        N_WARP-1:0]              acq_sys_r;
  logic    [        N_WARP-1:0][  TAG_W-1:0] acq_tag_r;
  logic                                      acq_set;
  logic    [        WARP_W-1:0]              acq_set_warp;
  logic                                      acq_set_sys;
  logic    [         TAG_W-1:0]              acq_set_tag;
  logic                                      beat_acq;
  logic                                      beat_sys;
  logic                                      beat_done;

  // Generation advance, one at a time
  sys_e                                      sys_state_r;
  logic                                      sys_for_rsp_r;
  logic    [        WARP_W-1:0]              sys_warp_r;
  logic    [        WARP_W-1:0]              sys_pick;
  logic    [        N_WARP-1:0]              sys_after_r;
  logic                                      sys_done;
  logic                                      sys_beat_turn;

  // Release wait
  stamp_t                                    now_r;
  stamp_t  [        N_WARP-1:0]              stamp_r;
  lap_t    [        N_WARP-1:0]              lap_r;
  logic                                      now_wrap;
  logic                                      fence_release_done;
  wait_t                                     fence_wait;
  wait_t                                     park_wait;
  logic    [RELEASE_WAIT_W-1:0]              fence_wait_sat;
  logic    [RELEASE_WAIT_W-1:0]              park_wait_sat;
  logic                                      release_valid_r;
  logic    [RELEASE_WAIT_W-1:0]              release_wait_r;

  // Wait capped at all ones
  function automatic logic [RELEASE_WAIT_W-1:0] saturate(input logic lapped,
                                                         input wait_t wait_cycles);
    return (lapped || wait_cycles[RELEASE_WAIT_W]) ? '1 : wait_cycles[RELEASE_WAIT_W-1:0];
  endfunction

  // Request decode
  always_comb begin
    in_laddr = i_req.hdr.addr[PADDR_W-1:LINE_OFF_W];
    in_row = warp_idx(i_req.hdr.warp);
    in_fence = (i_req.hdr.op == OP_FENCE);
    in_release = (i_req.hdr.sem == SEM_RELEASE) || (i_req.hdr.sem == SEM_ACQ_REL);
    in_acquire = ((i_req.hdr.sem == SEM_ACQUIRE) || (i_req.hdr.sem == SEM_ACQ_REL)) && (i_req.hdr.scope != SCOPE_WG);
    in_park = !in_fence && in_release;
    in_forward = !in_fence && !in_release;
    if (!in_acquire) begin
      in_acq_kind = ACQ_NONE;
    end else if (i_req.hdr.scope == SCOPE_SYSTEM) begin
      in_acq_kind = ACQ_SYSTEM;
    end else begin
      in_acq_kind = ACQ_DEVICE;
    end
  end

  // Requests of each warp still inside the L1 pipeline or not yet recorded
  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      pipe_has[warp] = (i_p1_busy && i_p1_warp == WARP_W'(warp))
                    || (i_wait_busy && i_wait_warp == WARP_W'(warp))
                    || (event_busy && event_warp == WARP_W'(warp));
    end
    in_pipe = pipe_has[in_row];
  end

  // Port stalls. A release waits at the port until its warp has nothing left
  // in P1 or the park register, so its snapshot holds every older load. Only
  // fences pass while the clear pass of a parked release waits to enter P0.
  always_comb begin
    forward_block = park_busy || (park_allow && (park_ready != '0));
    stall = (in_release && look_parked) || (!in_fence && look_line) || (in_park && in_pipe)
         || (in_forward && forward_block) || (!in_fence && clear_valid_r);
  end

  assign o_req_ready  = !stall && (!in_forward || i_req_ready);
  assign in_take      = i_req_valid && o_req_ready;
  assign fence_take   = in_take && in_fence;
  assign park_in      = in_take && in_park;
  assign forward_take = in_take && in_forward;

  // Output to the L1 pipeline, a released beat ahead of new requests
  always_comb begin
    o_req_valid = park_req_valid || (i_req_valid && in_forward && !stall);
    o_req       = park_req_valid ? park_req : i_req;
    out_epoch   = epoch_r[warp_idx(o_req.hdr.warp)];
    o_req_epoch = out_epoch;
  end

  assign park_take = park_req_valid && i_req_ready;

  // A released store must not split the beats of a store passing through
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_store_r <= 1'b0;
    end else if (forward_take) begin
      mid_store_r <= !i_req.last;
    end
  end

  assign park_allow = !mid_store_r;

  // Parked releases
  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      park_ready[warp] = parked[warp] && count_zero[warp][park_epoch_r[warp]] && snap_clear[warp];
    end
  end

  rl_scope_park u_park (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_park       (park_in),
      .i_park_beat  (i_req),
      .i_look_warp  (i_req.hdr.warp),
      .i_look_laddr (in_laddr),
      .o_look_parked(look_parked),
      .o_look_line  (look_line),
      .o_parked     (parked),
      .i_ready      (park_ready),
      .i_allow      (park_allow),
      .o_busy       (park_busy),
      .o_req_valid  (park_req_valid),
      .i_req_take   (park_take),
      .o_req        (park_req),
      .o_done       (park_done)
  );

  always_ff @(posedge i_clk) begin
    if (park_in && i_req.last) begin
      park_epoch_r[in_row] <= epoch_r[in_row];
      park_acq_r[in_row]   <= in_acquire;
    end
  end

  // Load ordering
  assign snap = park_in && i_req.last;

  rl_scope_order u_order (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_push),
      .i_push_bank  (i_push_bank),
      .i_load_queued(i_load_queued),
      .i_load_merged(i_load_merged),
      .i_load_warp  (i_load_warp),
      .i_alloc      (i_alloc),
      .i_alloc_idx  (i_alloc_idx),
      .i_merge_idx  (i_merge_idx),
      .i_grant      (i_xreq_grant),
      .i_snap       (snap),
      .i_snap_warp  (i_req.hdr.warp),
      .o_event_busy (event_busy),
      .o_event_warp (event_warp),
      .o_loads_clear(loads_clear),
      .o_snap_clear (snap_clear)
  );

  // Acknowledgment counters: one increment as a store or atomic enters the
  // pipeline, one decrement as its response leaves the CU port
  always_comb begin
    count_inc = (forward_take && i_req.last && (i_req.hdr.op == OP_STORE || i_req.hdr.op == OP_ATOMIC))
             || (park_take && park_req.last);
    inc_warp = o_req.hdr.warp;
    inc_epoch = out_epoch;
    count_dec = i_cu_rsp_valid && i_cu_rsp_ack;
    inc_value = count_r[inc_warp][inc_epoch] + 1'b1;
    dec_value = count_r[i_cu_rsp_warp][i_cu_rsp_epoch] - 1'b1;
    count_same = count_inc && count_dec && inc_warp == i_cu_rsp_warp && inc_epoch == i_cu_rsp_epoch;
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      for (int unsigned epoch = 0; epoch < 2; epoch++) begin
        count_zero[warp][epoch] = (count_r[warp][epoch] == '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      if (count_inc && !count_same) begin
        count_r[inc_warp][inc_epoch] <= inc_value;
      end
      if (count_dec && !count_same) begin
        count_r[i_cu_rsp_warp][i_cu_rsp_epoch] <= dec_value;
      end
    end
  end

  // Every release flips the epoch of its warp as it leaves the port
  assign flip = (fence_take && in_release) || (park_in && i_req.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else if (flip) begin
      epoch_r[in_row] <= !epoch_r[in_row];
    end
  end

  // Fence table
  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      fence_go[warp] = fence_valid_r[warp]
                    && (!fence_release_r[warp] || count_zero[warp][fence_epoch_r[warp]])
                    && ((!fence_release_r[warp] && fence_acq_r[warp] == ACQ_NONE)
                        || (loads_clear[warp] && !pipe_has[warp]));
      sys_want[warp] = fence_go[warp] && fence_acq_r[warp] == ACQ_SYSTEM && !fence_sys_done_r[warp];
      fence_ready[warp] = fence_go[warp] && (fence_acq_r[warp] != ACQ_SYSTEM || fence_sys_done_r[warp]);
    end
    fence_fire = (fence_ready != '0) && fence_load;
    rr_pick = warp_next(fence_ready, fence_after_r);
    fence_pick = express_hit ? express_warp_r : rr_pick;
  end

  // Direct pick. A fence that arrives with its conditions already met, while
  // no fence in the table is ready, is answered without entering the table.
  // It passes no ready fence, so the round robin and its budget are left as
  // they are, and the fence saves the cycle it would spend in the table.
  always_comb begin
    direct_go = fence_take && (in_acq_kind != ACQ_SYSTEM)
             && (!in_release || count_zero[in_row][epoch_r[in_row]])
             && ((!in_release && in_acq_kind == ACQ_NONE) || (loads_clear[in_row] && !in_pipe));
    direct_fire = direct_go && (fence_ready == '0) && fence_load;
  end

  // Express pick. An acknowledgment that takes the old-epoch counter of a
  // waiting release fence to zero makes that warp the pick of the next cycle,
  // ahead of the round robin. The pick then moves the round-robin pointer to
  // the express warp, which jumps over the ready fences between the pointer
  // and that warp. A ready fence may be jumped over only while it has been
  // passed no more often than there are warps between it and the express
  // warp, so no ready fence is passed more than N_WARP - 1 times. reach_r
  // holds the warp number plus one plus the answers picked since the fence
  // became ready.
  //
  // A fence that arrives with or just after its last older acknowledgment is
  // not in the table yet when the counter drops to zero, so the zeroing
  // acknowledgment is kept for one cycle and checked against the fence taken
  always_comb begin
    ack_row = warp_idx(i_cu_rsp_warp);
    ack_zero = count_dec && !count_same && (dec_value == '0);
    express_wait = ack_zero && fence_valid_r[ack_row] && fence_release_r[ack_row]
                && (fence_epoch_r[ack_row] == i_cu_rsp_epoch) && (fence_acq_r[ack_row] != ACQ_SYSTEM);
    express_late = fence_take && in_release && (in_acq_kind != ACQ_SYSTEM) && !direct_fire
                && ((ack_zero && (i_cu_rsp_warp == i_req.hdr.warp)
                     && (i_cu_rsp_epoch == epoch_r[in_row]))
                    || (zero_r && (zero_warp_r == i_req.hdr.warp)
                        && (zero_epoch_r == epoch_r[in_row])));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_r         <= 1'b0;
      zero_warp_r    <= '0;
      zero_epoch_r   <= 1'b0;
      express_r      <= 1'b0;
      express_warp_r <= '0;
    end else begin
      zero_r       <= ack_zero;
      zero_warp_r  <= i_cu_rsp_warp;
      zero_epoch_r <= i_cu_rsp_epoch;
      if (express_wait) begin
        express_r      <= 1'b1;
        express_warp_r <= i_cu_rsp_warp;
      end else if (express_late) begin
        express_r      <= 1'b1;
        express_warp_r <= i_req.hdr.warp;
      end else if (fence_fire && fence_pick == express_warp_r) begin
        express_r <= 1'b0;
      end
    end
  end

  // Jumped-over fences and their budget, from registers only
  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      express_below[warp] = WARP_W'(warp) < express_warp_r;
      if (fence_after_r[warp_idx(express_warp_r)]) begin
        express_skip[warp] = fence_after_r[warp] && express_below[warp];
      end else begin
        express_skip[warp] = fence_after_r[warp] || express_below[warp];
      end
      if (express_below[warp]) begin
        express_unsafe[warp] = express_skip[warp] && (reach_r[warp] > REACH_W'(express_warp_r));
      end else begin
        express_unsafe[warp] = express_skip[warp]
                            && (reach_r[warp] > REACH_W'(express_warp_r) + REACH_W'(N_WARP));
      end
    end
  end

  assign express_hit = express_r && fence_ready[warp_idx(
      express_warp_r
  )] && ((fence_ready & express_unsafe) == '0);

  always_ff @(posedge i_clk) begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      if (!i_rst_n || !fence_ready[warp] || (fence_fire && fence_pick == WARP_W'(warp))) begin
        reach_r[warp] <= REACH_W'(warp + 1);
      end else if (fence_fire) begin
        reach_r[warp] <= reach_r[warp] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_valid_r    <= '0;
      fence_sys_done_r <= '0;
      fence_after_r    <= '0;
    end else begin
      if (fence_fire) begin
        fence_valid_r[warp_idx(fence_pick)] <= 1'b0;
        fence_after_r                       <= warp_above(fence_pick);
      end
      if (sys_done && !sys_for_rsp_r) begin
        fence_sys_done_r[warp_idx(sys_warp_r)] <= 1'b1;
      end
      if (fence_take) begin
        fence_valid_r[in_row]    <= !direct_fire;
        fence_sys_done_r[in_row] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_take) begin
      fence_tag_r[in_row]     <= i_req.hdr.tag;
      fence_release_r[in_row] <= in_release;
      fence_epoch_r[in_row]   <= epoch_r[in_row];
      fence_acq_r[in_row]     <= in_acq_kind;
    end
  end

  // Fence response, held until the slot takes it. A new answer is picked
  // only into a free or departing register, and not while an error beat has
  // waited behind the departing answer, so the two alternate. Every input of
  // this gate is a register, which keeps it off the depth of the pick.
  always_comb begin
    if (fence_rsp_valid_r) begin
      fence_load = i_slot_ready && !i_err_rsp_valid;
    end else begin
      fence_load = i_slot_ready || !i_err_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_rsp_valid_r <= 1'b0;
      fence_flash_r     <= 1'b0;
    end else if (fence_fire) begin
      fence_rsp_valid_r <= 1'b1;
      fence_flash_r     <= fence_acq_r[warp_idx(fence_pick)] == ACQ_DEVICE;
    end else if (direct_fire) begin
      fence_rsp_valid_r <= 1'b1;
      fence_flash_r     <= in_acq_kind == ACQ_DEVICE;
    end else if (i_slot_ready) begin
      fence_rsp_valid_r <= 1'b0;
      fence_flash_r     <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_fire) begin
      fence_rsp_r.warp <= fence_pick;
      fence_rsp_r.tag  <= fence_tag_r[warp_idx(fence_pick)];
    end else if (direct_fire) begin
      fence_rsp_r.warp <= i_req.hdr.warp;
      fence_rsp_r.tag  <= i_req.hdr.tag;
    end
    if (fence_fire || direct_fire) begin
      fence_rsp_r.half <= 1'b0;
      fence_rsp_r.err  <= 1'b0;
      fence_rsp_r.last <= 1'b1;
      fence_rsp_r.data <= '0;
    end
  end

  assign o_slot_valid    = fence_rsp_valid_r || i_err_rsp_valid;
  assign o_slot_rsp      = fence_rsp_valid_r ? fence_rsp_r : i_err_rsp;
  assign o_err_rsp_ready = !fence_rsp_valid_r && i_slot_ready;

  // Acquire accesses: the last response beat clears the L1 as it is taken
  // for the CU port, after the generation advance at system scope
  always_comb begin
    park_sys = park_req.hdr.scope == SCOPE_SYSTEM;
    acq_set = (forward_take && i_req.last && in_acquire)
           || (park_take && park_req.last && park_acq_r[warp_idx(park_req.hdr.warp)]);
    acq_set_warp = o_req.hdr.warp;
    acq_set_tag = o_req.hdr.tag;
    acq_set_sys = park_req_valid ? park_sys : (i_req.hdr.scope == SCOPE_SYSTEM);
    beat_acq = i_beat_valid && i_beat_last && acq_valid_r[warp_idx(i_beat_warp)] &&
        (acq_tag_r[warp_idx(i_beat_warp)] == i_beat_tag);
    beat_sys = beat_acq && acq_sys_r[warp_idx(i_beat_warp)];
  end

  assign o_beat_hold = beat_sys && (sys_state_r != SYS_PASS);
  assign beat_done   = beat_acq && i_beat_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_valid_r <= '0;
    end else begin
      if (beat_done) begin
        acq_valid_r[warp_idx(i_beat_warp)] <= 1'b0;
      end
      if (acq_set) begin
        acq_valid_r[warp_idx(acq_set_warp)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (acq_set) begin
      acq_sys_r[warp_idx(acq_set_warp)] <= acq_set_sys;
      acq_tag_r[warp_idx(acq_set_warp)] <= acq_set_tag;
    end
  end

  // Generation advance. A held response beat goes first, because it stalls
  // every response of the tile while it waits, but not twice in a row while
  // a fence waits, so back-to-back load-acquires cannot hold the fence off.
  assign sys_done = (sys_state_r == SYS_WAIT) && i_sys_acq_done;
  assign sys_pick = warp_next(sys_want, sys_after_r);
  assign sys_beat_turn = beat_sys && (!sys_for_rsp_r || (sys_want == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sys_state_r   <= SYS_IDLE;
      sys_for_rsp_r <= 1'b0;
      sys_warp_r    <= '0;
      sys_after_r   <= '0;
    end else begin
      case (sys_state_r)
        SYS_IDLE: begin
          if (sys_beat_turn) begin
            sys_state_r   <= SYS_WAIT;
            sys_for_rsp_r <= 1'b1;
            sys_warp_r    <= i_beat_warp;
          end else if (sys_want != '0) begin
            sys_state_r   <= SYS_WAIT;
            sys_for_rsp_r <= 1'b0;
            sys_warp_r    <= sys_pick;
            sys_after_r   <= warp_above(sys_pick);
          end
        end
        SYS_WAIT: begin
          if (i_sys_acq_done) begin
            sys_state_r <= sys_for_rsp_r ? SYS_PASS : SYS_IDLE;
          end
        end
        SYS_PASS: begin
          if (beat_done) begin
            sys_state_r <= SYS_IDLE;
          end
        end
        default: sys_state_r <= SYS_IDLE;
      endcase
    end
  end

  assign o_sys_acq_req = (sys_state_r == SYS_WAIT);
  assign o_flash = (fence_rsp_valid_r && fence_flash_r && i_slot_ready) || sys_done
                || (beat_done && !beat_sys);

  // A parked release is a refresh point of the sectors it writes, but it
  // clears them itself only when it issues. Its clear pass goes through P1
  // right behind it instead, ahead of every access the port takes after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_valid_r <= 1'b0;
    end else if (park_in && i_req.last) begin
      clear_valid_r <= 1'b1;
    end else if (i_clear_take) begin
      clear_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_in && i_req.last) begin
      clear_laddr_r   <= in_laddr;
      clear_sectors_r <= i_req.hdr.sectors;
    end
  end

  assign o_clear_valid   = clear_valid_r;
  assign o_clear_laddr   = clear_laddr_r;
  assign o_clear_sectors = clear_sectors_r;

  // Release wait, from the cycle a release leaves the port to its response
  // or to its issue from the parking slot. Each warp counts the wraps of the
  // cycle count since its stamp, up to two. After two wraps the wait is past
  // the cap whatever the count reads, so no wait is reported modulo the count.
  always_comb begin
    fence_release_done = (fence_fire && fence_release_r[warp_idx(fence_pick)]) ||
        (direct_fire && in_release);
    fence_wait = {lap_r[warp_idx(fence_pick)][0], now_r} - {1'b0, stamp_r[warp_idx(fence_pick)]};
    park_wait = {lap_r[warp_idx(park_req.hdr.warp)][0], now_r} -
        {1'b0, stamp_r[warp_idx(park_req.hdr.warp)]};
    fence_wait_sat = direct_fire ? '0 : saturate(lap_r[warp_idx(fence_pick)][1], fence_wait);
    park_wait_sat = saturate(lap_r[warp_idx(park_req.hdr.warp)][1], park_wait);
  end

  assign now_wrap = (now_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r           <= '0;
      release_valid_r <= 1'b0;
      release_wait_r  <= '0;
    end else begin
      now_r           <= now_r + 1'b1;
      release_valid_r <= fence_release_done || park_done;
      if (fence_release_done && park_done) begin
        release_wait_r <= (fence_wait_sat > park_wait_sat) ? fence_wait_sat : park_wait_sat;
      end else if (fence_release_done) begin
        release_wait_r <= fence_wait_sat;
      end else begin
        release_wait_r <= park_wait_sat;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (flip) begin
      stamp_r[in_row] <= now_r;
    end
  end

  // Laps since the stamp, saturating at two
  always_ff @(posedge i_clk) begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      if (!i_rst_n) begin
        lap_r[warp] <= '0;
      end else if (flip && in_row == WARP_IDX_W'(warp)) begin
        lap_r[warp] <= {1'b0, now_wrap};
      end else if (now_wrap && !lap_r[warp][1]) begin
        lap_r[warp] <= lap_r[warp] + 1'b1;
      end
    end
  end

  assign o_release_valid = release_valid_r;
  assign o_release_wait  = release_wait_r;

`ifndef SYNTHESIS
  logic   in_warp_busy;
  logic   flip_into_zero;
  count_t inc_before;
  count_t dec_before;
  logic   fence_slot_free;

  assign in_warp_busy = fence_valid_r[in_row] || acq_valid_r[in_row]
                     || (fence_rsp_valid_r && fence_rsp_r.warp == i_req.hdr.warp);
  assign flip_into_zero = count_zero[in_row][!epoch_r[in_row]];
  assign inc_before = count_r[inc_warp][inc_epoch];
  assign dec_before = count_r[i_cu_rsp_warp][i_cu_rsp_epoch];
  assign fence_slot_free = !fence_valid_r[in_row];

  a_flip_into_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flip |-> flip_into_zero)
  else $error("rl_scope: epoch flipped into a counter that is not zero");

  // The CU issues nothing for a warp that waits on a fence or an acquire
  a_blocked_warp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> !in_warp_busy)
  else $error("rl_scope: request from a warp blocked by its fence or acquire");

  a_fence_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_take |-> fence_slot_free)
  else $error("rl_scope: second fence of one warp");

  a_count_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_inc |-> inc_before != '1)
  else $error("rl_scope: acknowledgment counter overflow");

  a_count_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_dec |-> dec_before != '0)
  else $error("rl_scope: acknowledgment without an outstanding store or atomic");

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(park_take && forward_take))
  else $error("rl_scope: released beat and new request in one cycle");

  a_split_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mid_store_r |-> !park_req_valid)
  else $error("rl_scope: released beat between the beats of a store");

  logic lap_over;

  always_comb begin
    lap_over = 1'b0;
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      lap_over |= (lap_r[warp] == '1);
    end
  end

  a_lap_saturated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lap_over)
  else $error("rl_scope: release wait lap count past two");

  a_sys_done_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sys_acq_done |-> o_sys_acq_req)
  else $error("rl_scope: generation advance done without a request");

  a_sys_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys_acq_req && !i_sys_acq_done |=> o_sys_acq_req)
  else $error("rl_scope: generation advance request dropped");

  a_hold_only_at_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sys_state_r == SYS_PASS) |-> beat_sys)
  else $error("rl_scope: advance done but the held beat is gone");

  a_held_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_hold |-> !i_beat_take)
  else $error("rl_scope: held response beat taken");

  // Slot handshake
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_valid && !i_slot_ready |=> o_slot_valid && $stable(
      o_slot_rsp
  ))
  else $error("rl_scope: slot beat changed before it was taken");

  a_fence_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_rsp_valid_r && !i_slot_ready |-> !fence_fire && !direct_fire)
  else $error("rl_scope: fence picked over an answer the slot has not taken");

  // A release completes only once every older store and atomic of its warp
  // is acknowledged: a fence answers, and a parked access issues, only with
  // the counter of the epoch it flipped away from at zero
  logic fence_old_zero;
  logic park_old_zero;

  assign fence_old_zero = count_zero[warp_idx(fence_pick)][fence_epoch_r[warp_idx(fence_pick)]];
  assign park_old_zero = count_zero[warp_idx(
      park_req.hdr.warp
  )][park_epoch_r[warp_idx(
      park_req.hdr.warp
  )]];

  a_fence_after_acks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_fire && fence_release_r[warp_idx(
      fence_pick
  )] |-> fence_old_zero)
  else $error("rl_scope: release fence answered with an older store unacknowledged");

  a_direct_after_acks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct_fire && in_release |-> count_zero[in_row][epoch_r[in_row]])
  else $error("rl_scope: release fence answered at once with an older store unacknowledged");

  a_direct_passes_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) direct_fire |-> !fence_fire)
  else $error("rl_scope: fence answered at once beside a ready fence of the table");

  a_park_after_acks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_req_valid |-> park_old_zero)
  else $error("rl_scope: parked release issued with an older store unacknowledged");

  // Express pick: only a ready fence, and no ready fence passed more than
  // N_WARP - 1 times
  a_express_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) express_hit |-> fence_valid_r[warp_idx(
      express_warp_r
  )] && fence_release_r[warp_idx(
      express_warp_r
  )])
  else $error("rl_scope: express pick of a warp without a waiting release fence");

  logic [N_WARP-1:0] over_budget;

  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      over_budget[warp] = fence_ready[warp] && (reach_r[warp] > REACH_W'(warp + N_WARP));
    end
  end

  a_fence_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) over_budget == '0)
  else $error("rl_scope: ready fence passed by more answers than there are other warps");
`endif

endmodule
