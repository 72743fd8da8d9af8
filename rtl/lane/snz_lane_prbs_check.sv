// =============================================================================
// snz_lane_prbs_check.sv
// Self-synchronizing PRBS-31 checker of one lane
// =============================================================================

module snz_lane_prbs_check
  import snz_pkg::*;
  import snz_lane_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  input  logic [LANE_W-1:0]         i_word,
  input  logic                      i_enable,

  output logic                      o_fail,
  output logic [PRBS_ERROR_W-1:0]   o_errors
);

  // ---------------------------------------------------------------------------
  // Word check
  // ---------------------------------------------------------------------------
  // The previous word predicts the current one at any bit offset, so the
  // checker needs no word alignment. A zero word is always an error because
  // PRBS-31 never holds 31 zeros in a row, which also catches a lane stuck at 0.
  logic [PRBS_ORDER-1:0] last_r;
  logic                  good_r;
  logic                  enable_r;
  logic                  start_r;

  always_ff @(posedge i_clk) begin
    last_r <= i_word[LANE_W-1:1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      good_r   <= 1'b0;
      enable_r <= 1'b0;
      start_r  <= 1'b0;
    end else begin
      good_r   <= (i_word == prbs_next(last_r)) && (i_word != '0);
      enable_r <= i_enable;
      start_r  <= i_enable && !enable_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Lock and error count
  // ---------------------------------------------------------------------------
  // A run of PRBS_LOCK_WORDS good words locks the checker. From then on every
  // bad word counts, and the count saturates.
  logic [PRBS_RUN_W-1:0]   run_r;
  logic [PRBS_RUN_W-1:0]   run_nxt;
  logic                    locked_r;
  logic                    locked_nxt;
  logic [PRBS_ERROR_W-1:0] errors_r;
  logic [PRBS_ERROR_W-1:0] errors_nxt;
  logic                    fail_r;

  always_comb begin
    run_nxt    = run_r;
    locked_nxt = locked_r;
    errors_nxt = errors_r;
    if (start_r) begin
      run_nxt    = '0;
      locked_nxt = 1'b0;
      errors_nxt = '0;
    end else if (enable_r) begin
      if (!locked_r) begin
        run_nxt    = good_r ? run_r + 1'b1 : '0;
        locked_nxt = good_r && (run_r == PRBS_RUN_W'(PRBS_LOCK_WORDS - 1));
      end else if (!good_r && (errors_r != '1)) begin
        errors_nxt = errors_r + 1'b1;
      end
    end
  end

  // The fail flag is registered from the next state, so it leaves the unit
  // from a flop without lagging the count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r    <= '0;
      locked_r <= 1'b0;
      errors_r <= '0;
      fail_r   <= 1'b1;
    end else begin
      run_r    <= run_nxt;
      locked_r <= locked_nxt;
      errors_r <= errors_nxt;
      fail_r   <= !locked_nxt || (errors_nxt > PRBS_ERROR_W'(PRBS_ERROR_LIMIT));
    end
  end

  assign o_fail   = fail_r;
  assign o_errors = errors_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_prbs_fail_state: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fail == (!locked_r || (errors_r > PRBS_ERROR_W'(PRBS_ERROR_LIMIT))));

  snz_prbs_errors_only_locked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (errors_r != $past(errors_r)) && !$past(start_r)
    |-> $past(locked_r) && $past(enable_r));

  snz_prbs_errors_saturate: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && ($past(errors_r) == '1) && !$past(start_r) |-> (errors_r == '1));

  snz_prbs_hold_when_off: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$past(enable_r) && !$past(start_r)
    |-> $stable(locked_r) && $stable(errors_r));

  snz_prbs_lock_after_run: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && locked_r && !$past(locked_r)
    |-> $past(good_r) && ($past(run_r) == PRBS_RUN_W'(PRBS_LOCK_WORDS - 1)));
  // verilog_format: on
`endif

endmodule
