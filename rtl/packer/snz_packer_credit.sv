// =============================================================================
// snz_packer_credit.sv
// Remote slot credit of one stream
// =============================================================================

module snz_packer_credit
  import snz_pkg::*;
#(
  parameter int unsigned CREDIT_N = MAX_GROUP_SLOTS + PAYLOAD_SLOTS - 1
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic               i_link_active,
  input logic               i_credit_init,
  input logic [FREED_W-1:0] i_pool,
  input logic               i_far_valid,
  input logic [FREED_W-1:0] i_far_freed,

  // Slots sent in this clock, binary and one-hot
  input logic [     TAKE_W-1:0] i_take,
  input logic [PAYLOAD_SLOTS:0] i_take_onehot,

  output logic [CREDIT_N:1] o_credit
);

  localparam int unsigned BASE_N = CREDIT_N + PAYLOAD_SLOTS;
  localparam logic [PAYLOAD_SLOTS:0] TAKE_ONE = (PAYLOAD_SLOTS + 1)'(1);

  function automatic logic [TAKE_W-1:0] onehot_count(logic [PAYLOAD_SLOTS:0] onehot);
    logic [TAKE_W-1:0] count;
    count = '0;
    for (int x = 1; x <= PAYLOAD_SLOTS; x++) begin
      count |= onehot[x] ? TAKE_W'(x) : '0;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The credit is kept as base - sent, where sent is the take of the last
  // clock, so the late take lands only in a register. The base carries its own
  // thermometer, and shifting it by the sent count gives the credit thermometer
  // without an adder.
  logic                   link_active_r;
  logic [    FREED_W-1:0] base_r;
  logic [    FREED_W-1:0] base_nxt;
  logic [       BASE_N:1] base_th_r;
  logic [       BASE_N:1] base_th_nxt;
  logic [       BASE_N:1] pool_th;
  logic [PAYLOAD_SLOTS:0] sent_r;
  logic [    FREED_W-1:0] far_freed_r;
  logic [    FREED_W-1:0] far_freed_nxt;
  logic [    FREED_W-1:0] delta_r;
  logic [    FREED_W-1:0] delta_nxt;
  logic                   link_down;

  assign link_down = link_active_r && !i_link_active;

  // ---------------------------------------------------------------------------
  // Freed delta, one clock ahead of the credit update
  // ---------------------------------------------------------------------------
  always_comb begin
    far_freed_nxt = far_freed_r;
    delta_nxt     = '0;
    if (i_far_valid && i_link_active) begin
      far_freed_nxt = i_far_freed;
      delta_nxt     = i_far_freed - far_freed_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit thermometer
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int v = 1; v <= CREDIT_N; v++) begin
      o_credit[v] = |(sent_r & base_th_r[v+:PAYLOAD_SLOTS+1]);
    end
  end

  assign base_nxt = base_r - FREED_W'(onehot_count(sent_r)) + delta_r;

  always_comb begin
    for (int v = 1; v <= BASE_N; v++) begin
      base_th_nxt[v] = base_nxt >= FREED_W'(v);
      pool_th[v]     = i_pool >= FREED_W'(v);
    end
  end

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_active_r <= 1'b0;
      base_r        <= '0;
      base_th_r     <= '0;
      sent_r        <= TAKE_ONE;
      far_freed_r   <= '0;
      delta_r       <= '0;
    end else begin
      link_active_r <= i_link_active;
      if (i_credit_init) begin
        base_r      <= i_pool;
        base_th_r   <= pool_th;
        sent_r      <= TAKE_ONE;
        far_freed_r <= '0;
        delta_r     <= '0;
      end else if (link_down) begin
        base_r      <= '0;
        base_th_r   <= '0;
        sent_r      <= TAKE_ONE;
        far_freed_r <= '0;
        delta_r     <= '0;
      end else begin
        base_r      <= base_nxt;
        base_th_r   <= base_th_nxt;
        sent_r      <= i_take_onehot;
        far_freed_r <= far_freed_nxt;
        delta_r     <= delta_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reference counts kept for the assertions only
  logic [FREED_W-1:0] pool_r;
  logic [FREED_W-1:0] sent_total_r;
  logic [FREED_W-1:0] freed_applied_r;
  logic [FREED_W-1:0] credit_value;

  assign credit_value = base_r - FREED_W'(onehot_count(sent_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_r          <= '0;
      sent_total_r    <= '0;
      freed_applied_r <= '0;
    end else if (i_credit_init) begin
      pool_r          <= i_pool;
      sent_total_r    <= '0;
      freed_applied_r <= '0;
    end else if (link_down) begin
      pool_r          <= '0;
      sent_total_r    <= '0;
      freed_applied_r <= '0;
    end else begin
      sent_total_r    <= sent_total_r + FREED_W'(i_take);
      freed_applied_r <= freed_applied_r + delta_r;
    end
  end

  function automatic logic [CREDIT_N:1] thermometer(logic [FREED_W-1:0] value);
    logic [CREDIT_N:1] th;
    for (int v = 1; v <= CREDIT_N; v++) begin
      th[v] = value >= FREED_W'(v);
    end
    return th;
  endfunction

  snz_credit_formula_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    credit_value == pool_r - (sent_total_r - freed_applied_r));

  snz_credit_in_pool_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_value <= pool_r);

  snz_credit_base_th_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) base_th_r[CREDIT_N:1] == thermometer(
      base_r
  ));

  snz_credit_thermometer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit == thermometer(credit_value));

  snz_credit_take_covered_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_credit_init || link_down) || ({1'b0, credit_value} >= (FREED_W + 1)'(i_take)));

  snz_credit_take_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
      i_take_onehot
  ) && (i_take_onehot[i_take] == 1'b1));

  snz_credit_no_take_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_active |-> (i_take == '0));
`endif

endmodule
