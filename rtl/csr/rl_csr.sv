// APB registers of the cluster: window setup for rl_sys, the error log with
// its interrupt, and the event counters. An access is decoded in its setup
// cycle and answered from flops in its first access cycle. A write to WIN_CTRL
// is the exception: it raises o_window_hold and keeps PREADY low until rl_sys
// reports that no window fetch or write-through is outstanding.
module rl_csr
  import rl_pkg::*;
#(
    parameter int unsigned RELEASE_WAIT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // Error events and interrupt
    input  logic     [  N_CU-1:0] i_tile_err_valid,
    input  err_evt_t [  N_CU-1:0] i_tile_err,
    input  logic     [N_BANK-1:0] i_bank_err_valid,
    input  err_evt_t [N_BANK-1:0] i_bank_err,
    input  logic                  i_sys_err_valid,
    input  err_evt_t              i_sys_err,
    output logic                  o_irq,

    // Host window and system status. i_window_idle must be low in every cycle
    // in which a window fetch or write-through is outstanding or being issued,
    // including the cycle in which o_window_hold rises.
    output logic [ LADDR_W-1:0] o_window_base,
    output logic [ LADDR_W-1:0] o_window_limit,
    output logic                o_window_enable,
    output logic                o_window_hold,
    input  logic                i_window_idle,
    input  logic [L2_GEN_W-1:0] i_generation,
    input  logic [  N_BANK-1:0] i_sweep_active,
    input  logic                i_advance_wait,

    // Counted events
    input logic [  N_CU-1:0]                     i_cu_rsp_valid,
    input logic [N_DRAM-1:0]                     i_dram_r_beat,
    input logic [N_DRAM-1:0]                     i_dram_w_beat,
    input logic [N_BANK-1:0]                     i_atomic_done,
    input logic [  N_CU-1:0]                     i_release_valid,
    input logic [  N_CU-1:0][RELEASE_WAIT_W-1:0] i_release_wait
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_LIMIT_LO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_LIMIT_HI = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_GENERATION = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCRUB_STATUS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_CAUSE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CTRL = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_RELEASE_WAIT = 12'h170;

  // Project code "RL", version 1.0
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h524C_0100;

  // Fields
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned WIN_LO_W = APB_DATA_W - LINE_OFF_W;
  localparam int unsigned WIN_HI_W = LADDR_W - WIN_LO_W;
  localparam int unsigned ERR_ADDR_HI_W = PADDR_W - APB_DATA_W;
  localparam int unsigned CAUSE_W = $bits(err_cause_e);
  localparam int unsigned CAUSE_LO = 32'(ERR_MALFORMED);
  localparam int unsigned CAUSE_HI = 32'(ERR_HOST_WR);
  localparam int unsigned WIN_ENABLE_BIT = 0;
  localparam int unsigned CNT_CLEAR_BIT = 0;
  localparam int unsigned CNT_FREEZE_BIT = 1;
  localparam int unsigned ADVANCE_WAIT_BIT = 8;

  // Counters, each a pair of words from ADDR_COUNTER on
  localparam int unsigned CNT_CYCLES = 0;
  localparam int unsigned CNT_CU_RSP = CNT_CYCLES + 1;
  localparam int unsigned CNT_DRAM_R = CNT_CU_RSP + N_CU;
  localparam int unsigned CNT_DRAM_W = CNT_DRAM_R + N_DRAM;
  localparam int unsigned CNT_ATOMIC = CNT_DRAM_W + N_DRAM;
  localparam int unsigned N_COUNTER = CNT_ATOMIC + N_BANK;
  localparam int unsigned CNT_IDX_W = $clog2(N_COUNTER);
  localparam int unsigned CNT_HALF_W = APB_DATA_W;
  localparam int unsigned CNT_W = 2 * CNT_HALF_W;
  localparam int unsigned CNT_WORD_LSB = 2;
  localparam int unsigned CNT_IDX_LSB = 3;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_END = ADDR_COUNTER + APB_ADDR_W'(8 * N_COUNTER);

  // Error sources in priority order: tiles, banks, then rl_sys
  localparam int unsigned N_ERR_SRC = N_CU + N_BANK + 1;

  typedef logic [CAUSE_HI:CAUSE_LO] cause_bits_t;

  // Counter values and release waits
  logic [N_COUNTER-1:0][CNT_W-1:0] counter_value;
  logic [N_CU-1:0][RELEASE_WAIT_W-1:0] release_wait_r;
  logic [N_CU/2-1:0][RELEASE_WAIT_W-1:0] release_pair_r;

  function automatic logic [RELEASE_WAIT_W-1:0] max_of(input logic [RELEASE_WAIT_W-1:0] a,
                                                       input logic [RELEASE_WAIT_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // APB phases
  logic                             setup;
  logic                             access;
  logic                             done;
  logic                             write_ok;
  logic        [    APB_DATA_W-1:0] write_mask;

  // Decode
  logic                             mapped;
  logic                             read_only;
  logic                             window_reg;
  logic                             in_counters;
  logic        [     CNT_IDX_W-1:0] cnt_idx;
  logic                             cnt_high;
  logic        [    APB_DATA_W-1:0] read_word;
  logic        [    APB_DATA_W-1:0] merged_word;
  logic                             refused;
  logic                             hold_start;

  // Bus response
  logic        [    APB_DATA_W-1:0] prdata_r;
  logic                             pready_r;
  logic                             pslverr_r;
  logic                             hold_r;
  logic        [    CNT_HALF_W-1:0] shadow_r;

  // Writable state
  logic        [       LADDR_W-1:0] base_r;
  logic        [       LADDR_W-1:0] base_nxt;
  logic        [       LADDR_W-1:0] limit_r;
  logic        [       LADDR_W-1:0] limit_nxt;
  logic                             enable_r;
  logic                             enable_nxt;
  cause_bits_t                      irq_enable_r;
  cause_bits_t                      irq_enable_nxt;
  logic                             freeze_r;
  logic                             freeze_nxt;
  logic                             clear_r;
  logic                             clear_nxt;

  // System status
  logic        [      L2_GEN_W-1:0] generation_r;
  logic        [        N_BANK-1:0] sweep_active_r;
  logic                             advance_wait_r;

  // Error log
  logic        [     N_ERR_SRC-1:0] err_valid_r;
  err_evt_t    [     N_ERR_SRC-1:0] err_r;
  cause_bits_t                      event_bits;
  err_evt_t                         first_event;
  cause_bits_t                      status_clear;
  cause_bits_t                      status_kept;
  cause_bits_t                      status_r;
  cause_bits_t                      status_nxt;
  logic        [       CAUSE_W-1:0] first_cause_r;
  logic        [       CAUSE_W-1:0] first_cause_nxt;
  logic        [       PADDR_W-1:0] first_addr_r;
  logic        [       PADDR_W-1:0] first_addr_nxt;
  logic                             irq_r;

  // Counters
  logic        [     N_COUNTER-1:0] count_event;
  logic        [     N_COUNTER-1:0] count_event_r;
  logic        [     N_COUNTER-1:0] count_inc;
  logic        [RELEASE_WAIT_W-1:0] release_top;
  logic        [RELEASE_WAIT_W-1:0] release_max_r;

  // APB phases
  assign setup    = i_apb_psel && !i_apb_penable;
  assign access   = i_apb_psel && i_apb_penable;
  assign done     = access && pready_r;
  assign write_ok = done && i_apb_pwrite && !pslverr_r;

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      write_mask[8*lane+:8] = {8{i_apb_pstrb[lane]}};
    end
  end

  // Address decode and read view
  assign in_counters = (i_apb_paddr >= ADDR_COUNTER) && (i_apb_paddr < ADDR_COUNTER_END)
      && (i_apb_paddr[1:0] == 2'b00);
  assign cnt_idx = i_apb_paddr[CNT_IDX_LSB+:CNT_IDX_W];
  assign cnt_high = i_apb_paddr[CNT_WORD_LSB];

  always_comb begin
    read_word  = '0;
    mapped     = 1'b1;
    read_only  = 1'b0;
    window_reg = 1'b0;
    unique case (i_apb_paddr)
      ADDR_ID: begin
        read_word = ID_VALUE;
        read_only = 1'b1;
      end
      ADDR_WIN_BASE_LO: begin
        read_word  = {base_r[WIN_LO_W-1:0], LINE_OFF_W'(0)};
        window_reg = 1'b1;
      end
      ADDR_WIN_BASE_HI: begin
        read_word  = APB_DATA_W'(base_r[LADDR_W-1-:WIN_HI_W]);
        window_reg = 1'b1;
      end
      ADDR_WIN_LIMIT_LO: begin
        read_word  = {limit_r[WIN_LO_W-1:0], LINE_OFF_W'(0)};
        window_reg = 1'b1;
      end
      ADDR_WIN_LIMIT_HI: begin
        read_word  = APB_DATA_W'(limit_r[LADDR_W-1-:WIN_HI_W]);
        window_reg = 1'b1;
      end
      ADDR_WIN_CTRL: begin
        read_word[WIN_ENABLE_BIT] = enable_r;
      end
      ADDR_GENERATION: begin
        read_word = APB_DATA_W'(generation_r);
        read_only = 1'b1;
      end
      ADDR_SCRUB_STATUS: begin
        read_word[N_BANK-1:0]       = sweep_active_r;
        read_word[ADVANCE_WAIT_BIT] = advance_wait_r;
        read_only                   = 1'b1;
      end
      ADDR_ERR_STATUS: begin
        read_word[CAUSE_HI:CAUSE_LO] = status_r;
      end
      ADDR_ERR_CAUSE: begin
        read_word = APB_DATA_W'(first_cause_r);
        read_only = 1'b1;
      end
      ADDR_ERR_ADDR_LO: begin
        read_word = first_addr_r[APB_DATA_W-1:0];
        read_only = 1'b1;
      end
      ADDR_ERR_ADDR_HI: begin
        read_word = APB_DATA_W'(first_addr_r[PADDR_W-1-:ERR_ADDR_HI_W]);
        read_only = 1'b1;
      end
      ADDR_IRQ_ENABLE: begin
        read_word[CAUSE_HI:CAUSE_LO] = irq_enable_r;
      end
      ADDR_CNT_CTRL: begin
        read_word[CNT_FREEZE_BIT] = freeze_r;
      end
      ADDR_RELEASE_WAIT: begin
        read_word = APB_DATA_W'(release_max_r);
        read_only = 1'b1;
      end
      default: begin
        read_only = 1'b1;
        if (!in_counters) begin
          mapped = 1'b0;
        end else if (cnt_high) begin
          read_word = shadow_r;
        end else begin
          read_word = counter_value[cnt_idx][CNT_HALF_W-1:0];
        end
      end
    endcase
  end

  assign refused = !mapped || (i_apb_pwrite && (read_only || (window_reg && enable_r)));
  assign hold_start = setup && i_apb_pwrite && (i_apb_paddr == ADDR_WIN_CTRL)
      && i_apb_pstrb[WIN_ENABLE_BIT/8];

  // Bus response, loaded in the setup cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
      pready_r  <= 1'b0;
      hold_r    <= 1'b0;
    end else if (setup) begin
      prdata_r  <= (i_apb_pwrite || refused) ? '0 : read_word;
      pslverr_r <= refused;
      pready_r  <= !hold_start;
      hold_r    <= hold_start;
    end else if (done) begin
      pready_r <= 1'b0;
      hold_r   <= 1'b0;
    end else if (hold_r && i_window_idle) begin
      pready_r <= 1'b1;
    end
  end

  // The high word is taken in the same cycle as the low word it belongs to
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else if (setup && !i_apb_pwrite && in_counters && !cnt_high) begin
      shadow_r <= counter_value[cnt_idx][CNT_W-1-:CNT_HALF_W];
    end
  end

  assign o_apb_prdata  = prdata_r;
  assign o_apb_pready  = pready_r;
  assign o_apb_pslverr = pslverr_r;

  // Register writes
  always_comb begin
    merged_word    = (read_word & ~write_mask) | (i_apb_pwdata & write_mask);
    base_nxt       = base_r;
    limit_nxt      = limit_r;
    enable_nxt     = enable_r;
    irq_enable_nxt = irq_enable_r;
    freeze_nxt     = freeze_r;
    clear_nxt      = 1'b0;
    status_clear   = '0;
    if (write_ok) begin
      unique case (i_apb_paddr)
        ADDR_WIN_BASE_LO: begin
          base_nxt[WIN_LO_W-1:0] = merged_word[APB_DATA_W-1:LINE_OFF_W];
        end
        ADDR_WIN_BASE_HI: begin
          base_nxt[LADDR_W-1-:WIN_HI_W] = merged_word[WIN_HI_W-1:0];
        end
        ADDR_WIN_LIMIT_LO: begin
          limit_nxt[WIN_LO_W-1:0] = merged_word[APB_DATA_W-1:LINE_OFF_W];
        end
        ADDR_WIN_LIMIT_HI: begin
          limit_nxt[LADDR_W-1-:WIN_HI_W] = merged_word[WIN_HI_W-1:0];
        end
        ADDR_WIN_CTRL: begin
          enable_nxt = merged_word[WIN_ENABLE_BIT];
        end
        ADDR_ERR_STATUS: begin
          status_clear = i_apb_pwdata[CAUSE_HI:CAUSE_LO] & write_mask[CAUSE_HI:CAUSE_LO];
        end
        ADDR_IRQ_ENABLE: begin
          irq_enable_nxt = merged_word[CAUSE_HI:CAUSE_LO];
        end
        ADDR_CNT_CTRL: begin
          freeze_nxt = merged_word[CNT_FREEZE_BIT];
          clear_nxt  = i_apb_pwdata[CNT_CLEAR_BIT] && write_mask[CNT_CLEAR_BIT];
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r       <= '0;
      limit_r      <= '0;
      enable_r     <= 1'b0;
      irq_enable_r <= '0;
      freeze_r     <= 1'b0;
      clear_r      <= 1'b0;
    end else begin
      base_r       <= base_nxt;
      limit_r      <= limit_nxt;
      enable_r     <= enable_nxt;
      irq_enable_r <= irq_enable_nxt;
      freeze_r     <= freeze_nxt;
      clear_r      <= clear_nxt;
    end
  end

  assign o_window_base   = base_r;
  assign o_window_limit  = limit_r;
  assign o_window_enable = enable_r;
  assign o_window_hold   = hold_r;

  // System status inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      generation_r   <= '0;
      sweep_active_r <= '0;
      advance_wait_r <= 1'b0;
    end else begin
      generation_r   <= i_generation;
      sweep_active_r <= i_sweep_active;
      advance_wait_r <= i_advance_wait;
    end
  end

  // Error events, registered once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= '0;
      err_r       <= '0;
    end else begin
      err_valid_r <= {i_sys_err_valid, i_bank_err_valid, i_tile_err_valid};
      err_r       <= {i_sys_err, i_bank_err, i_tile_err};
    end
  end

  // Merge: every cause sets its bit, the lowest source gives the first error
  always_comb begin
    event_bits  = '0;
    first_event = '0;
    for (int src = N_ERR_SRC - 1; src >= 0; src--) begin
      if (err_valid_r[src]) begin
        first_event = err_r[src];
      end
    end
    for (int src = 0; src < N_ERR_SRC; src++) begin
      for (int cause = CAUSE_LO; cause <= CAUSE_HI; cause++) begin
        if (err_valid_r[src] && (32'(err_r[src].cause) == cause)) begin
          event_bits[cause] = 1'b1;
        end
      end
    end
  end

  // Sticky status and first-error capture
  assign status_kept = status_r & ~status_clear;
  assign status_nxt  = status_kept | event_bits;

  always_comb begin
    first_cause_nxt = first_cause_r;
    first_addr_nxt  = first_addr_r;
    if (status_kept == '0) begin
      if (event_bits != '0) begin
        first_cause_nxt = first_event.cause;
        first_addr_nxt  = first_event.addr;
      end else begin
        first_cause_nxt = ERR_NONE;
        first_addr_nxt  = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r      <= '0;
      first_cause_r <= ERR_NONE;
      first_addr_r  <= '0;
      irq_r         <= 1'b0;
    end else begin
      status_r      <= status_nxt;
      first_cause_r <= first_cause_nxt;
      first_addr_r  <= first_addr_nxt;
      irq_r         <= |(status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Counted events, registered once
  assign count_event = {i_atomic_done, i_dram_w_beat, i_dram_r_beat, i_cu_rsp_valid, 1'b1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_event_r <= '0;
    end else begin
      count_event_r <= count_event;
    end
  end

  assign count_inc = freeze_r ? '0 : count_event_r;

  for (genvar counter = 0; counter < N_COUNTER; counter++) begin : g_counter
    rl_csr_counter #(
        .HALF_W(CNT_HALF_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear_r),
        .i_inc  (count_inc[counter]),
        .o_value(counter_value[counter])
    );
  end

  // Longest release wait: inputs, pairs, then the running maximum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_wait_r <= '0;
      release_pair_r <= '0;
      release_max_r  <= '0;
    end else begin
      for (int cu = 0; cu < N_CU; cu++) begin
        release_wait_r[cu] <= i_release_valid[cu] ? i_release_wait[cu] : '0;
      end
      // Clear and freeze act here, where a counter takes the same event
      for (int pair = 0; pair < N_CU / 2; pair++) begin
        if (clear_r || freeze_r) begin
          release_pair_r[pair] <= '0;
        end else begin
          release_pair_r[pair] <= max_of(release_wait_r[2*pair], release_wait_r[2*pair+1]);
        end
      end
      if (clear_r) begin
        release_max_r <= '0;
      end else begin
        release_max_r <= release_top;
      end
    end
  end

  always_comb begin
    release_top = release_max_r;
    for (int pair = 0; pair < N_CU / 2; pair++) begin
      release_top = max_of(release_top, release_pair_r[pair]);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (RELEASE_WAIT_W <= APB_DATA_W)
    else $error("rl_csr: release wait wider than a register");
    assert (N_CU % 2 == 0)
    else $error("rl_csr: release wait pairs need an even number of CUs");
  end

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access)
  else $error("rl_csr: APB setup cycle not followed by an access cycle");

  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !pready_r |=> access && $stable(
      {i_apb_pwrite, i_apb_paddr, i_apb_pwdata, i_apb_pstrb}
  ))
  else $error("rl_csr: APB transfer changed while PREADY was low");

  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready)
  else $error("rl_csr: PREADY high during reset");

  a_hold_only_enable_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_r |-> access && i_apb_pwrite && (i_apb_paddr == ADDR_WIN_CTRL))
  else $error("rl_csr: window hold raised outside a WIN_CTRL write");

  a_enable_under_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_nxt != enable_r |-> hold_r)
  else $error("rl_csr: window enable changed without a hold");

  a_window_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r |=> $stable(
      base_r
  ) && $stable(
      limit_r
  ))
  else $error("rl_csr: window base or limit changed while enabled");

  logic [N_ERR_SRC-1:0] cause_known;

  always_comb begin
    for (int src = 0; src < N_ERR_SRC; src++) begin
      cause_known[src] = err_r[src].cause inside {[CAUSE_W'(CAUSE_LO) : CAUSE_W'(CAUSE_HI)]};
    end
  end

  a_cause_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_valid_r & ~cause_known) == '0)
  else $error("rl_csr: error event with a cause outside the status bits");

  a_first_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (status_r == '0) == (first_cause_r == ERR_NONE))
  else $error("rl_csr: first-error cause out of step with the status");

  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_irq == $past(
      |(status_r & irq_enable_r)
  ))
  else $error("rl_csr: interrupt does not follow status and enable");
`endif

endmodule
