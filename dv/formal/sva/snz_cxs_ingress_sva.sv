// =============================================================================
// snz_cxs_ingress_sva.sv
// Ingress credit checks, bound into snz_cxs_ingress
// =============================================================================

module snz_cxs_ingress_sva
  import snz_pkg::*;
#(
  parameter int unsigned CREDIT_W = $clog2(CXS_MAX_CREDIT + 1)
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_quarantine_clear,
  input logic                i_cxsvalid,
  input logic                i_cxscrdrtn,
  input logic                o_cxscrdgnt,
  input cxs_state_e          state,
  input logic [CREDIT_W-1:0] credits,
  input logic                flit_credited,
  input logic                credit_error,
  input logic                inject_pending,
  input logic                accept
);

  // ---------------------------------------------------------------------------
  // Credits held by the transmitter, counted from the pins
  // ---------------------------------------------------------------------------
  // A grant can be used from the clock after the one in which it is on the
  // pins. A flit or return with no credit held uses nothing, and a flit takes
  // the last credit ahead of a return. The port sees the pins one clock late,
  // so the model keeps the pins and the grant of the last clock.
  localparam int unsigned HELD_W = CREDIT_W + 2;

  logic              port_reset;
  logic              flit_r;
  logic              return_r;
  logic              grant_r;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] held_nxt;
  logic [HELD_W-1:0] counted;
  logic              flit_legal;
  logic              return_legal;
  logic              misuse;

  assign port_reset   = !i_rst_n || i_quarantine_clear;
  assign flit_legal   = flit_r && (held_r != '0);
  assign return_legal = return_r && (held_r > HELD_W'(flit_legal));
  assign misuse       = (flit_r && !flit_legal) || (return_r && !return_legal);
  assign held_nxt     = held_r - HELD_W'(flit_legal) - HELD_W'(return_legal) + HELD_W'(grant_r);

  // The port counts the grants of this clock and the last before they can
  // be used
  assign counted      = held_r + HELD_W'(grant_r) + HELD_W'(o_cxscrdgnt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flit_r   <= 1'b0;
      return_r <= 1'b0;
    end else begin
      flit_r   <= i_cxsvalid;
      return_r <= i_cxscrdrtn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      held_r  <= '0;
      grant_r <= 1'b0;
    end else begin
      held_r  <= held_nxt;
      grant_r <= o_cxscrdgnt;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (!port_reset) begin
      assert (held_nxt <= HELD_W'(CXS_MAX_CREDIT));
      assert (counted <= HELD_W'(CXS_MAX_CREDIT));
      assert (HELD_W'(credits) == counted);
      assert (flit_credited == flit_legal);
      assert (credit_error == misuse);
      assert ((state != CXS_STOP) || (counted == '0));
      assert ((state != CXS_ACTIVATE) || (counted == '0));
      assert (!o_cxscrdgnt || (state == CXS_RUN));
      assert (!(inject_pending && accept));
    end
  end
`else
  snz_fv_ingress_held_max_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    held_nxt <= HELD_W'(CXS_MAX_CREDIT));

  snz_fv_ingress_credit_max_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    counted <= HELD_W'(CXS_MAX_CREDIT));

  snz_fv_ingress_counter_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    HELD_W'(credits) == counted);

  snz_fv_ingress_flit_credit_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    flit_credited == flit_legal);

  snz_fv_ingress_credit_error_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    credit_error == misuse);

  snz_fv_ingress_stop_empty_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    (state == CXS_STOP) || (state == CXS_ACTIVATE) |-> counted == '0);

  snz_fv_ingress_grant_run_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    o_cxscrdgnt |-> state == CXS_RUN);

  // A closing slot is never owed while a flit is taken, which would lose it
  snz_fv_ingress_close_first_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    inject_pending |-> !accept);
`endif

endmodule

bind snz_cxs_ingress snz_cxs_ingress_sva u_snz_cxs_ingress_sva (.*);
