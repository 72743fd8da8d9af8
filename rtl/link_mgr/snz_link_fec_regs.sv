// =============================================================================
// snz_link_fec_regs.sv
// FEC mode counters and lane correction threshold
// =============================================================================

module snz_link_fec_regs
  import snz_link_pkg::*;
  import snz_fec_pkg::CODEWORDS;
  import snz_fec_pkg::SYMBOL_W;
  import snz_fec_pkg::SCORE_W;
  import snz_fec_pkg::fec_tx_event_t;
  import snz_fec_pkg::fec_rx_event_t;
#(
  parameter int unsigned LANES = 64
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Access from the bridge, decoded in the clock of the access
  input  logic                          i_access,
  input  logic                          i_write,
  input  logic [REG_ADDR_W-1:0]         i_addr,
  input  logic [31:0]                   i_wdata,
  input  logic [3:0]                    i_strb,
  output logic                          o_hit,
  output logic [31:0]                   o_rdata,

  // Event pulses
  input  fec_tx_event_t                 i_tx_event,
  input  fec_rx_event_t                 i_rx_event,
  input  logic                          i_mode_mismatch,
  input  logic                          i_lane_run,

  // Registered events for REPLAYS and the interrupt
  output logic [1:0]                    o_replays,
  output logic                          o_mode_mismatch,
  output logic                          o_lane_run,

  // Lane correction threshold
  output logic [SCORE_W-1:0]            o_lane_threshold
);

  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned COUNT_W      = LINK_COUNT_W;
  localparam int unsigned SYMBOL_CNT_W = $clog2(CODEWORDS + 1);
  localparam int unsigned FIRST_WORD   = 32'(REG_FEC_COUNT[7:2]);
  localparam int unsigned MAX_LANES    = 64;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  // The corrected symbols are sorted by lane before the capture, so the
  // counters add a registered increment of 0 to 4.
  logic [FEC_COUNTS-1:0]                     event_r;
  logic [LANES-1:0][SYMBOL_CNT_W-1:0]        symbol_inc_r;
  logic [1:0]                                replays_r;
  logic [FEC_COUNTS-1:0]                     fec_event;
  logic [LANES-1:0][SYMBOL_CNT_W-1:0]        symbol_inc;

  always_comb begin
    fec_event                              = '0;
    fec_event[CNT_CORRECTED_FLITS]         = i_rx_event.corrected_flit;
    fec_event[CNT_UNCORRECTABLE_FLITS]     = i_rx_event.uncorrectable_flit;
    fec_event[CNT_BAD_AFTER_CORRECTION]    = i_rx_event.bad_after_correction;
    fec_event[CNT_SELECTIVE_NAKS_SENT]     = i_tx_event.nak_sent;
    fec_event[CNT_SELECTIVE_NAKS_RECEIVED] = i_tx_event.nak_received;
    fec_event[CNT_NAKS_DROPPED]            = i_tx_event.nak_dropped;
    fec_event[CNT_FLITS_REPLAYED]          = i_tx_event.flit_replayed;
    fec_event[CNT_MODE_MISMATCHES]         = i_mode_mismatch;
    fec_event[CNT_LANE_CORRECTION_RUNS]    = i_lane_run;
  end

  always_comb begin
    symbol_inc = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < CODEWORDS; c++) begin
        if (i_rx_event.counted && i_rx_event.symbol_valid[c]
            && (i_rx_event.symbol_lane[c] == SYMBOL_W'(l))) begin
          symbol_inc[l] = symbol_inc[l] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r      <= '0;
      symbol_inc_r <= '0;
      replays_r    <= '0;
    end else begin
      event_r      <= fec_event;
      symbol_inc_r <= symbol_inc;
      replays_r    <= i_tx_event.replays;
    end
  end

  assign o_replays       = replays_r;
  assign o_mode_mismatch = event_r[CNT_MODE_MISMATCHES];
  assign o_lane_run      = event_r[CNT_LANE_CORRECTION_RUNS];

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [5:0] addr_word;
  logic       aligned;
  logic       hit_count;
  logic       hit_symbols;
  logic       hit_threshold;
  logic [3:0] count_index;

  assign addr_word     = i_addr[7:2];
  assign aligned       = (i_addr[1:0] == 2'd0);
  assign count_index   = 4'(addr_word - 6'(FIRST_WORD));
  assign hit_count     = aligned && (i_addr[11:8] == REG_FEC_COUNT[11:8])
                      && (32'(addr_word) >= FIRST_WORD) && (32'(addr_word) < FIRST_WORD + FEC_COUNTS);
  assign hit_symbols   = aligned && (i_addr[11:8] == REG_CORRECTED_SYMBOLS[11:8]);
  assign hit_threshold = (i_addr == REG_LANE_THRESH);
  assign o_hit         = hit_count || hit_symbols || hit_threshold;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Any write clears, whatever its data and strobes, and keeps the increment
  // of its own clock
  logic [FEC_COUNTS-1:0][COUNT_W-1:0] count_r;
  logic [LANES-1:0][COUNT_W-1:0]      symbol_count_r;
  logic [FEC_COUNTS-1:0]              count_clear;
  logic [LANES-1:0]                   symbol_clear;

  always_comb begin
    count_clear  = '0;
    symbol_clear = '0;
    if (i_access && i_write && hit_count) begin
      count_clear[count_index] = 1'b1;
    end
    if (i_access && i_write && hit_symbols) begin
      for (int l = 0; l < LANES; l++) begin
        if (addr_word == 6'(l)) begin
          symbol_clear[l] = 1'b1;
        end
      end
    end
  end

  // The top bits of the count are checked apart from the addition, so the
  // saturation does not wait for the carry out of the adder
  function automatic logic [COUNT_W-1:0] count_next(logic [COUNT_W-1:0] count,
                                                    logic [SYMBOL_CNT_W-1:0] inc, logic clear);
    logic               saturate;
    logic [COUNT_W-1:0] result;
    saturate = (&count[COUNT_W-1:SYMBOL_CNT_W])
            && ((SYMBOL_CNT_W + 1)'(count[SYMBOL_CNT_W-1:0]) + (SYMBOL_CNT_W + 1)'(inc)
                > (SYMBOL_CNT_W + 1)'(2 ** SYMBOL_CNT_W - 1));
    if (clear) begin
      result = COUNT_W'(inc);
    end else if (saturate) begin
      result = '1;
    end else begin
      result = count + COUNT_W'(inc);
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r        <= '0;
      symbol_count_r <= '0;
    end else begin
      for (int c = 0; c < FEC_COUNTS; c++) begin
        count_r[c] <= count_next(count_r[c], SYMBOL_CNT_W'(event_r[c]), count_clear[c]);
      end
      for (int l = 0; l < LANES; l++) begin
        symbol_count_r[l] <= count_next(symbol_count_r[l], symbol_inc_r[l], symbol_clear[l]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold
  // ---------------------------------------------------------------------------
  logic [SCORE_W-1:0] threshold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r <= LANE_THRESH_RESET;
    end else if (i_access && i_write && hit_threshold) begin
      for (int b = 0; b < SCORE_W / 8; b++) begin
        if (i_strb[b]) begin
          threshold_r[8*b+:8] <= i_wdata[8*b+:8];
        end
      end
    end
  end

  assign o_lane_threshold = threshold_r;

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  // Lanes that the build does not have read as zero
  logic [MAX_LANES-1:0][COUNT_W-1:0] symbol_count_wide;

  assign symbol_count_wide = (MAX_LANES * COUNT_W)'(symbol_count_r);

  always_comb begin
    o_rdata = '0;
    if (hit_count) begin
      o_rdata = count_r[count_index];
    end else if (hit_symbols) begin
      o_rdata = symbol_count_wide[addr_word];
    end else if (hit_threshold) begin
      o_rdata = 32'(threshold_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_fec_regs_one_clear_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({count_clear, symbol_clear}));

  snz_fec_regs_one_hit_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({hit_count, hit_symbols, hit_threshold}));

  // Counted flits only carry corrected symbols, on lanes of the build
  snz_fec_regs_symbols_counted_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rx_event.symbol_valid != '0) |-> i_rx_event.counted);

  snz_fec_regs_outcome_counted_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_event.corrected_flit || i_rx_event.uncorrectable_flit || i_rx_event.bad_after_correction
    |-> i_rx_event.counted);

  snz_fec_regs_one_outcome_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({i_rx_event.corrected_flit, i_rx_event.uncorrectable_flit,
              i_rx_event.bad_after_correction}));

  snz_fec_regs_replays_range_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_event.replays != 2'd3);

  for (genvar c = 0; c < CODEWORDS; c++) begin : g_codeword_a
    snz_fec_regs_lane_in_build_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_event.symbol_valid[c] |-> (32'(i_rx_event.symbol_lane[c]) < LANES));
  end

  // Every corrected symbol of a counted flit lands on exactly one lane
  logic [31:0] symbol_total;
  logic [31:0] symbol_expected;

  always_comb begin
    symbol_total = '0;
    for (int l = 0; l < LANES; l++) begin
      symbol_total = symbol_total + 32'(symbol_inc[l]);
    end
    symbol_expected = i_rx_event.counted ? 32'($countones(i_rx_event.symbol_valid)) : '0;
  end

  snz_fec_regs_symbol_total_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    symbol_total == symbol_expected);

  for (genvar c = 0; c < FEC_COUNTS; c++) begin : g_count_a
    snz_fec_regs_clear_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_clear[c] |=> (count_r[c] == COUNT_W'($past(event_r[c]))));

    snz_fec_regs_count_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !count_clear[c] && (count_r[c] != '1) |=>
        (count_r[c] == $past(count_r[c]) + COUNT_W'($past(event_r[c]))));

    snz_fec_regs_saturate_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !count_clear[c] && (count_r[c] == '1) |=> (count_r[c] == '1));
  end

  for (genvar l = 0; l < LANES; l++) begin : g_symbol_a
    snz_fec_regs_symbol_clear_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      symbol_clear[l] |=> (symbol_count_r[l] == COUNT_W'($past(symbol_inc_r[l]))));

    snz_fec_regs_symbol_count_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !symbol_clear[l] |=>
        (33'(symbol_count_r[l]) == ((33'($past(symbol_count_r[l])) + 33'($past(symbol_inc_r[l]))
                                     > 33'(32'hFFFF_FFFF))
                                    ? 33'(32'hFFFF_FFFF)
                                    : 33'($past(symbol_count_r[l])) + 33'($past(symbol_inc_r[l])))));
  end
  // verilog_format: on
`endif

endmodule
