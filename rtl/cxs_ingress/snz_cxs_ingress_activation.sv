// =============================================================================
// snz_cxs_ingress_activation.sv
// CXS receive activation handshake and credit grant
// =============================================================================

module snz_cxs_ingress_activation
  import snz_pkg::*;
#(
  parameter bit          CXS_CHECK = 1'b1,
  parameter int unsigned CREDIT_W  = $clog2(CXS_MAX_CREDIT + 1)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Asynchronous request pins
  input  logic                  i_cxsactivereq,
  input  logic                  i_cxsactivereqchk,

  // Credit use from the registered inputs
  input  logic                  i_flit,
  input  logic                  i_crdrtn,

  // Port control
  input  logic                  i_link_active,
  input  logic                  i_quarantine,
  input  logic                  i_port_reset,
  input  logic                  i_room,
  input  logic                  i_hold,

  // Pins and status
  output logic                  o_cxscrdgnt,
  output logic                  o_cxscrdgntchk,
  output logic                  o_cxsactiveack,
  output logic                  o_cxsactiveackchk,
  output logic                  o_cxsdeacthint,
  output logic                  o_cxsdeacthintchk,
  output cxs_state_e            o_state,
  output logic [CREDIT_W-1:0]   o_credits,
  output logic                  o_flit_credited,
  output logic                  o_credit_error,
  output logic                  o_req_parity_err
);

  // ---------------------------------------------------------------------------
  // Request synchronizers
  // ---------------------------------------------------------------------------
  logic                         req_sync;
  logic                         chk_sync;

  snz_sync_bit #(
    .STAGES    (2),
    .RESET_VAL (1'b0)
  ) u_sync_req (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (i_cxsactivereq),
    .o_q     (req_sync)
  );

  snz_sync_bit #(
    .STAGES    (2),
    .RESET_VAL (1'b1)
  ) u_sync_chk (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (i_cxsactivereqchk),
    .o_q     (chk_sync)
  );

  // ---------------------------------------------------------------------------
  // Request qualification
  // ---------------------------------------------------------------------------
  // The two bits may resolve a clock apart, so the pair is trusted only after
  // it has held one value over two clock edges.
  logic [1:0]                   pair;
  logic [1:0]                   pair_r;
  logic                         held_r;
  logic                         held_nxt;
  logic                         stable;
  logic                         pair_good;
  logic                         req_ok_r;
  logic                         req_ok_nxt;

  assign pair      = {CXS_CHECK ? chk_sync : !req_sync, req_sync};
  assign stable    = (pair == pair_r) && held_r;
  assign pair_good = pair[1] ^ pair[0];
  assign held_nxt  = (pair == pair_r);

  always_comb begin
    req_ok_nxt       = req_ok_r;
    o_req_parity_err = 1'b0;
    if (stable) begin
      if (pair_good) begin
        req_ok_nxt = pair[0];
      end else begin
        o_req_parity_err = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r   <= 2'b10;
      held_r   <= 1'b1;
      req_ok_r <= 1'b0;
    end else begin
      pair_r   <= pair;
      held_r   <= held_nxt;
      req_ok_r <= req_ok_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake states
  // ---------------------------------------------------------------------------
  cxs_state_e                   state_r;
  cxs_state_e                   state_nxt;
  logic [CREDIT_W-1:0]          credits_r;
  logic [CREDIT_W-1:0]          credits_nxt;
  logic [CREDIT_W-1:0]          credits_left;
  logic [CREDIT_W-1:0]          usable_r;
  logic [CREDIT_W-1:0]          usable_nxt;
  logic [1:0]                   used;
  logic                         accepting;
  logic                         grant;
  logic                         grant_r;
  logic                         ack_r;
  logic                         deact_hint_r;
  logic                         ack_nxt;
  logic                         deact_hint_nxt;
  logic                         grant_chk_r;
  logic                         ack_chk_r;
  logic                         deact_hint_chk_r;

  assign accepting = (state_r == CXS_RUN) || (state_r == CXS_DEACTIVATE);

  // credits_r counts every grant on the pins, but a grant backs only flits
  // and returns sampled after its own clock. The registered flit or return
  // is therefore checked against usable_r, which leaves out the grant on the
  // pins now and the one on the pins when it was sampled.
  //
  // Flits and returns beyond the usable credits are ignored and reported. A
  // flit takes the last credit ahead of a return, because the queue room
  // was reserved for it.
  logic                         flit_ok;
  logic                         return_ok;

  always_comb begin
    flit_ok      = accepting && i_flit && (usable_r != '0);
    return_ok    = accepting && i_crdrtn && (usable_r > CREDIT_W'(flit_ok));
    used         = 2'(flit_ok) + 2'(return_ok);
    credits_left = credits_r - CREDIT_W'(used);
  end

  assign o_flit_credited = flit_ok;
  assign o_credit_error  = (i_flit && !flit_ok) || (i_crdrtn && !return_ok);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      CXS_STOP: begin
        if (req_ok_r) state_nxt = CXS_ACTIVATE;
      end
      CXS_ACTIVATE: begin
        if (!req_ok_r) begin
          state_nxt = CXS_STOP;
        end else if (i_link_active && !i_quarantine) begin
          state_nxt = CXS_RUN;
        end
      end
      CXS_RUN: begin
        if (!req_ok_r) state_nxt = CXS_DEACTIVATE;
      end
      CXS_DEACTIVATE: begin
        if (credits_left == '0) state_nxt = CXS_STOP;
      end
      default: state_nxt = CXS_STOP;
    endcase
    if (i_port_reset) state_nxt = CXS_STOP;
  end

  // Grants are decided on the next state, so a grant is only seen in RUN
  assign grant = (state_nxt == CXS_RUN) && i_link_active && !i_quarantine && !i_port_reset
                 && !i_hold && i_room && (credits_left < CREDIT_W'(CXS_MAX_CREDIT));

  // The next check is of a flit or return on the pins now, which neither
  // grant_r nor the new grant can back
  always_comb begin
    credits_nxt = credits_left + CREDIT_W'(grant);
    usable_nxt  = credits_left - CREDIT_W'(grant_r);
    if (i_port_reset) begin
      credits_nxt = '0;
      usable_nxt  = '0;
    end
  end

  assign ack_nxt        = (state_nxt == CXS_RUN) || (state_nxt == CXS_DEACTIVATE);
  assign deact_hint_nxt = !i_link_active || i_quarantine;

  // Each check bit has its own flop, so no pin is driven through a gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= CXS_STOP;
      credits_r        <= '0;
      usable_r         <= '0;
      grant_r          <= 1'b0;
      grant_chk_r      <= 1'b1;
      ack_r            <= 1'b0;
      ack_chk_r        <= 1'b1;
      deact_hint_r     <= 1'b1;
      deact_hint_chk_r <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      credits_r        <= credits_nxt;
      usable_r         <= usable_nxt;
      grant_r          <= grant;
      grant_chk_r      <= !grant;
      ack_r            <= ack_nxt;
      ack_chk_r        <= !ack_nxt;
      deact_hint_r     <= deact_hint_nxt;
      deact_hint_chk_r <= !deact_hint_nxt;
    end
  end

  assign o_cxscrdgnt       = grant_r;
  assign o_cxscrdgntchk    = grant_chk_r;
  assign o_cxsactiveack    = ack_r;
  assign o_cxsactiveackchk = ack_chk_r;
  assign o_cxsdeacthint    = deact_hint_r;
  assign o_cxsdeacthintchk = deact_hint_chk_r;
  assign o_state        = state_r;
  assign o_credits      = credits_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_act_check_bits_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_chk_r != grant_r && ack_chk_r != ack_r && deact_hint_chk_r != deact_hint_r);

  // Credits outstanding at the pins, the grant on them included
  snz_act_credit_max_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credits_r) <= CXS_MAX_CREDIT);

  // A flit or return is checked against the credits granted on the pins
  // before the clock in which it was sampled
  snz_act_usable_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$past(i_port_reset)
    |-> int'(usable_r) == int'(credits_r) - int'(grant_r) - int'($past(grant_r)));

  snz_act_use_within_usable_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(used) <= int'(usable_r));

  snz_act_grant_in_run_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_r |-> (state_r == CXS_RUN));

  snz_act_stop_no_credit_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CXS_STOP) |-> (credits_r == '0));

  snz_act_ack_state_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ack_r == ((state_r == CXS_RUN) || (state_r == CXS_DEACTIVATE)));

  // Every grant on the pin is one credit more, every use one less
  snz_act_credit_conservation_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$past(i_port_reset) && $past(i_rst_n)
    |-> int'(credits_r) == int'($past(credits_r)) + int'(grant_r) - int'($past(used)));

  snz_act_reset_stop_a: assert property (@(posedge i_clk)
    !i_rst_n |=> (state_r == CXS_STOP && !grant_r && !ack_r && credits_r == '0));

  snz_act_port_reset_stop_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_port_reset |=> (state_r == CXS_STOP && !grant_r && !ack_r && credits_r == '0));

  snz_act_no_credit_outside_run_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CXS_STOP || state_r == CXS_ACTIVATE) |-> credits_r == '0);
  // verilog_format: on
`endif

endmodule
