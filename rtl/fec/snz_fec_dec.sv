// =============================================================================
// snz_fec_dec.sv
// Reed-Solomon syndromes and single-symbol correction
// =============================================================================

module snz_fec_dec
  import snz_pkg::*;
  import snz_fec_pkg::*;
#(
  parameter bit SMALL = 1'b0
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Flits from the lane unit
  input  logic                                 i_valid,
  input  logic [FLIT_W-1:0]                    i_flit,

  // Corrected flits and their codeword outcomes
  output logic                                 o_valid,
  output logic [FLIT_W-1:0]                    o_flit,
  output logic [CODEWORDS-1:0]                 o_corrected,
  output logic [CODEWORDS-1:0]                 o_uncorrectable,
  output logic [CODEWORDS-1:0][SYMBOL_W-1:0]   o_symbol,
  output logic [CODEWORDS-1:0][SYMBOL_W-1:0]   o_lane
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam logic [SYMBOLS-1:0] ALL_SYMBOLS = '1;

  localparam flit_mask_t SUM_MASK = syndrome_masks(1'b0, ALL_SYMBOLS);
  localparam flit_mask_t WEIGHTED_MASK = syndrome_masks(1'b1, ALL_SYMBOLS);
  localparam gf_table_t LOG_TABLE = gf_log_table();

  localparam int unsigned SMALL_LANE_W = $clog2(SMALL_LANES);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // Syndrome stage
  logic                                        valid1_r;
  logic [CODEWORDS-1:0][GF_W-1:0]              s0_nxt;
  logic [CODEWORDS-1:0][GF_W-1:0]              s0_r;
  logic [CODEWORDS-1:0][GF_W-1:0]              s1_nxt;
  logic [CODEWORDS-1:0][GF_W-1:0]              s1_r;
  logic [FLIT_W-1:0]                           flit1_r;

  // Locate and correct stage
  logic [CODEWORDS-1:0][LOG_W-1:0]             log0;
  logic [CODEWORDS-1:0][LOG_W-1:0]             log1;
  logic [CODEWORDS-1:0][LOG_W:0]               log_diff;
  logic [CODEWORDS-1:0][LOG_W-1:0]             position;
  logic [CODEWORDS-1:0]                        s0_zero;
  logic [CODEWORDS-1:0]                        s1_zero;
  logic [CODEWORDS-1:0]                        in_range;
  logic [CODEWORDS-1:0]                        corrected;
  logic [CODEWORDS-1:0]                        uncorrectable;
  logic [CODEWORDS-1:0][SYMBOLS-1:0]           hit;
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]          symbol;
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]          lane;
  logic [FLIT_W-1:0]                           flit_nxt;

  // Outputs
  logic                                        valid2_r;
  logic [FLIT_W-1:0]                           flit2_r;
  logic [CODEWORDS-1:0]                        corrected_r;
  logic [CODEWORDS-1:0]                        uncorrectable_r;
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]          symbol_r;
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]          lane_r;

  // ---------------------------------------------------------------------------
  // Stage 1: syndromes
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CODEWORDS; c++) begin
      for (int k = 0; k < GF_W; k++) begin
        s0_nxt[c][k] = ^(i_flit & SUM_MASK[c][k]);
        s1_nxt[c][k] = ^(i_flit & WEIGHTED_MASK[c][k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: locate
  // ---------------------------------------------------------------------------
  // The position is (log S1 - log S0) mod 255. A borrow out of the 8-bit
  // difference means it wrapped modulo 256, one more than modulo 255.
  always_comb begin
    for (int c = 0; c < CODEWORDS; c++) begin
      log0[c]     = LOG_TABLE[s0_r[c]];
      log1[c]     = LOG_TABLE[s1_r[c]];
      log_diff[c] = {1'b0, log1[c]} - {1'b0, log0[c]};
      position[c] = log_diff[c][LOG_W] ? log_diff[c][LOG_W-1:0] - 1'b1 : log_diff[c][LOG_W-1:0];

      s0_zero[c]       = s0_r[c] == '0;
      s1_zero[c]       = s1_r[c] == '0;
      in_range[c]      = position[c][LOG_W-1:SYMBOL_W] == '0;
      corrected[c]     = !s0_zero[c] && !s1_zero[c] && in_range[c];
      uncorrectable[c] = (s0_zero[c] != s1_zero[c]) || (!s0_zero[c] && !s1_zero[c] && !in_range[c]);

      symbol[c] = corrected[c] ? position[c][SYMBOL_W-1:0] : '0;
      lane[c]   = symbol[c];
      if (SMALL) begin
        lane[c] = SYMBOL_W'(symbol[c][SMALL_LANE_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: correct
  // ---------------------------------------------------------------------------
  always_comb begin
    flit_nxt = flit1_r;
    for (int c = 0; c < CODEWORDS; c++) begin
      for (int j = 0; j < SYMBOLS; j++) begin
        hit[c][j] = corrected[c] && (position[c][SYMBOL_W-1:0] == SYMBOL_W'(j));
        flit_nxt[GF_W*(CODEWORDS*j+c)+:GF_W] = flit1_r[GF_W*(CODEWORDS*j+c)+:GF_W]
            ^ ({GF_W{hit[c][j]}} & s0_r[c]);
      end
    end
    flit_nxt[PARITY_LSB+:PARITY_W] = '0;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The outcome registers are cleared between flits, so a codeword outcome is
  // never shown without o_valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r        <= 1'b0;
      valid2_r        <= 1'b0;
      corrected_r     <= '0;
      uncorrectable_r <= '0;
      symbol_r        <= '0;
      lane_r          <= '0;
    end else begin
      valid1_r        <= i_valid;
      valid2_r        <= valid1_r;
      corrected_r     <= valid1_r ? corrected : '0;
      uncorrectable_r <= valid1_r ? uncorrectable : '0;
      symbol_r        <= valid1_r ? symbol : '0;
      lane_r          <= valid1_r ? lane : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_r    <= s0_nxt;
      s1_r    <= s1_nxt;
      flit1_r <= i_flit;
    end
    if (valid1_r) begin
      flit2_r <= flit_nxt;
    end
  end

  assign o_valid         = valid2_r;
  assign o_flit          = flit2_r;
  assign o_corrected     = corrected_r;
  assign o_uncorrectable = uncorrectable_r;
  assign o_symbol        = symbol_r;
  assign o_lane          = lane_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Clocks out of reset, for checks that look back
  logic [1:0] out_of_reset;

  snz_out_of_reset #(
    .DEPTH(2)
  ) u_out_of_reset (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_out_of_reset (out_of_reset)
  );

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_fec_dec_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> ##2 o_valid);

  snz_fec_dec_no_spurious_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[1] && o_valid |-> $past(i_valid, 2));

  snz_fec_dec_one_outcome_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_corrected & o_uncorrectable) == '0);

  snz_fec_dec_outcome_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid |-> (o_corrected == '0) && (o_uncorrectable == '0));

  snz_fec_dec_parity_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_flit[PARITY_LSB+:PARITY_W] == '0);

  snz_fec_dec_clean_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid1_r && (s0_r == '0) && (s1_r == '0) |=> (o_corrected == '0) && (o_uncorrectable == '0));

  for (genvar c = 0; c < CODEWORDS; c++) begin : g_codeword_checks
    snz_fec_dec_symbol_zero_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_corrected[c] |-> (o_symbol[c] == '0) && (o_lane[c] == '0));

    snz_fec_dec_lane_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lane[c] == (SMALL ? SYMBOL_W'(o_symbol[c][SMALL_LANE_W-1:0]) : o_symbol[c]));

    snz_fec_dec_one_hit_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid1_r |-> (corrected[c] ? $onehot(hit[c]) : (hit[c] == '0)));

    snz_fec_dec_position_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid1_r && !s0_zero[c] && !s1_zero[c] |-> 32'(position[c]) < GF_ORDER);
  end

  snz_fec_dec_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_valid, o_corrected, o_uncorrectable, o_symbol, o_lane}));
  // verilog_format: on
`endif

endmodule
