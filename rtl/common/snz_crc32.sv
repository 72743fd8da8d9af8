// =============================================================================
// snz_crc32.sv
// Three-stage CRC-32 over the flit cover bits
// =============================================================================

module snz_crc32
  import snz_pkg::*;
  import snz_crc32_table_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  input  logic                   i_valid,
  input  logic [CRC_COVER_W-1:0] i_data,

  output logic                   o_valid,
  output logic [CRC_W-1:0]       o_crc
);

  // ---------------------------------------------------------------------------
  // Pipeline shape
  // ---------------------------------------------------------------------------
  localparam int unsigned CHUNKS = 8;
  localparam int unsigned CHUNK_W = CRC_COVER_W / CHUNKS;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_CHUNKS = CHUNKS / HALVES;

  logic                                valid1_r;
  logic                                valid2_r;
  logic                                valid3_r;
  logic [CHUNKS-1:0][CRC_W-1:0]        chunk_crc_nxt;
  logic [CHUNKS-1:0][CRC_W-1:0]        chunk_crc_r;
  logic [HALVES-1:0][CRC_W-1:0]        half_crc_nxt;
  logic [HALVES-1:0][CRC_W-1:0]        half_crc_r;
  logic [CRC_W-1:0]                    crc_nxt;
  logic [CRC_W-1:0]                    crc_r;

  // ---------------------------------------------------------------------------
  // Stage 1: parity of each chunk under each matrix row
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      for (int j = 0; j < CRC_W; j++) begin
        chunk_crc_nxt[c][j] = ^(i_data[c*CHUNK_W+:CHUNK_W] & CRC32_MATRIX[j][c*CHUNK_W+:CHUNK_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: fold chunks into halves
  // ---------------------------------------------------------------------------
  always_comb begin
    half_crc_nxt = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int c = 0; c < HALF_CHUNKS; c++) begin
        half_crc_nxt[h] = half_crc_nxt[h] ^ chunk_crc_r[h*HALF_CHUNKS+c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: fold halves and add the zero-vector CRC
  // ---------------------------------------------------------------------------
  always_comb begin
    crc_nxt = CRC32_OFFSET;
    for (int h = 0; h < HALVES; h++) begin
      crc_nxt = crc_nxt ^ half_crc_r[h];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      chunk_crc_r <= chunk_crc_nxt;
    end
    if (valid1_r) begin
      half_crc_r <= half_crc_nxt;
    end
    if (valid2_r) begin
      crc_r <= crc_nxt;
    end
  end

  assign o_valid = valid3_r;
  assign o_crc   = crc_r;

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

  snz_crc32_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##3 o_valid);

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_crc32_no_spurious_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[2] && o_valid |-> $past(i_valid, 3));
  // verilog_format: on

  snz_crc32_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_crc));
`endif

endmodule
