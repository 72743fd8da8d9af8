// =============================================================================
// snz_fec_enc.sv
// Reed-Solomon parity of every transmitted flit
// =============================================================================

module snz_fec_enc
  import snz_pkg::*;
  import snz_fec_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Covered bits, in the clock they enter the CRC stages
  input  logic                   i_cover_valid,
  input  logic [CRC_COVER_W-1:0] i_cover,

  // The same flit with its CRC, three clocks later
  input  logic                   i_flit_valid,
  input  logic [FLIT_W-1:0]      i_flit,

  output logic                   o_flit_valid,
  output logic [FLIT_W-1:0]      o_flit
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Covered symbols without the parity symbols
  localparam logic [SYMBOLS-1:0] COVER_SYMBOLS =
      ~((SYMBOLS'(1) << PARITY_LOW) | (SYMBOLS'(1) << PARITY_HIGH) | (SYMBOLS'(1) << CRC_SYMBOL));

  localparam flit_mask_t SUM_MASK = syndrome_masks(1'b0, COVER_SYMBOLS);
  localparam flit_mask_t WEIGHTED_MASK = syndrome_masks(1'b1, COVER_SYMBOLS);

  // The CRC symbol r_63 adds CRC_LOW * r_63 to r_58 and that plus r_63 to r_59
  localparam gf_t CRC_LOW = gf_mul(PARITY_B, gf_alpha_pow(CRC_SYMBOL)) ^ PARITY_A;

  localparam int unsigned LOW_LSB = PARITY_LOW * CODEWORDS * GF_W;
  localparam int unsigned HIGH_LSB = PARITY_HIGH * CODEWORDS * GF_W;
  localparam int unsigned CRC_SYMBOL_LSB = CRC_SYMBOL * CODEWORDS * GF_W;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // Covered stages beside the CRC
  logic                             valid1_r;
  logic                             valid2_r;
  logic                             valid3_r;
  logic [CODEWORDS-1:0][GF_W-1:0]   sum_nxt;
  logic [CODEWORDS-1:0][GF_W-1:0]   sum_r;
  logic [CODEWORDS-1:0][GF_W-1:0]   weighted_nxt;
  logic [CODEWORDS-1:0][GF_W-1:0]   weighted_r;
  logic [CODEWORDS-1:0][GF_W-1:0]   low_nxt;
  logic [CODEWORDS-1:0][GF_W-1:0]   low2_r;
  logic [CODEWORDS-1:0][GF_W-1:0]   low3_r;
  logic [CODEWORDS-1:0][GF_W-1:0]   high_nxt;
  logic [CODEWORDS-1:0][GF_W-1:0]   high2_r;
  logic [CODEWORDS-1:0][GF_W-1:0]   high3_r;

  // CRC stage
  logic [CODEWORDS-1:0][GF_W-1:0]   crc_symbol;
  logic [CODEWORDS-1:0][GF_W-1:0]   crc_low;
  logic [FLIT_W-1:0]                flit_nxt;
  logic                             flit_valid_r;
  logic [FLIT_W-1:0]                flit_r;

  // ---------------------------------------------------------------------------
  // Stage 1: sums of the covered symbols
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CODEWORDS; c++) begin
      for (int k = 0; k < GF_W; k++) begin
        sum_nxt[c][k]      = ^(i_cover & SUM_MASK[c][k][CRC_COVER_W-1:0]);
        weighted_nxt[c][k] = ^(i_cover & WEIGHTED_MASK[c][k][CRC_COVER_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: parity of the covered symbols
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CODEWORDS; c++) begin
      low_nxt[c]  = gf_mul(weighted_r[c], PARITY_B) ^ gf_mul(sum_r[c], PARITY_A);
      high_nxt[c] = low_nxt[c] ^ sum_r[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: CRC share and parity bytes
  // ---------------------------------------------------------------------------
  always_comb begin
    flit_nxt = i_flit;
    for (int c = 0; c < CODEWORDS; c++) begin
      crc_symbol[c] = i_flit[CRC_SYMBOL_LSB+GF_W*c+:GF_W];
      crc_low[c]    = gf_mul(crc_symbol[c], CRC_LOW);

      flit_nxt[LOW_LSB+GF_W*c+:GF_W]  = low3_r[c] ^ crc_low[c];
      flit_nxt[HIGH_LSB+GF_W*c+:GF_W] = high3_r[c] ^ crc_low[c] ^ crc_symbol[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r     <= 1'b0;
      valid2_r     <= 1'b0;
      valid3_r     <= 1'b0;
      flit_valid_r <= 1'b0;
    end else begin
      valid1_r     <= i_cover_valid;
      valid2_r     <= valid1_r;
      valid3_r     <= valid2_r;
      flit_valid_r <= i_flit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cover_valid) begin
      sum_r      <= sum_nxt;
      weighted_r <= weighted_nxt;
    end
    if (valid1_r) begin
      low2_r  <= low_nxt;
      high2_r <= high_nxt;
    end
    // Stage 3 only carries the parity to the clock of its flit
    if (valid2_r) begin
      low3_r  <= low2_r;
      high3_r <= high2_r;
    end
    if (i_flit_valid) begin
      flit_r <= flit_nxt;
    end
  end

  assign o_flit_valid = flit_valid_r;
  assign o_flit       = flit_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Clocks out of reset, for checks that look back
  logic [2:0] out_of_reset;

  snz_out_of_reset #(
    .DEPTH(3)
  ) u_out_of_reset (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_out_of_reset (out_of_reset)
  );

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_fec_enc_flit_follows_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cover_valid |-> ##3 i_flit_valid);

  snz_fec_enc_cover_leads_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flit_valid |-> valid3_r);

  snz_fec_enc_same_flit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[2] && i_flit_valid
    |-> i_flit[PARITY_LSB-1:0] == $past(i_cover[PARITY_LSB-1:0], 3)
        && i_flit[CRC_COVER_W-1:PARITY_LSB+PARITY_W]
           == $past(i_cover[CRC_COVER_W-1:PARITY_LSB+PARITY_W], 3));

  snz_fec_enc_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flit_valid |=> o_flit_valid);

  snz_fec_enc_no_spurious_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && o_flit_valid |-> $past(i_flit_valid));

  snz_fec_enc_pass_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && o_flit_valid
    |-> o_flit[PARITY_LSB-1:0] == $past(i_flit[PARITY_LSB-1:0])
        && o_flit[FLIT_W-1:PARITY_LSB+PARITY_W]
           == $past(i_flit[FLIT_W-1:PARITY_LSB+PARITY_W]));

  snz_fec_enc_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_flit_valid) && (!o_flit_valid || !$isunknown(o_flit)));
  // verilog_format: on
`endif

endmodule
