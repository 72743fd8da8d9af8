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
  // The deficit of the last clock is registered with its thermometers for no,
  // one and two quanta added. The decisions of the last clock (the take, the
  // quantum of a fresh turn and the forfeit) land in small registers and
  // are applied by selects in the next clock, so the late take never reaches
  // an adder or a wide register.
  logic signed [      SUM_W-1:0] level_r;
  logic signed [      SUM_W-1:0] level_plus_one_r;
  logic        [     BASE_N-1:0] level_above_r;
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

  // The take of the last clock has one copy per thermometer it shifts. The
  // copy for the level plus one quantum is reset by i_rst_n alone, which is
  // safe because the take is zero while the link is down, and the copy for
  // two quanta is inverted. Both differences keep synthesis from merging the
  // copies with spent_r.
  logic        [PAYLOAD_SLOTS:0] spent_one_r;
  logic        [PAYLOAD_SLOTS:0] spent_two_n_r;

  // ---------------------------------------------------------------------------
  // Deficit above each offset
  // ---------------------------------------------------------------------------
  // The base is the last level, with the quantum added when the port began a
  // fresh turn in the last clock. A fresh turn in this clock reads the base plus
  // one quantum, and a forfeit in the last clock clears the base and its take.
  // The fresh flag selects last, so it drives one multiplexer.
  logic [PAYLOAD_SLOTS:0] held_level;
  logic [PAYLOAD_SLOTS:0] held_plus;
  logic [PAYLOAD_SLOTS:0] fresh_level;
  logic [PAYLOAD_SLOTS:0] fresh_plus;
  logic [PAYLOAD_SLOTS:0] fresh_forfeit;
  logic [PAYLOAD_SLOTS:0] level_shifted;
  logic [PAYLOAD_SLOTS:0] plus_one_shifted;
  logic [PAYLOAD_SLOTS:0] plus_two_shifted;
  logic [PAYLOAD_SLOTS:0] held_above;
  logic [PAYLOAD_SLOTS:0] fresh_above;
  logic [PAYLOAD_SLOTS:0] start_above;

  assign level_shifted    = above_after(level_above_r, spent_r);
  assign plus_one_shifted = above_after(plus_one_above_r, spent_one_r);
  assign plus_two_shifted = above_after(plus_two_above_r, ~spent_two_n_r);

  assign held_level       = {(PAYLOAD_SLOTS + 1) {keep_level_r}};
  assign held_plus        = {(PAYLOAD_SLOTS + 1) {keep_plus_r}};
  assign fresh_level      = {(PAYLOAD_SLOTS + 1) {!keep_level_n_r}};
  assign fresh_plus       = {(PAYLOAD_SLOTS + 1) {!keep_plus_n_r}};
  assign fresh_forfeit    = {(PAYLOAD_SLOTS + 1) {!forfeit_n_r}};
  assign held_above       = (held_level & level_shifted) | (held_plus & plus_one_shifted);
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
  // take.
  logic signed [ SUM_W-1:0] quantum;
  logic signed [ SUM_W-1:0] spent;
  logic signed [ SUM_W-1:0] deficit;
  logic signed [ SUM_W-1:0] deficit_plus_one;
  logic signed [ SUM_W-1:0] deficit_plus_two;
  logic                     added;
  logic                     forfeit;
  logic        [BASE_N-1:0] quantum_above;

  assign quantum          = $signed({{(SUM_W - QUANTUM_W) {1'b0}}, i_quantum});
  assign spent            = $signed({{(SUM_W - TAKE_W) {1'b0}}, onehot_count(spent_r)});
  assign deficit          = forfeit_r ? '0 : (added_r ? level_plus_one_r : level_r) - spent;
  assign deficit_plus_one = deficit + quantum;
  assign deficit_plus_two = deficit + (quantum <<< 1);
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
      level_r          <= '0;
      level_plus_one_r <= '0;
      level_above_r    <= '0;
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
      level_plus_one_r <= quantum;
      level_above_r    <= '0;
      plus_one_above_r <= quantum_above;
      plus_two_above_r <= above_th(quantum <<< 1);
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
      level_plus_one_r <= deficit_plus_one;
      level_above_r    <= above_th(deficit);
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
  snz_deficit_base_th_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_active |-> (level_above_r == above_th(
      level_r
  )));

  snz_deficit_quanta_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_active && $stable(
      i_quantum
  ) |-> (level_plus_one_r == level_r + quantum)
        && (plus_one_above_r == above_th(level_r + quantum))
        && (plus_two_above_r == above_th(level_r + (quantum <<< 1))));

  snz_deficit_in_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deficit <= LIMIT) && (deficit >= -LIMIT));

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
`endif

endmodule
