// Parking slots for store-releases and release atomics, one per warp. The
// beats wait in a register file addressed by warp and half, the line address
// stays in flops for the port's conflict check. Once the scope engine marks a
// slot ready, we read its beats back in half order and offer them to the L1
// pipeline, re-reading each cycle until the pipeline takes the beat.
module rl_scope_park
  import rl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Beats of a release access leaving the request port
    input logic    i_park,
    input cu_req_t i_park_beat,

    // Conflict check of the next request
    input  logic [ WARP_W-1:0] i_look_warp,
    input  logic [LADDR_W-1:0] i_look_laddr,
    output logic               o_look_parked,
    output logic               o_look_line,

    output logic [N_WARP-1:0] o_parked,

    // Issue towards the L1 pipeline
    input  logic    [N_WARP-1:0] i_ready,
    input  logic                 i_allow,
    output logic                 o_busy,
    output logic                 o_req_valid,
    input  logic                 i_req_take,
    output cu_req_t              o_req,
    output logic                 o_done
);

  localparam int unsigned RAM_DEPTH = 2 << WARP_IDX_W;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [2:0]            op;
    logic [3:0]            aop;
    logic                  asize;
    logic [1:0]            scope;
    logic [1:0]            sem;
    logic [N_SECTOR-1:0]   sectors;
    logic                  half;
    logic                  last;
    logic [BEAT_BYTES-1:0] be;
    logic [BEAT_W-1:0]     data;
  } park_beat_t;

  localparam int unsigned RAM_W = $bits(park_beat_t);

  // Slot state
  logic       [    N_WARP-1:0]              parked_r;
  logic       [    N_WARP-1:0][LADDR_W-1:0] laddr_r;
  logic       [    N_WARP-1:0]              two_r;
  logic       [    N_WARP-1:0]              first_half_r;
  park_beat_t                               wr_beat;
  logic       [   LADDR_W-1:0]              park_laddr;
  logic       [WARP_IDX_W-1:0]              park_row;
  logic       [WARP_IDX_W-1:0]              look_row;

  // Issue
  logic                                     active_r;
  logic       [    WARP_W-1:0]              warp_r;
  logic                                     half_r;
  logic                                     data_r;
  logic                                     start;
  logic       [    WARP_W-1:0]              pick;
  logic       [    N_WARP-1:0]              after_r;
  logic                                     last_beat;
  logic                                     finish;
  logic                                     read;
  logic       [    WARP_W-1:0]              read_warp;
  logic                                     read_half;
  park_beat_t                               rd_beat;

  // Park
  always_comb begin
    park_laddr      = i_park_beat.hdr.addr[PADDR_W-1:LINE_OFF_W];
    park_row        = warp_idx(i_park_beat.hdr.warp);
    wr_beat.tag     = i_park_beat.hdr.tag;
    wr_beat.op      = i_park_beat.hdr.op;
    wr_beat.aop     = i_park_beat.hdr.aop;
    wr_beat.asize   = i_park_beat.hdr.asize;
    wr_beat.scope   = i_park_beat.hdr.scope;
    wr_beat.sem     = i_park_beat.hdr.sem;
    wr_beat.sectors = i_park_beat.hdr.sectors;
    wr_beat.half    = i_park_beat.half;
    wr_beat.last    = i_park_beat.last;
    wr_beat.be      = i_park_beat.be;
    wr_beat.data    = i_park_beat.data;
  end

  // Issue sequencer
  always_comb begin
    pick      = warp_next(i_ready, after_r);
    start     = !active_r && i_allow && (i_ready != '0);
    last_beat = !two_r[warp_idx(warp_r)] || half_r;
    finish    = data_r && i_req_take && last_beat;
    read      = start || (active_r && !finish);
    if (start) begin
      read_warp = pick;
      read_half = first_half_r[warp_idx(pick)];
    end else begin
      read_warp = warp_r;
      read_half = half_r || (data_r && i_req_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      data_r   <= 1'b0;
      warp_r   <= '0;
      half_r   <= 1'b0;
      after_r  <= '0;
    end else begin
      data_r <= read;
      if (start) begin
        active_r <= 1'b1;
        warp_r   <= pick;
        after_r  <= warp_above(pick);
        half_r   <= first_half_r[warp_idx(pick)];
      end else if (finish) begin
        active_r <= 1'b0;
      end else if (data_r && i_req_take) begin
        half_r <= 1'b1;
      end
    end
  end

  rl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_beats (
      .i_clk  (i_clk),
      .i_re   (read),
      .i_raddr({warp_idx(read_warp), read_half}),
      .o_rdata(rd_beat),
      .i_we   (i_park),
      .i_waddr({park_row, i_park_beat.half}),
      .i_wdata(wr_beat),
      .i_wmask('1)
  );

  always_comb begin
    o_req.hdr.warp    = warp_r;
    o_req.hdr.tag     = rd_beat.tag;
    o_req.hdr.op      = rd_beat.op;
    o_req.hdr.aop     = rd_beat.aop;
    o_req.hdr.asize   = rd_beat.asize;
    o_req.hdr.scope   = rd_beat.scope;
    o_req.hdr.sem     = rd_beat.sem;
    o_req.hdr.addr    = {laddr_r[warp_idx(warp_r)], {LINE_OFF_W{1'b0}}};
    o_req.hdr.sectors = rd_beat.sectors;
    o_req.half        = rd_beat.half;
    o_req.last        = rd_beat.last;
    o_req.be          = rd_beat.be;
    o_req.data        = rd_beat.data;
  end

  assign o_req_valid = data_r;
  assign o_busy      = active_r;
  assign o_done      = finish;

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
    end else begin
      if (i_park && i_park_beat.last) begin
        parked_r[park_row] <= 1'b1;
      end
      if (finish) begin
        parked_r[warp_idx(warp_r)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_park) begin
      laddr_r[park_row]      <= park_laddr;
      two_r[park_row]        <= (|i_park_beat.hdr.sectors[1:0]) && (|i_park_beat.hdr.sectors[3:2]);
      first_half_r[park_row] <= ~|i_park_beat.hdr.sectors[1:0];
    end
  end

  assign look_row      = warp_idx(i_look_warp);
  assign o_parked      = parked_r;
  assign o_look_parked = parked_r[look_row];
  assign o_look_line   = parked_r[look_row] && (laddr_r[look_row] == i_look_laddr);

`ifndef SYNTHESIS
  logic park_busy;
  logic take_warp_parked;

  assign park_busy        = parked_r[park_row];
  assign take_warp_parked = parked_r[warp_idx(warp_r)];

  a_one_release_per_warp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park |-> !park_busy)
  else $error("rl_scope_park: second release parked for one warp");

  a_ready_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ready & ~parked_r) == '0)
  else $error("rl_scope_park: empty slot marked ready");

  a_issue_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> take_warp_parked)
  else $error("rl_scope_park: issuing a slot that is not parked");

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_take |-> data_r)
  else $error("rl_scope_park: beat taken while none is offered");

  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_take |=> o_req_valid && $stable(
      o_req
  ))
  else $error("rl_scope_park: offered beat changed before it was taken");
`endif

endmodule
