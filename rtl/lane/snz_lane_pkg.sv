// =============================================================================
// snz_lane_pkg.sv
// Lane unit constants and alignment states
// =============================================================================

package snz_lane_pkg;

  import snz_pkg::MAX_SKEW_CLOCKS;

  // ---------------------------------------------------------------------------
  // Alignment pattern
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned          MARKER_PERIOD = 32;
  localparam int unsigned          PHASE_W       = $clog2(MARKER_PERIOD);
  localparam logic [31:0]          MARKER        = 32'hB4E1_7C2D;

  // ---------------------------------------------------------------------------
  // Receive alignment
  // ---------------------------------------------------------------------------
  localparam int unsigned          OFFSET_W      = 5;
  localparam int unsigned          WINDOW_W      = 64;
  // A lane skewed by whole clocks can also carry a bit offset, which can
  // complete its words one clock later still.
  localparam int unsigned          DESKEW_CLOCKS = MAX_SKEW_CLOCKS + 1;
  localparam int unsigned          FIFO_DEPTH    = DESKEW_CLOCKS;
  localparam int unsigned          FIFO_PTR_W    = $clog2(FIFO_DEPTH);
  localparam int unsigned          DELAY_W       = $clog2(DESKEW_CLOCKS + 1);
  localparam int unsigned          QUIET_CLOCKS  = 16;

  // ---------------------------------------------------------------------------
  // PRBS-31, x^31 + x^28 + 1
  // ---------------------------------------------------------------------------
  // Bit n of a lane is bit n-28 xor bit n-31. Bit 0 of a word is the earliest.
  localparam int unsigned          PRBS_ORDER       = 31;
  localparam int unsigned          PRBS_TAP         = 28;
  localparam logic [30:0]          PRBS_SEED        = 31'h5A5A_5A5A;
  localparam int unsigned          PRBS_LOCK_WORDS  = 8;
  localparam int unsigned          PRBS_RUN_W       = $clog2(PRBS_LOCK_WORDS + 1);
  localparam int unsigned          PRBS_ERROR_W     = 8;
  localparam int unsigned          PRBS_ERROR_LIMIT = 7;
  // verilog_format: on

  // Next word from the last 31 bits sent, the earliest in bit 0
  function automatic logic [31:0] prbs_next(logic [PRBS_ORDER-1:0] last);
    logic [PRBS_ORDER+31:0] bits;
    bits                 = '0;
    bits[PRBS_ORDER-1:0] = last;
    for (int k = 0; k < 32; k++) begin
      bits[PRBS_ORDER+k] = bits[PRBS_ORDER+k-PRBS_TAP] ^ bits[k];
    end
    return bits[PRBS_ORDER+:32];
  endfunction

  // Word that precedes the first PRBS word of physical lane p
  function automatic logic [31:0] prbs_seed(logic [PRBS_ORDER-1:0] lane);
    return {PRBS_SEED ^ lane, 1'b0};
  endfunction

  // Per-lane word lock
  typedef enum logic [1:0] {
    LOCK_SEARCH  = 2'd0,
    LOCK_CONFIRM = 2'd1,
    LOCK_LOCKED  = 2'd2
  } lock_state_e;

  // Lane-to-lane deskew
  typedef enum logic [1:0] {
    DESKEW_WAIT    = 2'd0,
    DESKEW_MEASURE = 2'd1,
    DESKEW_SETTLE  = 2'd2,
    DESKEW_DONE    = 2'd3
  } deskew_state_e;

endpackage
