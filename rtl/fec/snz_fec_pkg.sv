// =============================================================================
// snz_fec_pkg.sv
// GF(2^8) arithmetic and flit Reed-Solomon code constants
// =============================================================================

package snz_fec_pkg;

  import snz_pkg::FLIT_W;
  import snz_pkg::MAX_STREAMS;
  import snz_pkg::FREED_W;
  import snz_pkg::PAYLOAD_SLOTS;

  // ---------------------------------------------------------------------------
  // Field and code geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned GF_W          = 8;
  localparam int unsigned GF_SIZE       = 256;
  localparam int unsigned GF_ORDER      = 255;
  localparam logic [7:0]  GF_POLY_LOW   = 8'h1D;
  localparam int unsigned CODEWORDS     = 4;
  localparam int unsigned SYMBOLS       = 64;
  localparam int unsigned SYMBOL_W      = 6;
  localparam int unsigned LOG_W         = 8;
  localparam int unsigned PARITY_LOW    = 58;
  localparam int unsigned PARITY_HIGH   = 59;
  localparam int unsigned CRC_SYMBOL    = 63;
  localparam int unsigned PARITY_LSB    = 1856;
  localparam int unsigned PARITY_W      = 64;
  localparam int unsigned SMALL_LANES   = 16;
  // verilog_format: on

  typedef logic [GF_W-1:0] gf_t;
  typedef gf_t gf_table_t[GF_SIZE];
  typedef logic [CODEWORDS-1:0][GF_W-1:0][FLIT_W-1:0] flit_mask_t;

  // ---------------------------------------------------------------------------
  // Field arithmetic, modulo x^8 + x^4 + x^3 + x^2 + 1
  // ---------------------------------------------------------------------------
  function automatic gf_t gf_times_alpha(gf_t a);
    return {a[GF_W-2:0], 1'b0} ^ ({GF_W{a[GF_W-1]}} & GF_POLY_LOW);
  endfunction

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < GF_W; i++) begin
      product = product ^ ({GF_W{b[i]}} & shifted);
      shifted = gf_times_alpha(shifted);
    end
    return product;
  endfunction

  function automatic gf_t gf_alpha_pow(int unsigned exponent);
    gf_t power;
    power = 8'h01;
    for (int unsigned i = 0; i < exponent % GF_ORDER; i++) begin
      power = gf_times_alpha(power);
    end
    return power;
  endfunction

  // Zero has no logarithm and maps to 0
  function automatic logic [LOG_W-1:0] gf_log(gf_t value);
    gf_t power;
    logic [LOG_W-1:0] exponent;
    power    = 8'h01;
    exponent = '0;
    for (int i = 0; i < GF_ORDER; i++) begin
      if (power == value) begin
        exponent = LOG_W'(i);
      end
      power = gf_times_alpha(power);
    end
    return exponent;
  endfunction

  function automatic gf_table_t gf_log_table();
    gf_table_t table_out;
    for (int v = 0; v < GF_SIZE; v++) begin
      table_out[v] = gf_log(GF_W'(v));
    end
    return table_out;
  endfunction

  // ---------------------------------------------------------------------------
  // Parity coefficients
  // ---------------------------------------------------------------------------
  // r_58 = alpha^172 * B + alpha^231 * A, r_59 = A + r_58
  localparam gf_t PARITY_B = gf_alpha_pow(172);
  localparam gf_t PARITY_A = gf_alpha_pow(231);

  // ---------------------------------------------------------------------------
  // Syndrome masks
  // ---------------------------------------------------------------------------
  // Bit k of the sum of codeword c is the parity of the flit under mask
  // [c][k]. Bit i of a symbol stands for x^i, so it adds alpha^i times the
  // symbol's weight, which is alpha^j for symbol j of the weighted sum. Only
  // the symbols set in `symbols` are included.
  function automatic flit_mask_t syndrome_masks(bit weighted, logic [SYMBOLS-1:0] symbols);
    flit_mask_t        masks;
    logic [FLIT_W-1:0] row;
    gf_t               weight;
    gf_t               column;
    for (int c = 0; c < CODEWORDS; c++) begin
      for (int k = 0; k < GF_W; k++) begin
        row    = '0;
        weight = 8'h01;
        for (int j = 0; j < SYMBOLS; j++) begin
          column = weighted ? weight : 8'h01;
          for (int i = 0; i < GF_W; i++) begin
            row[GF_W*(CODEWORDS*j+c)+i] = symbols[j] && column[k];
            column                      = gf_times_alpha(column);
          end
          weight = gf_times_alpha(weight);
        end
        masks[c][k] = row;
      end
    end
    return masks;
  endfunction

  // ---------------------------------------------------------------------------
  // Link layer in FEC mode
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned FEC_SEQ_W         = 9;
  localparam int unsigned FEC_PAYLOAD_SLOTS = 13;
  localparam int unsigned EXT_LSB           = 1792;
  localparam int unsigned EXT_W             = 64;
  localparam int unsigned EXT_SLOT          = PAYLOAD_SLOTS - 1;
  localparam int unsigned REPLAY_RUNS       = 16;
  localparam int unsigned NAK_RUNS          = 4;
  localparam int unsigned SCORE_W           = 16;
  localparam int unsigned SCORE_RISE        = 8;
  // verilog_format: on

  function automatic int unsigned cfg_fec_retry_depth(bit is_small);
    return is_small ? 64 : 256;
  endfunction

  // Run of consecutive sequence numbers, count 1 to RETRY_DEPTH
  typedef struct packed {
    logic [FEC_SEQ_W-1:0] count;
    logic [FEC_SEQ_W-1:0] first;
  } nak_run_t;

  // Header extension, flit bits 1855:1792, bit 0 first
  typedef struct packed {
    logic [EXT_W-22:0]    reserved;
    nak_run_t             nak;
    logic                 nak_valid;
    logic                 ack_msb;
    logic                 seq_msb;
  } flit_ext_t;

  // Header fields that arrive with every good flit
  typedef struct packed {
    logic [MAX_STREAMS-1:0][FREED_W-1:0] freed;
    nak_run_t                            nak;
    logic                                nak_valid;
    logic [FEC_SEQ_W-1:0]                ack;
  } fec_far_info_t;

  // ---------------------------------------------------------------------------
  // Event pulses of FEC mode for the counters and the lane scores
  // ---------------------------------------------------------------------------
  // replays is the increment of REPLAYS, 0 to 2
  typedef struct packed {
    logic [1:0] replays;
    logic       nak_received;
    logic       nak_dropped;
    logic       nak_sent;
    logic       flit_replayed;
  } fec_tx_event_t;

  // counted marks a flit counted by the receive checks, good or bad, with the
  // logical lanes of its corrected symbols
  typedef struct packed {
    logic                                corrected_flit;
    logic                                uncorrectable_flit;
    logic                                bad_after_correction;
    logic                                counted;
    logic [CODEWORDS-1:0]                symbol_valid;
    logic [CODEWORDS-1:0][SYMBOL_W-1:0]  symbol_lane;
  } fec_rx_event_t;

endpackage
