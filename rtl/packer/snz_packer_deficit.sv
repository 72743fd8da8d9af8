// =============================================================================
// snz_packer_deficit.sv
// Round-robin deficit of one ingress port
// =============================================================================

module snz_packer_deficit
  import snz_pkg::*;
#(
    parameter int unsigned DEFICIT_W = QUANTUM_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_link_active,
    input logic [QUANTUM_W-1:0] i_quantum,

    // Turn of this port in the current selection
    input logic                   i_fresh,
    input logic                   i_continuing,
    input logic                   i_active,
    input logic                   i_done,
    input logic [PAYLOAD_SLOTS:0] i_stop,
    input logic [     TAKE_W-1:0] i_take,
    input logic [PAYLOAD_SLOTS:0] i_take_onehot,

    // Deficit above each group start offset, for the turn the port is in
    output logic [PAYLOAD_SLOTS-1:0] o_above
);

  localparam int unsigned SUM_W = DEFICIT_W + 1;
  localparam int unsigned BASE_N = 2 * PAYLOAD_SLOTS + 1;
  localparam logic signed [SUM_W-1:0] LIMIT = SUM_W'(2 ** QUANTUM_W);
  localparam logic [PAYLOAD_SLOTS:0] TAKE_ONE = (PAYLOAD_SLOTS + 1)'(1);

  function automatic logic [TAKE_W-1:0] onehot_count(logic [PAYLOAD_SLOTS:0] onehot);
    logic [TAKE_W-1:0] count;
    count = '0;
    for (int x = 1; x <= PAYLOAD_SLOTS; x++) begin
      count |= onehot[x] ? TAKE_W'(x) : '0;
    end
    return count;
  endfunction

  function automatic logic [BASE_N-1:0] above_th(logic signed [SUM_W-1:0] value);
    logic [BASE_N-1:0] above;
    for (int v = 0; v < BASE_N; v++) begin
      above[v] = value > SUM_W'(v);
    end
    return above;
  endfunction

  // Value above offsets 0 to 14, for a value kept as base - spent
  function automatic logic [PAYLOAD_SLOTS:0] above_after(logic [BASE_N-1:0] base_above,
                                                         logic [PAYLOAD_SLOTS:0] spent);
    logic [PAYLOAD_SLOTS:0] above;
    for (int v = 0; v <= PAYLOAD_SLOTS; v++) begin
      above[v] = |(spent & base_above[v+:PAYLOAD_SLOTS+1]);
    end
    return above;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The deficit is kept as base - spent, with spent the take of the last clock,
  // so the late take lands only in a register. The base plus one and plus two
  // quanta are kept beside it for fresh turns, and the base and base plus one
  // quantum carry their own thermometers, so no adder lies between a register
  // and a compare.
  logic signed [      SUM_W-1:0] base_r;
  logic signed [      SUM_W-1:0] base_nxt;
  logic signed [      SUM_W-1:0] plus_one_r;
  logic signed [      SUM_W-1:0] plus_one_nxt;
  logic signed [      SUM_W-1:0] plus_two_r;
  logic signed [      SUM_W-1:0] plus_two_nxt;
  logic        [     BASE_N-1:0] base_above_r;
  logic        [     BASE_N-1:0] plus_one_above_r;
  logic        [PAYLOAD_SLOTS:0] spent_r;

  // ---------------------------------------------------------------------------
  // Deficit above each offset
  // ---------------------------------------------------------------------------
  logic        [PAYLOAD_SLOTS:0] deficit_above;
  logic        [PAYLOAD_SLOTS:0] plus_one_above;
  logic        [PAYLOAD_SLOTS:0] start_above;

  assign deficit_above  = above_after(base_above_r, spent_r);
  assign plus_one_above = above_after(plus_one_above_r, spent_r);
  assign start_above    = i_fresh ? plus_one_above : deficit_above;
  assign o_above        = start_above[PAYLOAD_SLOTS-1:0];

  // ---------------------------------------------------------------------------
  // Next deficit
  // ---------------------------------------------------------------------------
  // A port that ends its turn keeps a negative deficit and forfeits a positive
  // one, so a port without eligible data cannot save up a burst.
  logic signed [ SUM_W-1:0] quantum;
  logic signed [ SUM_W-1:0] spent;
  logic signed [ SUM_W-1:0] deficit;
  logic signed [ SUM_W-1:0] plus_one;
  logic signed [ SUM_W-1:0] plus_two;
  logic signed [ SUM_W-1:0] plus_three;
  logic                     forfeit;
  logic signed [ SUM_W-1:0] start;
  logic signed [ SUM_W-1:0] start_plus_one;
  logic signed [ SUM_W-1:0] start_plus_two;
  logic signed [ SUM_W-1:0] held_plus_one;
  logic        [BASE_N-1:0] base_above_nxt;
  logic        [BASE_N-1:0] plus_one_above_nxt;

  assign quantum        = $signed({{(SUM_W - QUANTUM_W) {1'b0}}, i_quantum});
  assign spent          = $signed({{(SUM_W - TAKE_W) {1'b0}}, onehot_count(spent_r)});
  assign deficit        = base_r - spent;
  assign plus_one       = plus_one_r - spent;
  assign plus_two       = plus_two_r - spent;
  assign plus_three     = plus_two_r + quantum - spent;
  // A port that ends its turn took exactly its limit, so the check does not
  // wait for the take.
  assign forfeit        = i_done && (|(i_stop & start_above));

  assign start          = i_continuing ? deficit : plus_one;
  assign start_plus_one = i_continuing ? plus_one : plus_two;
  assign start_plus_two = i_continuing ? plus_two : plus_three;
  assign held_plus_one  = base_r + quantum;

  always_comb begin
    base_nxt     = base_r;
    plus_one_nxt = held_plus_one;
    plus_two_nxt = base_r + (quantum <<< 1);
    if (i_active) begin
      base_nxt     = start;
      plus_one_nxt = start_plus_one;
      plus_two_nxt = start_plus_two;
    end
  end

  // Thermometers of every candidate are formed ahead of the late choice
  always_comb begin
    base_above_nxt     = i_active ? above_th(start) : base_above_r;
    plus_one_above_nxt = i_active ? above_th(start_plus_one) : above_th(held_plus_one);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r           <= '0;
      plus_one_r       <= '0;
      plus_two_r       <= '0;
      base_above_r     <= '0;
      plus_one_above_r <= '0;
      spent_r          <= TAKE_ONE;
    end else if (!i_link_active || (i_active && forfeit)) begin
      base_r           <= '0;
      plus_one_r       <= quantum;
      plus_two_r       <= quantum <<< 1;
      base_above_r     <= '0;
      plus_one_above_r <= above_th(quantum);
      spent_r          <= TAKE_ONE;
    end else begin
      base_r           <= base_nxt;
      plus_one_r       <= plus_one_nxt;
      plus_two_r       <= plus_two_nxt;
      base_above_r     <= base_above_nxt;
      plus_one_above_r <= plus_one_above_nxt;
      if (i_active) begin
        spent_r <= i_take_onehot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  snz_deficit_base_th_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_active |-> (base_above_r == above_th(
      base_r
  )));

  snz_deficit_quanta_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_active && $stable(
      i_quantum
  ) |-> (plus_one_r == base_r + quantum) && (plus_two_r == base_r + (quantum <<< 1)));

  snz_deficit_in_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deficit <= LIMIT) && (deficit >= -LIMIT));

  snz_deficit_fresh_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_continuing == !i_fresh);

  snz_deficit_take_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
      i_take_onehot
  ) && (i_take_onehot[i_take] == 1'b1));
`endif

endmodule
