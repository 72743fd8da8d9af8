// =============================================================================
// snz_packer_sva.sv
// Remote credit checks, bound into snz_packer
// =============================================================================

module snz_packer_sva
  import snz_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 4,
  parameter int unsigned COUNT_W   = 7
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic [NUM_PORTS-1:0][COUNT_W-1:0]     i_q_count,
  input logic [NUM_PORTS-1:0][TAKE_W-1:0]      o_q_take,
  input logic                                  i_link_active,
  input logic                                  i_credit_init,
  input logic [MAX_STREAMS-1:0][FREED_W-1:0]   i_far_pool,
  input logic                                  i_far_valid,
  input logic [MAX_STREAMS-1:0][FREED_W-1:0]   i_far_freed
);

  // ---------------------------------------------------------------------------
  // Remote pool use per stream
  // ---------------------------------------------------------------------------
  // Slots taken since credit initialization, less the far freed count, must
  // stay within the pool. The freed count is cumulative modulo 2048, and the
  // newest one seen is used, so the check is the loosest the rule allows.
  typedef logic [FREED_W-1:0] count_t;

  count_t [NUM_PORTS-1:0] pool_r;
  count_t [NUM_PORTS-1:0] taken_r;
  count_t [NUM_PORTS-1:0] freed_r;
  count_t [NUM_PORTS-1:0] freed_now;
  count_t [NUM_PORTS-1:0] taken_now;
  count_t [NUM_PORTS-1:0] in_use;
  logic                   far_ok;

  assign far_ok = i_far_valid && i_link_active;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      freed_now[p] = far_ok ? i_far_freed[p] : freed_r[p];
      taken_now[p] = taken_r[p] + count_t'(o_q_take[p]);
      in_use[p]    = taken_now[p] - freed_now[p];
    end
  end

  // Credits are zeroed when the link falls and set by credit initialization
  logic link_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
    end else begin
      link_r <= i_link_active;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n) begin
        pool_r[p]  <= '0;
        taken_r[p] <= '0;
        freed_r[p] <= '0;
      end else if (i_credit_init) begin
        pool_r[p]  <= i_far_pool[p];
        taken_r[p] <= '0;
        freed_r[p] <= '0;
      end else if (link_r && !i_link_active) begin
        pool_r[p]  <= '0;
        taken_r[p] <= '0;
        freed_r[p] <= '0;
      end else begin
        taken_r[p] <= taken_now[p];
        freed_r[p] <= freed_now[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        assert (in_use[p] <= pool_r[p]);
        assert (count_t'(taken_r[p] - freed_r[p]) <= pool_r[p]);
        assert (!i_link_active || (COUNT_W'(o_q_take[p]) <= i_q_count[p]));
      end
    end
  end
`else
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    snz_fv_packer_credit_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use[p] <= pool_r[p]);

    snz_fv_packer_pool_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_t'(taken_r[p] - freed_r[p]) <= pool_r[p]);

    snz_fv_packer_take_count_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_active |-> COUNT_W'(o_q_take[p]) <= i_q_count[p]);
  end
`endif

endmodule

bind snz_packer snz_packer_sva #(
  .NUM_PORTS (NUM_PORTS),
  .COUNT_W   (COUNT_W)
) u_snz_packer_sva (.*);
