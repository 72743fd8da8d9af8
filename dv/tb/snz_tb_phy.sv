// =============================================================================
// snz_tb_phy.sv
// Behavioral PHY for one link direction
// =============================================================================

module snz_tb_phy #(
  parameter int unsigned LANES      = 17,
  parameter int unsigned HIST_DEPTH = 512
) (
  snz_tb_phy_if pif
);

  // ---------------------------------------------------------------------------
  // Lane history and delayed words
  // ---------------------------------------------------------------------------
  // The received word in cycle t, bit j, is transmitted stream bit
  // 32*t + j - delay_bits. Delays below two clocks are not supported.
  logic [31:0] history [LANES][HIST_DEPTH];
  logic [31:0] rng_state;
  longint      now;
  longint      pos;
  longint      word;
  int          shift;
  logic [63:0] pair;
  logic [31:0] rx_word;
  int unsigned error_lane;
  int unsigned error_bit;
  logic [31:0] flip_bits [LANES];
  logic [63:0] flip_pair [LANES];
  logic [31:0] flip_word;
  int unsigned flip_at_lane;
  longint      flip_at;
  logic [31:0] ber_bits [LANES];
  logic [63:0] ber_state;
  real         ber_rate;
  longint      ber_next;
  longint      ber_span;

  initial begin
    for (int l = 0; l < LANES; l++) begin
      for (int h = 0; h < HIST_DEPTH; h++) begin
        history[l][h] = '0;
      end
    end
    rng_state       = 32'h1;
    ber_state       = 64'h1;
    ber_rate        = 0.0;
    ber_next        = 0;
    pif.ber         = 0.0;
    pif.flip_count  = 0;
    for (int i = 0; i < 1024; i++) pif.flip_mask[i] = '0;
    pif.flips_applied = 0;
    pif.rx          = '0;
    pif.sb_rx_valid = 1'b0;
    pif.sb_rx_data  = '0;
  end

  function automatic logic [31:0] next_random();
    logic [31:0] x;
    x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  // Error-free bits ahead of the next error bit, geometric at the set rate
  function automatic longint ber_gap(real rate);
    logic [63:0] x;
    real         uniform;
    x = ber_state;
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    ber_state = x;
    uniform   = (real'(x[63:32]) + 0.5) / 4294967296.0;
    if (rate >= 1.0) return 0;
    return longint'($floor($ln(uniform) / $ln(1.0 - rate)));
  endfunction

  always @(posedge pif.clk) begin
    now = snz_tb_pkg::snz_tb_cycle;
    if (now == 0) begin
      rng_state = pif.seed | 32'h1;
      ber_state = {pif.seed, 32'h5EED_B17E} ^ 64'h9E37_79B9_7F4A_7C15;
    end

    for (int l = 0; l < LANES; l++) begin
      history[l][now%HIST_DEPTH] = pif.tx[l];
    end

    // Single bit errors at the set rate per clock
    error_lane = LANES;
    if (pif.error_ppm != 0 && pif.error_lanes != 0) begin
      if ((next_random() % 1000000) < pif.error_ppm) begin
        error_lane = next_random() % pif.error_lanes;
        error_bit  = next_random() % 32;
        pif.errors_injected++;
      end
    end

    // Random bit errors, counted through the used lanes in order
    for (int l = 0; l < LANES; l++) ber_bits[l] = '0;
    if (pif.ber > 0.0 && pif.error_lanes != 0) begin
      if (pif.ber != ber_rate) begin
        ber_rate = pif.ber;
        ber_next = ber_gap(ber_rate);
      end
      ber_span = 32 * longint'(pif.error_lanes);
      while (ber_next < ber_span) begin
        ber_bits[ber_next/32][ber_next%32] = 1'b1;
        pif.errors_injected++;
        ber_next += 1 + ber_gap(ber_rate);
      end
      ber_next -= ber_span;
    end else begin
      ber_rate = 0.0;
    end

    // Flip requests that hit this clock. A request without a mask inverts
    // bit 0 of the received word, as before masks existed. A mask belongs to
    // the transmitted word, so it follows that word across a bit offset.
    for (int l = 0; l < LANES; l++) begin
      flip_bits[l] = '0;
      flip_pair[l] = '0;
    end
    for (int unsigned i = 0; i < pif.flip_count; i++) begin
      flip_at_lane = pif.flip_lane[i];
      if (flip_at_lane >= LANES) continue;
      flip_at = (32 * (now + 1) - longint'(pif.delay_bits[flip_at_lane])) / 32;
      if (pif.flip_mask[i] == '0) begin
        if (flip_at == pif.flip_cycle[i]) flip_bits[flip_at_lane] |= 32'h1;
      end else if (flip_at == pif.flip_cycle[i]) begin
        flip_pair[flip_at_lane][31:0] |= pif.flip_mask[i];
      end else if (flip_at + 1 == pif.flip_cycle[i]) begin
        flip_pair[flip_at_lane][63:32] |= pif.flip_mask[i];
      end
    end

    for (int l = 0; l < LANES; l++) begin
      pos     = 32 * (now + 1) - longint'(pif.delay_bits[l]);
      rx_word = '0;
      if (pos >= 0) begin
        word  = pos / 32;
        shift = int'(pos % 32);
        pair  = {history[l][(word+1)%HIST_DEPTH], history[l][word%HIST_DEPTH]};
        if (shift == 0) begin
          rx_word = history[l][word%HIST_DEPTH];
        end else begin
          rx_word = pair[shift+:32];
        end
      end
      if (pos >= 0) begin
        flip_word = flip_bits[l] ^ flip_pair[l][shift+:32];
        if (flip_word != '0) begin
          rx_word ^= flip_word;
          pif.flips_applied++;
        end
      end
      if (pif.stuck[l]) begin
        rx_word = {32{pif.stuck_value[l]}};
      end
      if (l == error_lane) begin
        rx_word[error_bit] = ~rx_word[error_bit];
      end
      rx_word ^= ber_bits[l];
      pif.rx[l] <= rx_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Sideband with its own delay
  // ---------------------------------------------------------------------------
  logic [8:0] sb_line [64];
  logic [8:0] sb_out;

  initial begin
    for (int i = 0; i < 64; i++) begin
      sb_line[i] = '0;
    end
  end

  longint sb_now;

  always @(posedge pif.clk) begin
    sb_now = snz_tb_pkg::snz_tb_cycle;
    sb_line[sb_now%64] = {pif.sb_tx_valid, pif.sb_tx_data};
    if (pif.sb_delay == 0 || sb_now + 1 < longint'(pif.sb_delay)) begin
      sb_out = '0;
    end else begin
      sb_out = sb_line[(sb_now+1-longint'(pif.sb_delay))%64];
    end
    pif.sb_rx_valid <= sb_out[8];
    pif.sb_rx_data  <= sb_out[7:0];
  end

endmodule
