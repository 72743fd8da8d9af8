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
  // The deficit of the last clock is registered with its thermometers for the
  // sums that the next clock can need. The decisions of the last clock (the
  // take, whether the port began a fresh turn and the forfeit) land in small
  // registers and are applied by selects in the next clock, so the late take
  // never reaches an adder or a wide register.
  //
  // A fresh turn is decided on thermometers built in the clock before it, so
  // quantum_r keeps the quantum they were built with, and the level of the
  // turn adds that value. A held turn after a fresh one and a fresh turn
  // then read the level plus different quanta, so each has its own
  // thermometer.
  logic        [  QUANTUM_W-1:0] quantum_r;
  logic signed [      SUM_W-1:0] level_r;
  logic signed [      SUM_W-1:0] level_added_r;
  logic        [     BASE_N-1:0] level_above_r;
  logic        [     BASE_N-1:0] added_above_r;
  logic        [     BASE_N-1:0] plus_one_above_r;
  logic        [     BASE_N-1:0] plus_two_above_r;
  logic        [PAYLOAD_SLOTS:0] quantum_above_r;
  logic        [PAYLOAD_SLOTS:0] spent_r;
  logic                          added_r;
  logic                          forfeit_r;

  // The thermometer selects are decoded copies of the fresh turn and forfeit
  // flags, split between a held and a fresh turn, so no single flop drives
  // every select. The copies for a fresh turn are inverted to keep synthesis
  // from merging them with those for a held turn.
  logic                          keep_level_r;
  logic                          keep_level_n_r;
  logic                          keep_plus_r;
  logic                          keep_plus_n_r;
  logic                          forfeit_n_r;

  // The take of the last clock has three copies. spent_r shifts the level
  // thermometer, spent_one_r the two thermometers of the level plus one
  // quantum and spent_two_n_r that of two quanta. spent_one_r is reset by
  // i_rst_n alone, which is safe because the take is zero while the link is
  // down, and spent_two_n_r is inverted. Both differences keep synthesis from
  // merging the copies with spent_r.
  logic        [PAYLOAD_SLOTS:0] spent_one_r;
  logic        [PAYLOAD_SLOTS:0] spent_two_n_r;

  // ---------------------------------------------------------------------------
  // Deficit above each offset
  // ---------------------------------------------------------------------------
  // A held turn reads the last level, with the quantum of the last clock's
  // fresh turn added when there was one, and a fresh turn reads the same plus
  // quantum_r, or quantum_r alone after a forfeit. The thermometers of the
  // level are shifted by the take of the last clock. The fresh flag selects
  // last, so it drives one multiplexer.
  logic [PAYLOAD_SLOTS:0] held_level;
  logic [PAYLOAD_SLOTS:0] held_plus;
  logic [PAYLOAD_SLOTS:0] fresh_level;
  logic [PAYLOAD_SLOTS:0] fresh_plus;
  logic [PAYLOAD_SLOTS:0] fresh_forfeit;
  logic [PAYLOAD_SLOTS:0] level_shifted;
  logic [PAYLOAD_SLOTS:0] added_shifted;
  logic [PAYLOAD_SLOTS:0] plus_one_shifted;
  logic [PAYLOAD_SLOTS:0] plus_two_shifted;
  logic [PAYLOAD_SLOTS:0] held_above;
  logic [PAYLOAD_SLOTS:0] fresh_above;
  logic [PAYLOAD_SLOTS:0] start_above;

  assign level_shifted    = above_after(level_above_r, spent_r);
  assign added_shifted    = above_after(added_above_r, spent_one_r);
  assign plus_one_shifted = above_after(plus_one_above_r, spent_one_r);
  assign plus_two_shifted = above_after(plus_two_above_r, ~spent_two_n_r);

  assign held_level       = {(PAYLOAD_SLOTS + 1) {keep_level_r}};
  assign held_plus        = {(PAYLOAD_SLOTS + 1) {keep_plus_r}};
  assign fresh_level      = {(PAYLOAD_SLOTS + 1) {!keep_level_n_r}};
  assign fresh_plus       = {(PAYLOAD_SLOTS + 1) {!keep_plus_n_r}};
  assign fresh_forfeit    = {(PAYLOAD_SLOTS + 1) {!forfeit_n_r}};
  assign held_above       = (held_level & level_shifted) | (held_plus & added_shifted);
  assign fresh_above      = (fresh_level & plus_one_shifted) | (fresh_plus & plus_two_shifted)
                            | (fresh_forfeit & quantum_above_r);
  assign start_above      = i_fresh ? fresh_above : held_above;
  assign o_above          = start_above[PAYLOAD_SLOTS-1:0];

  // ---------------------------------------------------------------------------
  // Next level
  // ---------------------------------------------------------------------------
  // A port that ends its turn keeps a negative deficit and forfeits a positive
  // one, so a port without eligible data cannot save up a burst. A port that
  // ends its turn took exactly its limit, so the check does not wait for the
  // take. The two quanta of the sum for two fresh turns in a row are added
  // beside the deficit, so that sum has the depth of the others.
  logic signed [ SUM_W-1:0] charge;
  logic signed [ SUM_W-1:0] quantum;
  logic signed [ SUM_W-1:0] quantum_pair;
  logic signed [ SUM_W-1:0] spent;
  logic signed [ SUM_W-1:0] deficit;
  logic signed [ SUM_W-1:0] deficit_added;
  logic signed [ SUM_W-1:0] deficit_plus_one;
  logic signed [ SUM_W-1:0] deficit_plus_two;
  logic                     added;
  logic                     forfeit;
  logic        [BASE_N-1:0] quantum_above;

  assign charge           = $signed({{(SUM_W - QUANTUM_W) {1'b0}}, quantum_r});
  assign quantum          = $signed({{(SUM_W - QUANTUM_W) {1'b0}}, i_quantum});
  assign quantum_pair     = charge + quantum;
  assign spent            = $signed({{(SUM_W - TAKE_W) {1'b0}}, onehot_count(spent_r)});
  assign deficit          = forfeit_r ? '0 : (added_r ? level_added_r : level_r) - spent;
  assign deficit_added    = deficit + charge;
  assign deficit_plus_one = deficit + quantum;
  assign deficit_plus_two = deficit + quantum_pair;
  assign quantum_above    = above_th(quantum);
  assign added            = i_active && i_fresh;
  assign forfeit          = i_done && (|(i_stop & start_above));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spent_one_r   <= TAKE_ONE;
      spent_two_n_r <= ~TAKE_ONE;
    end else begin
      spent_one_r   <= i_take_onehot;
      spent_two_n_r <= ~i_take_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quantum_r <= '0;
    end else begin
      quantum_r <= i_quantum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r          <= '0;
      level_added_r    <= '0;
      level_above_r    <= '0;
      added_above_r    <= '0;
      plus_one_above_r <= '0;
      plus_two_above_r <= '0;
      quantum_above_r  <= '0;
      spent_r          <= TAKE_ONE;
      added_r          <= 1'b0;
      forfeit_r        <= 1'b0;
      keep_level_r     <= 1'b1;
      keep_level_n_r   <= 1'b0;
      keep_plus_r      <= 1'b0;
      keep_plus_n_r    <= 1'b1;
      forfeit_n_r      <= 1'b1;
    end else if (!i_link_active) begin
      level_r          <= '0;
      level_added_r    <= charge;
      level_above_r    <= '0;
      added_above_r    <= above_th(charge);
      plus_one_above_r <= quantum_above;
      plus_two_above_r <= above_th(quantum_pair);
      quantum_above_r  <= quantum_above[PAYLOAD_SLOTS:0];
      spent_r          <= TAKE_ONE;
      added_r          <= 1'b0;
      forfeit_r        <= 1'b0;
      keep_level_r     <= 1'b1;
      keep_level_n_r   <= 1'b0;
      keep_plus_r      <= 1'b0;
      keep_plus_n_r    <= 1'b1;
      forfeit_n_r      <= 1'b1;
    end else begin
      level_r          <= deficit;
      level_added_r    <= deficit_added;
      level_above_r    <= above_th(deficit);
      added_above_r    <= above_th(deficit_added);
      plus_one_above_r <= above_th(deficit_plus_one);
      plus_two_above_r <= above_th(deficit_plus_two);
      quantum_above_r  <= quantum_above[PAYLOAD_SLOTS:0];
      spent_r          <= i_take_onehot;
      added_r          <= added;
      forfeit_r        <= forfeit;
      keep_level_r     <= !added && !forfeit;
      keep_level_n_r   <= added || forfeit;
      keep_plus_r      <= added && !forfeit;
      keep_plus_n_r    <= !added || forfeit;
      forfeit_n_r      <= !forfeit;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned OFFSET_N = PAYLOAD_SLOTS + 1;

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_deficit_base_th_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_active |-> (level_above_r == above_th(
      level_r
  )));

  snz_deficit_quanta_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!$past(i_rst_n) || (level_added_r == level_r + $past(charge)))
        && (added_above_r == above_th(level_added_r))
        && (plus_one_above_r == above_th(level_r + charge))
        && (plus_two_above_r == above_th(level_added_r + charge))
        && (quantum_above_r == OFFSET_N'(above_th(charge))));

  snz_deficit_in_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deficit <= LIMIT) && (deficit >= -LIMIT));

  snz_deficit_turn_above_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_above == OFFSET_N'(above_th(deficit + (i_fresh ? charge : '0))));

  snz_deficit_fresh_charge_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    added && !forfeit |=>
        ($past(start_above) == OFFSET_N'(above_th(deficit + SUM_W'($past(i_take))))));

  snz_deficit_select_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (keep_level_r == (!added_r && !forfeit_r)) && (keep_plus_r == (added_r && !forfeit_r))
        && (keep_level_n_r == !keep_level_r) && (keep_plus_n_r == !keep_plus_r)
        && (forfeit_n_r == !forfeit_r));

  snz_deficit_spent_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (spent_one_r == spent_r) && (spent_two_n_r == ~spent_r));

  snz_deficit_take_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
      i_take_onehot
  ) && (i_take_onehot[i_take] == 1'b1));
  // verilog_format: on
`endif

endmodule
