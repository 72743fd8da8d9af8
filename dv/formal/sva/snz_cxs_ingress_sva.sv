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
  input logic [CREDIT_W-1:0] credits
);

  // ---------------------------------------------------------------------------
  // Credits outstanding, counted from the pins
  // ---------------------------------------------------------------------------
  // Flits and returns are used one clock after the pins, against every credit
  // granted so far. A flit takes a credit ahead of a return.
  localparam int unsigned OUT_W = CREDIT_W + 2;

  logic              port_reset;
  logic              flit_r;
  logic              return_r;
  logic [OUT_W-1:0]  left_r;
  logic [OUT_W-1:0]  outstanding;
  logic              flit_used;
  logic              return_used;

  assign port_reset  = !i_rst_n || i_quarantine_clear;
  assign outstanding = left_r + OUT_W'(o_cxscrdgnt);
  assign flit_used   = flit_r && (outstanding != '0);
  assign return_used = return_r && (outstanding > OUT_W'(flit_used));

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
      left_r <= '0;
    end else begin
      left_r <= outstanding - OUT_W'(flit_used) - OUT_W'(return_used);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (!port_reset) begin
      assert (outstanding <= OUT_W'(CXS_MAX_CREDIT));
      assert ((state != CXS_STOP) || (outstanding == '0));
      assert ((state != CXS_ACTIVATE) || (outstanding == '0));
      assert (!o_cxscrdgnt || (state == CXS_RUN));
      assert (OUT_W'(credits) == outstanding);
    end
  end
`else
  snz_fv_ingress_credit_max_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    outstanding <= OUT_W'(CXS_MAX_CREDIT));

  snz_fv_ingress_stop_empty_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    (state == CXS_STOP) || (state == CXS_ACTIVATE) |-> outstanding == '0);

  snz_fv_ingress_grant_run_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    o_cxscrdgnt |-> state == CXS_RUN);

  snz_fv_ingress_counter_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    OUT_W'(credits) == outstanding);
`endif

endmodule

bind snz_cxs_ingress snz_cxs_ingress_sva u_snz_cxs_ingress_sva (.*);
