// =============================================================================
// snz_cxs_egress_sva.sv
// Egress credit checks, bound into snz_cxs_egress
// =============================================================================

module snz_cxs_egress_sva
  import snz_pkg::*;
#(
  parameter int unsigned CREDIT_W = $clog2(CXS_MAX_CREDIT + 1)
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_quarantine_clear,
  input logic                i_cxscrdgnt,
  input logic                o_cxsvalid,
  input logic                o_cxscrdrtn,
  input cxs_state_e          o_state,
  input logic [CREDIT_W-1:0] credit_r,
  input logic                s1_valid_r
);

  // ---------------------------------------------------------------------------
  // Credits held, counted at the pins
  // ---------------------------------------------------------------------------
  // A grant is taken outside STOP while fewer than CXS_MAX_CREDIT credits
  // remain after this clock's flit and return.
  localparam int unsigned HELD_W = CREDIT_W + 2;

  logic              port_reset;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] used;
  logic [HELD_W-1:0] held_after;
  logic              grant_taken;
  logic [HELD_W-1:0] internal;

  assign port_reset  = !i_rst_n || i_quarantine_clear;
  assign used        = HELD_W'(o_cxsvalid) + HELD_W'(o_cxscrdrtn);
  assign held_after  = held_r - used;
  assign grant_taken = i_cxscrdgnt && (o_state != CXS_STOP)
                       && (held_after < HELD_W'(CXS_MAX_CREDIT));
  assign internal    = HELD_W'(credit_r) + HELD_W'(s1_valid_r) + used;

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      held_r <= '0;
    end else begin
      held_r <= held_after + HELD_W'(grant_taken);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (!port_reset) begin
      assert (held_r <= HELD_W'(CXS_MAX_CREDIT));
      assert (used <= held_r);
      assert (!o_cxscrdrtn || !o_cxsvalid);
      assert ((o_state != CXS_STOP) || (held_r == '0));
      assert (internal == held_r);
    end
  end
`else
  snz_fv_egress_credit_max_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    held_r <= HELD_W'(CXS_MAX_CREDIT));

  snz_fv_egress_credit_reuse_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    (o_cxsvalid || o_cxscrdrtn) |-> used <= held_r);

  snz_fv_egress_return_alone_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    o_cxscrdrtn |-> !o_cxsvalid);

  snz_fv_egress_stop_empty_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    (o_state == CXS_STOP) |-> held_r == '0);

  snz_fv_egress_counter_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    internal == held_r);
`endif

endmodule

bind snz_cxs_egress snz_cxs_egress_sva u_snz_cxs_egress_sva (.*);
