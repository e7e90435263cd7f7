// Shared widths, encodings and transfer types of Rillet-L2
package rl_pkg;

  // Cluster
  localparam int unsigned N_CU = 4;
  localparam int unsigned N_BANK = 4;
  localparam int unsigned N_DRAM = 2;
  localparam int unsigned CU_W = 2;
  localparam int unsigned BANK_W = 2;

  // Size sets. The default is the product. RL_LAYOUT keeps every structure,
  // stage, macro kind and datapath width but fewer entries, so that one tile or
  // one bank fits a layout run. RL_FORMAL is the smallest set in which requests
  // still collide, for proofs of single units. RL_FORMAL_FAIR gives it a third
  // warp, the fewest in which two warps can pass over a third.
`ifdef RL_FORMAL
`ifdef RL_FORMAL_FAIR
  localparam int unsigned N_WARP = 3;
`else
  localparam int unsigned N_WARP = 2;
`endif
  localparam int unsigned L1_SETS = 4;
  localparam int unsigned L1_MSHRS = 4;
  localparam int unsigned L1_MERGE = 2;
  localparam int unsigned L1_XQ_DEPTH = 2;
  localparam int unsigned L2_SETS = 4;
  localparam int unsigned L2_MSHRS = 4;
  localparam int unsigned L2_WB = 2;
  localparam int unsigned L2_REPLAY = 6;
  localparam int unsigned L2_PAYLOAD = 2;
  localparam int unsigned L2_WT = 2;
  localparam int unsigned XREQ_DEPTH = 2;
  localparam int unsigned XRSP_DEPTH = 2;
`elsif RL_LAYOUT
  localparam int unsigned N_WARP = 8;
  localparam int unsigned L1_SETS = 64;
  localparam int unsigned L1_MSHRS = 8;
  localparam int unsigned L1_MERGE = 4;
  localparam int unsigned L1_XQ_DEPTH = 2;
  localparam int unsigned L2_SETS = 16;
  localparam int unsigned L2_MSHRS = 16;
  localparam int unsigned L2_WB = 2;
  localparam int unsigned L2_REPLAY = 12;
  localparam int unsigned L2_PAYLOAD = 4;
  localparam int unsigned L2_WT = 4;
  localparam int unsigned XREQ_DEPTH = 4;
  localparam int unsigned XRSP_DEPTH = 6;
`else
  localparam int unsigned N_WARP = 48;
  localparam int unsigned L1_SETS = 64;
  localparam int unsigned L1_MSHRS = 32;
  localparam int unsigned L1_MERGE = 8;
  localparam int unsigned L1_XQ_DEPTH = 4;
  localparam int unsigned L2_SETS = 64;
  localparam int unsigned L2_MSHRS = 32;
  localparam int unsigned L2_WB = 4;
  localparam int unsigned L2_REPLAY = 48;
  localparam int unsigned L2_PAYLOAD = 4;
  localparam int unsigned L2_WT = 8;
  localparam int unsigned XREQ_DEPTH = 4;
  localparam int unsigned XRSP_DEPTH = 6;
`endif

  // Compute-unit port. The warp field keeps its width in every size set, and
  // WARP_IDX_W is what tables indexed by warp need.
  localparam int unsigned WARP_W = 6;
  localparam int unsigned WARP_IDX_W = (N_WARP > 1) ? $clog2(N_WARP) : 1;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned PADDR_W = 40;

  // Lines, sectors and beats
  localparam int unsigned LINE_BYTES = 128;
  localparam int unsigned LINE_OFF_W = 7;
  localparam int unsigned LADDR_W = PADDR_W - LINE_OFF_W;
  localparam int unsigned N_SECTOR = 4;
  localparam int unsigned SECTOR_BYTES = 32;
  localparam int unsigned SECTOR_W = SECTOR_BYTES * 8;
  localparam int unsigned N_HALF = 2;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEAT_W = BEAT_BYTES * 8;
  localparam int unsigned LINE_W = LINE_BYTES * 8;

  // L1
  localparam int unsigned L1_WAYS = 4;
  localparam int unsigned L1_SET_W = (L1_SETS > 1) ? $clog2(L1_SETS) : 1;
  localparam int unsigned L1_WAY_W = 2;
  localparam int unsigned L1_TAG_W = LADDR_W - L1_SET_W;
  localparam int unsigned L1_MSHR_W = (L1_MSHRS > 1) ? $clog2(L1_MSHRS) : 1;

  // L2 bank
  localparam int unsigned L2_WAYS = 16;
  localparam int unsigned L2_SET_W = (L2_SETS > 1) ? $clog2(L2_SETS) : 1;
  localparam int unsigned L2_WAY_W = 4;
  localparam int unsigned L2_TAG_W = LADDR_W - BANK_W - L2_SET_W;
  localparam int unsigned L2_MSHR_W = (L2_MSHRS > 1) ? $clog2(L2_MSHRS) : 1;
  localparam int unsigned L2_WB_W = (L2_WB > 1) ? $clog2(L2_WB) : 1;
  localparam int unsigned L2_PAYLOAD_W = (L2_PAYLOAD > 1) ? $clog2(L2_PAYLOAD) : 1;
  localparam int unsigned L2_GEN_W = 4;
  localparam int unsigned N_GEN = 1 << L2_GEN_W;
  localparam int unsigned L2_WORD_W = 3;
  localparam int unsigned L2_WT_CNT_W = $clog2(L2_WT + 1);
  localparam int unsigned L2_INIT_CYCLES = L2_SETS;

  // Crossbar queues
  localparam int unsigned XRSP_CNT_W = $clog2(XRSP_DEPTH + 1);
  localparam int unsigned XBAR_AGE_LIMIT = 16;

  // AXI memory and host ports
  localparam int unsigned AXI_ADDR_W = PADDR_W;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned DRAM_ID_W = 6;
  localparam int unsigned HOST_ID_W = 7;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef enum logic [2:0] {
    OP_LOAD   = 3'd0,
    OP_STORE  = 3'd1,
    OP_ATOMIC = 3'd2,
    OP_FENCE  = 3'd3
  } opcode_e;

  typedef enum logic [3:0] {
    AOP_ADD      = 4'd0,
    AOP_SMIN     = 4'd1,
    AOP_SMAX     = 4'd2,
    AOP_UMIN     = 4'd3,
    AOP_UMAX     = 4'd4,
    AOP_AND      = 4'd5,
    AOP_OR       = 4'd6,
    AOP_XOR      = 4'd7,
    AOP_XCHG     = 4'd8,
    AOP_CAS      = 4'd9,
    AOP_FADD32   = 4'd10,
    AOP_FADD16X2 = 4'd11
  } atomic_op_e;

  typedef enum logic [1:0] {
    SCOPE_WG     = 2'd0,
    SCOPE_DEVICE = 2'd1,
    SCOPE_SYSTEM = 2'd2
  } scope_e;

  typedef enum logic [1:0] {
    SEM_RELAXED = 2'd0,
    SEM_ACQUIRE = 2'd1,
    SEM_RELEASE = 2'd2,
    SEM_ACQ_REL = 2'd3
  } sem_e;

  typedef enum logic {
    ASIZE_32 = 1'b0,
    ASIZE_64 = 1'b1
  } atomic_size_e;

  // Request fields common to every beat of one request
  typedef struct packed {
    logic [WARP_W-1:0]   warp;
    logic [TAG_W-1:0]    tag;
    logic [2:0]          op;
    logic [3:0]          aop;
    logic                asize;
    logic [1:0]          scope;
    logic [1:0]          sem;
    logic [PADDR_W-1:0]  addr;
    logic [N_SECTOR-1:0] sectors;
  } cu_req_hdr_t;

  // One compute-unit request beat
  typedef struct packed {
    cu_req_hdr_t           hdr;
    logic                  half;
    logic                  last;
    logic [BEAT_BYTES-1:0] be;
    logic [BEAT_W-1:0]     data;
  } cu_req_t;

  // One compute-unit response beat
  typedef struct packed {
    logic [WARP_W-1:0] warp;
    logic [TAG_W-1:0]  tag;
    logic              half;
    logic              err;
    logic              last;
    logic [BEAT_W-1:0] data;
  } cu_rsp_t;

  // Who a crossbar request answers to: a CU request, or an L1 MSHR fill
  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [TAG_W-1:0]     tag;
    logic                 fill;
    logic [L1_MSHR_W-1:0] mshr;
    logic                 epoch;
  } xid_t;

  // Request fields common to every beat of one crossbar request
  typedef struct packed {
    xid_t                id;
    logic [2:0]          op;
    logic [3:0]          aop;
    logic                asize;
    logic [1:0]          scope;
    logic [1:0]          sem;
    logic [LADDR_W-1:0]  laddr;
    logic [N_SECTOR-1:0] sectors;
  } xreq_hdr_t;

  // One crossbar request beat; src is filled in by the crossbar
  typedef struct packed {
    xreq_hdr_t             hdr;
    logic [CU_W-1:0]       src;
    logic                  half;
    logic                  last;
    logic [BEAT_BYTES-1:0] be;
    logic [BEAT_W-1:0]     data;
  } xreq_t;

  // One crossbar response beat; dst selects the L1 tile
  typedef struct packed {
    xid_t              id;
    logic [2:0]        op;
    logic [CU_W-1:0]   dst;
    logic              half;
    logic              err;
    logic              last;
    logic [BEAT_W-1:0] data;
  } xrsp_t;

  // AXI channels as seen by one L2 bank or rl_sys
  typedef struct packed {
    logic [HOST_ID_W-1:0]  id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    logic [1:0]           resp;
  } axi_b_t;

  typedef struct packed {
    logic [HOST_ID_W-1:0]  id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  // Miss allocation from the bank pipeline to its MSHR file
  typedef struct packed {
    logic [LADDR_W-1:0]  laddr;
    logic [L2_WAY_W-1:0] way;
    logic [N_SECTOR-1:0] sectors;
    logic                wb;
    logic                window;
    logic [L2_GEN_W-1:0] gen;
  } l2_alloc_t;

  // Dirty victim line into its write-back entry
  typedef struct packed {
    logic [L2_WB_W-1:0]    idx;
    logic [LADDR_W-1:0]    laddr;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_W-1:0]     data;
  } l2_wb_data_t;

  // Completed fetch from the MSHR file into the bank pipeline
  typedef struct packed {
    logic [L2_MSHR_W-1:0] mshr;
    logic [LADDR_W-1:0]   laddr;
    logic [L2_WAY_W-1:0]  way;
    logic [N_SECTOR-1:0]  sectors;
    logic [N_SECTOR-1:0]  err;
    logic                 window;
    logic [L2_GEN_W-1:0]  gen;
    logic [LINE_W-1:0]    data;
  } l2_fill_t;

  // What a window store or atomic answers once its write-through completes.
  // An atomic's old value comes back in the lanes of its word.
  typedef struct packed {
    xid_t                 id;
    logic [2:0]           op;
    logic [CU_W-1:0]      dst;
    logic                 half;
    logic                 asize;
    logic [L2_WORD_W-1:0] word;
    logic [63:0]          old;
  } l2_wt_rsp_t;

  // Window store or atomic from the bank pipeline to its write-through unit
  typedef struct packed {
    logic [LADDR_W-1:0]    laddr;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_W-1:0]     data;
    l2_wt_rsp_t            rsp;
  } l2_wt_req_t;

  // Completed write-through, back to the bank pipeline's P0
  typedef struct packed {
    l2_wt_rsp_t rsp;
    logic       err;
  } l2_wt_ack_t;

  // Error causes reported to the status register
  typedef enum logic [2:0] {
    ERR_NONE      = 3'd0,
    ERR_MALFORMED = 3'd1,
    ERR_DRAM_READ = 3'd2,
    ERR_DRAM_WB   = 3'd3,
    ERR_HOST_READ = 3'd4,
    ERR_HOST_WR   = 3'd5
  } err_cause_e;

  typedef struct packed {
    logic [2:0]         cause;
    logic [PADDR_W-1:0] addr;
  } err_evt_t;

  // Bank of a line: the low two bits folded with every higher pair
  function automatic logic [BANK_W-1:0] bank_of(input logic [LADDR_W-1:0] laddr);
    logic [BANK_W-1:0] fold;
    fold = '0;
    for (int unsigned pair = 0; pair < LADDR_W / 2; pair++) begin
      fold ^= laddr[2*pair+:2];
    end
    fold ^= {1'b0, laddr[LADDR_W-1]};
    return fold;
  endfunction

  // Full line address from a bank index and the bank's set and tag
  function automatic logic [LADDR_W-1:0] laddr_of(input logic [BANK_W-1:0] bank,
                                                  input logic [L2_SET_W-1:0] set,
                                                  input logic [L2_TAG_W-1:0] tag);
    logic [LADDR_W-1:0] laddr;
    laddr = {tag, set, 2'b00};
    laddr[1:0] = bank ^ bank_of(laddr);
    return laddr;
  endfunction

  // Field extractors look at part of their argument by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [L2_SET_W-1:0] l2_set_of(input logic [LADDR_W-1:0] laddr);
    return laddr[BANK_W+:L2_SET_W];
  endfunction

  function automatic logic [L2_TAG_W-1:0] l2_tag_of(input logic [LADDR_W-1:0] laddr);
    return laddr[LADDR_W-1-:L2_TAG_W];
  endfunction

  function automatic logic [L1_SET_W-1:0] l1_set_of(input logic [LADDR_W-1:0] laddr);
    return laddr[L1_SET_W-1:0];
  endfunction

  function automatic logic [L1_TAG_W-1:0] l1_tag_of(input logic [LADDR_W-1:0] laddr);
    return laddr[LADDR_W-1-:L1_TAG_W];
  endfunction

  // Response beats of a load: one per half-line its sectors touch
  function automatic logic [1:0] beats_of(input logic [N_SECTOR-1:0] sectors);
    return 2'(|sectors[1:0]) + 2'(|sectors[3:2]);
  endfunction

  // Lowest to highest set sector, inclusive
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

  // Table row of a warp. The request checker refuses a warp past N_WARP.
  function automatic logic [WARP_IDX_W-1:0] warp_idx(input logic [WARP_W-1:0] warp);
    return warp[WARP_IDX_W-1:0];
  endfunction

  // Lowest warp set in a vector of warps
  function automatic logic [WARP_W-1:0] warp_first(input logic [N_WARP-1:0] warps);
    logic [WARP_W-1:0] idx;
    idx = '0;
    for (int unsigned k = N_WARP; k > 0; k--) begin
      if (warps[k-1]) begin
        idx = WARP_W'(k - 1);
      end
    end
    return idx;
  endfunction

  // Round robin: the first warp of ready above the last one served, else the
  // first of ready. The two encoders work side by side, so the pick is only a
  // multiplexer deeper than a fixed priority.
  function automatic logic [WARP_W-1:0] warp_next(input logic [N_WARP-1:0] ready,
                                                  input logic [N_WARP-1:0] after);
    return ((ready & after) != '0) ? warp_first(ready & after) : warp_first(ready);
  endfunction

  // Warps above the one just served, for the next round-robin pick
  function automatic logic [N_WARP-1:0] warp_above(input logic [WARP_W-1:0] warp);
    logic [N_WARP-1:0] mask;
    for (int unsigned k = 0; k < N_WARP; k++) begin
      mask[k] = WARP_W'(k) > warp;
    end
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
