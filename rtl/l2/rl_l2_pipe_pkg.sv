// Types and helpers shared by the L2 bank pipeline, its replay queue and its input
package rl_l2_pipe_pkg;

  import rl_pkg::*;

  localparam int unsigned RQ_IDX_W = $clog2(L2_REPLAY);
  localparam int unsigned RQ_CNT_W = $clog2(L2_REPLAY + 1);
  localparam int unsigned WAIT_IDX_W = (L2_MSHR_W > L2_WB_W) ? L2_MSHR_W : L2_WB_W;
  localparam int unsigned PLRU_W = L2_WAYS - 1;
  localparam int unsigned ROW_W = L2_SET_W + L2_WAY_W;
  localparam int unsigned SECTOR_BE_W = SECTOR_BYTES;
  localparam int unsigned N_WORD = SECTOR_BYTES / 4;
  localparam int unsigned WORD_IDX_W = $clog2(N_WORD);

  // Replay queue room needed before a new beat is taken: two beats in the
  // input FIFO and three new requests in P1 to P3 may still need an entry.
  localparam int unsigned RQ_MARGIN = 5;

  // Older passes a P2 pass is checked against, from the oldest to the youngest
  localparam int unsigned N_OLDER = 4;
  localparam int unsigned OLD_P6 = 0;
  localparam int unsigned OLD_P5 = 1;
  localparam int unsigned OLD_P4 = 2;
  localparam int unsigned OLD_P3 = 3;

  // Tag and state of one way
  typedef struct packed {
    logic [L2_TAG_W-1:0] tag;
    logic [N_SECTOR-1:0] valid;
    logic [N_SECTOR-1:0] full;
    logic [N_SECTOR-1:0] dirty;
    logic                window;
    logic [L2_GEN_W-1:0] gen;
  } l2_way_t;

  localparam int unsigned WAY_STATE_W = $bits(l2_way_t);
  localparam int unsigned TAG_ROW_W = L2_WAYS * WAY_STATE_W;

  // A request as the pipeline and the replay queue keep it. The word is the
  // 4-byte index of an atomic's word in its sector, taken from its byte mask.
  // A load or atomic that waits on a window fetch of the current generation
  // records that generation in served_gen, so it is served once from the fill
  // even if the generation advances before it replays.
  typedef struct packed {
    xreq_hdr_t               hdr;
    logic [CU_W-1:0]         src;
    logic [L2_PAYLOAD_W-1:0] pidx;
    logic [WORD_IDX_W-1:0]   word;
    logic                    served;
    logic [L2_GEN_W-1:0]     served_gen;
  } l2_desc_t;

  typedef enum logic [1:0] {
    WAIT_NONE,
    WAIT_MSHR,
    WAIT_WB,
    WAIT_RESOURCE
  } l2_wait_e;

  // A resource wait with this index waits for the end of the window hold, one
  // with index zero for any MSHR or write-back release
  localparam logic [WAIT_IDX_W-1:0] RES_HOLD = WAIT_IDX_W'(1);

  // P2 decision
  typedef enum logic [3:0] {
    ACT_NONE,
    ACT_FILL,
    ACT_RSP_ERR,
    ACT_REPLAY,
    ACT_LOAD_HIT,
    ACT_STORE,
    ACT_MISS,
    ACT_MERGE,
    ACT_ATOMIC,
    ACT_SCRUB,
    ACT_ACK
  } l2_act_e;

  // Array slots and response beats a pass reserves when it is issued
  typedef struct packed {
    logic [1:0]          beats;
    logic [N_SECTOR-1:0] rd_cols;
    logic                rd_bv;
    logic [N_SECTOR-1:0] wr_cols;
    logic                wr_bv;
    logic                writer;
  } l2_resv_t;

  // Issued pass in P1 and P2
  typedef struct packed {
    logic                 valid;
    logic                 fill;
    logic                 scrub;
    logic                 ack;
    logic                 queued;
    logic [RQ_IDX_W-1:0]  qidx;
    logic                 qerr;
    logic                 follow;
    l2_desc_t             desc;
    logic [L2_MSHR_W-1:0] mshr;
    logic [L2_WAY_W-1:0]  fill_way;
    logic [N_SECTOR-1:0]  fill_sectors;
    logic [N_SECTOR-1:0]  fill_err;
    l2_resv_t             resv;
  } l2_issue_t;

  // Decided pass in P3 to P5
  typedef struct packed {
    logic                  valid;
    l2_act_e               act;
    l2_desc_t              desc;
    logic                  queued;
    logic [RQ_IDX_W-1:0]   qidx;
    logic                  follow;
    logic                  writer;
    logic access;
    logic                  forward;
    logic [L2_WAY_W-1:0]   way;
    logic [N_SECTOR-1:0]   rd_cols;
    logic                  rd_bv;
    logic [N_SECTOR-1:0]   wr_cols;
    logic                  wr_bv;
    logic                  tw_valid;
    l2_way_t               tw_state;
    logic [N_SECTOR-1:0]   base_valid;
    logic [N_SECTOR-1:0]   base_full;
    logic                  evict;
    logic [LADDR_W-1:0]    victim_laddr;
    logic [N_SECTOR-1:0]   victim_full;
    logic [N_SECTOR-1:0]   victim_dirty;
    logic [L2_WB_W-1:0]    wb_idx;
    logic                  lru_touch;
    logic [1:0]            beats;
    logic [1:0]            credit_ret;
    l2_wait_e              wait_kind;
    logic [WAIT_IDX_W-1:0] wait_idx;
    logic [L2_MSHR_W-1:0]  mshr;
    logic [N_SECTOR-1:0]   fill_err;
    logic                  window;
    logic                  wt;
    logic [L2_WAYS-1:0]    scrub_ways;
  } l2_pass_t;

  // Tag state write, kept one cycle past P5 for the P2 bypass. A scrub pass
  // clears several ways of its set at once.
  typedef struct packed {
    logic                valid;
    logic [L2_SET_W-1:0] set;
    logic [L2_WAYS-1:0]  ways;
    l2_way_t             state;
  } l2_tag_wr_t;

  // Ways a pass writes in the tag array
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [L2_WAYS-1:0] tw_ways_of(input l2_pass_t pass);
    return (pass.act == ACT_SCRUB) ? pass.scrub_ways : (L2_WAYS'(1) << pass.way);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slots of a request; fills are handled by the pipeline itself
  function automatic l2_resv_t resv_of(input logic [2:0] op, input logic [N_SECTOR-1:0] sectors,
                                       input logic qerr);
    l2_resv_t resv;
    resv = '0;
    if (qerr) begin
      resv.beats = 2'd1;
    end else if (op == OP_LOAD) begin
      resv.beats   = beats_of(sectors);
      resv.rd_cols = sectors;
    end else if (op == OP_STORE) begin
      resv.beats   = 2'd1;
      resv.rd_cols = sectors;
      resv.rd_bv   = 1'b1;
      resv.wr_cols = sectors;
      resv.wr_bv   = 1'b1;
      resv.writer  = 1'b1;
    end else if (op == OP_ATOMIC) begin
      resv.beats   = 2'd1;
      resv.rd_cols = sectors;
      resv.wr_cols = sectors;
      resv.writer  = 1'b1;
    end else begin
      resv.beats = 2'd1;
    end
    return resv;
  endfunction

  // Two atomics on one word of one size within a line, so the younger can
  // take the older's result from the ALU register. The callers compare lines.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_word(input l2_desc_t older, input l2_desc_t younger);
    return (older.hdr.op == OP_ATOMIC) && (younger.hdr.op == OP_ATOMIC)
           && (older.hdr.sectors == younger.hdr.sectors) && (older.word == younger.word)
           && (older.hdr.asize == younger.hdr.asize);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tree pseudo-LRU: a node bit of one points the victim search right
  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits,
                                                   input logic [L2_WAY_W-1:0] way);
    logic        [PLRU_W-1:0] result;
    int unsigned              node;
    result = bits;
    node   = 0;
    for (int level = L2_WAY_W - 1; level >= 0; level--) begin
      result[node] = !way[level];
      node         = 2 * node + 1 + 32'(way[level]);
    end
    return result;
  endfunction

  // Follow the tree, turning away from subtrees without a candidate
  function automatic logic [L2_WAY_W-1:0] plru_pick(input logic [PLRU_W-1:0] bits,
                                                    input logic [L2_WAYS-1:0] cand);
    logic        [L2_WAY_W-1:0] way;
    int unsigned                node;
    way  = '0;
    node = 0;
    for (int level = L2_WAY_W - 1; level >= 0; level--) begin
      logic [L2_WAYS-1:0] left;
      logic [L2_WAYS-1:0] right;
      logic               dir;
      left  = '0;
      right = '0;
      for (int unsigned leaf = 0; leaf < L2_WAYS; leaf++) begin
        if ((leaf >> (level + 1)) == (32'(way) >> (level + 1))) begin
          if (leaf[level]) begin
            right[leaf] = cand[leaf];
          end else begin
            left[leaf] = cand[leaf];
          end
        end
      end
      dir = bits[node];
      if (dir && (right == '0)) begin
        dir = 1'b0;
      end else if (!dir && (left == '0)) begin
        dir = 1'b1;
      end
      way[level] = dir;
      node       = 2 * node + 1 + 32'(dir);
    end
    return way;
  endfunction

  function automatic logic [L2_WAY_W-1:0] first_way(input logic [L2_WAYS-1:0] ways);
    logic [L2_WAY_W-1:0] way;
    way = '0;
    for (int w = L2_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        way = L2_WAY_W'(w);
      end
    end
    return way;
  endfunction

endpackage
