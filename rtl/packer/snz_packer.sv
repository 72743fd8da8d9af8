// =============================================================================
// snz_packer.sv
// Deficit-weighted slot packer over the ingress queues
// =============================================================================

module snz_packer
  import snz_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 4,
  parameter int unsigned QUEUE_SLOTS = 112,
  parameter int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1),
  parameter int unsigned SLOT_LIMIT  = PAYLOAD_SLOTS,
  localparam int unsigned VIEW_SLOTS = 2 * PAYLOAD_SLOTS,
  localparam int unsigned AVAIL_N    = 2 * PAYLOAD_SLOTS - 1 + MAX_GROUP_SLOTS
) (
  input logic i_clk,
  input logic i_rst_n,

  // Ingress slot queues, registered views ahead of the take in flight
  input  slot_t [NUM_PORTS-1:0][   VIEW_SLOTS-1:0]                   i_q_slots,
  input  logic  [NUM_PORTS-1:0][      COUNT_W-1:0]                   i_q_count,
  input  logic  [NUM_PORTS-1:0][        AVAIL_N:1]                   i_q_avail,
  input  logic  [NUM_PORTS-1:0][  PAYLOAD_SLOTS:0]                   i_q_grp_valid,
  input  logic  [NUM_PORTS-1:0][  PAYLOAD_SLOTS:0][GROUP_LEN_W-1:0] i_q_grp_len,
  output logic  [NUM_PORTS-1:0][       TAKE_W-1:0]                   o_q_take,

  // Remote pools
  input logic                                  i_link_active,
  input logic                                  i_credit_init,
  input logic [MAX_STREAMS-1:0][  FREED_W-1:0] i_far_pool,
  input logic                                  i_far_valid,
  input logic [MAX_STREAMS-1:0][  FREED_W-1:0] i_far_freed,
  input logic [  NUM_PORTS-1:0][QUANTUM_W-1:0] i_quantum,

  // Payload towards the transmit link layer
  output logic     o_pay_valid,
  output payload_t o_pay,
  input  logic     i_pay_ready
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned RUN_W = $clog2(PAYLOAD_SLOTS + 1);
  localparam int unsigned CREDIT_N = MAX_GROUP_SLOTS + PAYLOAD_SLOTS - 1;
  localparam int unsigned FULL = SLOT_LIMIT;

  // ---------------------------------------------------------------------------
  // Run arithmetic on one-hot and thermometer codes
  // ---------------------------------------------------------------------------
  // A run length or position is one-hot over 0..FULL, or a thermometer whose
  // bit x means at least x. Sums saturate at FULL, the full flit, so they stay
  // associative and a few two-input sums replace the serial walk over ports.
  function automatic logic [FULL:1] sum_th(logic [FULL:0] a, logic [FULL:1] b);
    logic [FULL:1] sum;
    logic [FULL:0] reach;
    for (int x = 1; x <= FULL; x++) begin
      for (int i = 0; i <= FULL; i++) begin
        if (i >= x) begin
          reach[i] = 1'b1;
        end else begin
          reach[i] = b[x-i];
        end
      end
      sum[x] = |(a & reach);
    end
    return sum;
  endfunction

  function automatic logic [FULL:0] th_onehot(logic [FULL:1] th);
    logic [FULL:0] onehot;
    onehot[0] = !th[1];
    onehot[FULL] = th[FULL];
    for (int x = 1; x < FULL; x++) begin
      onehot[x] = th[x] && !th[x+1];
    end
    return onehot;
  endfunction

  function automatic logic [FULL:0] keep_onehot(logic [FULL:0] onehot, logic keep);
    logic [FULL:0] result;
    result    = keep ? onehot : '0;
    result[0] = onehot[0] || !keep;
    return result;
  endfunction

  function automatic logic [RUN_W-1:0] onehot_count(logic [FULL:0] onehot);
    logic [RUN_W-1:0] count;
    count = '0;
    for (int x = 1; x <= FULL; x++) begin
      count |= onehot[x] ? RUN_W'(x) : '0;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Turn state
  // ---------------------------------------------------------------------------
  logic [   PORT_W-1:0] cur_r;
  logic [   PORT_W-1:0] cur_nxt;
  logic                 fresh_r;
  logic                 fresh_nxt;
  logic [NUM_PORTS-1:0] in_group_r;
  logic [NUM_PORTS-1:0] in_group_nxt;

  // ---------------------------------------------------------------------------
  // Turn state decoded per port
  // ---------------------------------------------------------------------------
  // Whether each port starts a fresh turn and which ports are ahead of it are
  // registered from the next turn state, so the current port never fans out
  // through the deficits and the position network.
  logic [NUM_PORTS-1:0]                port_fresh_r;
  logic [NUM_PORTS-1:0]                port_fresh_nxt;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ahead_r;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ahead_nxt;

  function automatic logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ahead_of(logic [PORT_W-1:0] cur);
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ahead;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        ahead[p][q] = (PORT_W'(q) - cur) < (PORT_W'(p) - cur);
      end
    end
    return ahead;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline state
  // ---------------------------------------------------------------------------
  logic                                        fire;
  logic                                        s1_valid_r;
  slot_t    [NUM_PORTS-1:0][         FULL-1:0] s1_slots_r;
  logic     [NUM_PORTS-1:0][           FULL:1] s1_pos_th_r;
  logic     [NUM_PORTS-1:0][           FULL:0] s1_len_onehot_r;
  logic     [       FULL:1]                    s1_count_th_r;
  logic                                        s1_advance;
  payload_t                                    s2_pay;
  logic                                        out_valid_r;
  payload_t                                    out_r;
  logic                                        skid_valid_r;
  payload_t                                    skid_r;
  logic                                        pop;

  // ---------------------------------------------------------------------------
  // Per-port state and run limits
  // ---------------------------------------------------------------------------
  logic     [NUM_PORTS-1:0][       CREDIT_N:1] credit;
  logic     [NUM_PORTS-1:0][PAYLOAD_SLOTS-1:0] above;
  logic     [NUM_PORTS-1:0][           FULL:0] stop;
  logic     [NUM_PORTS-1:0][           FULL:1] stop_th;
  logic     [NUM_PORTS-1:0][PAYLOAD_SLOTS-1:0] slot_end;
  logic     [NUM_PORTS-1:0][PAYLOAD_SLOTS-1:0] group_end;
  logic     [NUM_PORTS-1:0]                    active;
  logic     [NUM_PORTS-1:0]                    done;
  logic     [NUM_PORTS-1:0][       TAKE_W-1:0] take;
  logic     [NUM_PORTS-1:0][           FULL:0] take_onehot;

  // ---------------------------------------------------------------------------
  // Queue heads past the take in flight
  // ---------------------------------------------------------------------------
  // The take leaves from a register and pops the queue one clock later, so
  // the queue views still hold the slots of the last take. Each view is
  // shifted by that take, selected by its one-hot copy. The slot data, which
  // only goes to the selection stage, has its own inverted copy of the select,
  // so the control bits of the window see a light load. The inversion stops
  // synthesis from merging the two copies.
  logic     [NUM_PORTS-1:0][       TAKE_W-1:0] take_r;
  logic     [NUM_PORTS-1:0][           FULL:0] flight_r;
  logic     [NUM_PORTS-1:0][           FULL:0] flight_data_n_r;
  slot_t    [NUM_PORTS-1:0][         FULL-1:0] head_slots;
  logic     [NUM_PORTS-1:0][PAYLOAD_SLOTS-1:0] head_valid;
  logic     [NUM_PORTS-1:0][PAYLOAD_SLOTS-1:0] head_whole;
  logic     [NUM_PORTS-1:0]                    head_grp_valid;
  logic     [NUM_PORTS-1:0][  GROUP_LEN_W-1:0] head_grp_len;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      head_valid[p]     = '0;
      head_whole[p]     = '0;
      group_end[p]      = '0;
      head_grp_valid[p] = 1'b0;
      head_grp_len[p]   = '0;
      for (int k = 0; k <= FULL; k++) begin
        if (flight_r[p][k]) begin
          head_grp_valid[p] |= i_q_grp_valid[p][k];
          head_grp_len[p] |= i_q_grp_len[p][k];
          for (int j = 0; j < PAYLOAD_SLOTS; j++) begin
            head_valid[p][j] |= i_q_avail[p][k+j+1];
            head_whole[p][j] |= i_q_avail[p][k+j+MAX_GROUP_SLOTS];
            group_end[p][j] |= i_q_slots[p][k+j].tag.group_end;
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      head_slots[p] = '0;
      for (int k = 0; k <= FULL; k++) begin
        if (!flight_data_n_r[p][k]) begin
          for (int j = 0; j < FULL; j++) begin
            head_slots[p][j] |= i_q_slots[p][k+j];
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    snz_packer_credit #(
      .CREDIT_N(CREDIT_N)
    ) u_credit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_active(i_link_active),
      .i_credit_init(i_credit_init),
      .i_pool       (i_far_pool[p]),
      .i_far_valid  (i_far_valid),
      .i_far_freed  (i_far_freed[p]),
      .i_take       (take[p]),
      .i_take_onehot((PAYLOAD_SLOTS + 1)'(take_onehot[p])),
      .o_credit     (credit[p])
    );

    snz_packer_deficit u_deficit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_active(i_link_active),
      .i_quantum    (i_quantum[p]),
      .i_fresh      (port_fresh_r[p]),
      .i_active     (active[p]),
      .i_done       (done[p]),
      .i_stop       ((PAYLOAD_SLOTS + 1)'(stop[p])),
      .i_take       (take[p]),
      .i_take_onehot((PAYLOAD_SLOTS + 1)'(take_onehot[p])),
      .o_above      (above[p])
    );

    snz_packer_table #(
      .CREDIT_N  (CREDIT_N),
      .SLOT_LIMIT(SLOT_LIMIT)
    ) u_table (
      .i_group_end(group_end[p]),
      .i_valid    (head_valid[p]),
      .i_whole    (head_whole[p]),
      .i_grp_valid(head_grp_valid[p]),
      .i_grp_len  (head_grp_len[p]),
      .i_credit   (credit[p]),
      .i_deficit  (above[p]),
      .i_in_group (in_group_r[p]),
      .o_stop     (stop[p]),
      .o_stop_th  (stop_th[p]),
      .o_slot_end (slot_end[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Run positions
  // ---------------------------------------------------------------------------
  // Ports are served in round-robin order from the current port. A port starts
  // where the runs of the ports ahead of it end, so its position is the sum of
  // their limits, and it is reached only while that sum is below FULL.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][FULL:0] ahead_onehot;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][FULL:1] ahead_th;
  logic [NUM_PORTS-1:0][       FULL:1]         pos_th;
  logic [NUM_PORTS-1:0][       FULL:1]         end_th;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        ahead_onehot[p][q] = keep_onehot(stop[q], ahead_r[p][q]);
        ahead_th[p][q] = stop_th[q] & {FULL{ahead_r[p][q]}};
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_position
    localparam int unsigned P1 = (p + NUM_PORTS - 1) % NUM_PORTS;
    localparam int unsigned P2 = (p + NUM_PORTS - 2) % NUM_PORTS;
    localparam int unsigned P3 = (p + NUM_PORTS - 3) % NUM_PORTS;

    if (NUM_PORTS == 4) begin : g_four
      logic [FULL:1] near_th;
      logic [FULL:0] own_onehot;

      assign near_th    = sum_th(ahead_onehot[p][P1], ahead_th[p][P2]);
      assign own_onehot = th_onehot(sum_th(ahead_onehot[p][P3], stop_th[p]));
      assign pos_th[p]  = sum_th(ahead_onehot[p][P3], near_th);
      assign end_th[p]  = sum_th(own_onehot, near_th);
    end else begin : g_two
      assign pos_th[p] = ahead_th[p][P1];
      assign end_th[p] = sum_th(ahead_onehot[p][P1], stop_th[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // Takes
  // ---------------------------------------------------------------------------
  // A port whose run reaches the end of the flit takes what is left of it and
  // stays current. Every other port reached takes its limit and ends its turn.
  logic [NUM_PORTS-1:0][FULL:0] pos_onehot;
  logic [NUM_PORTS-1:0][FULL:0] rest_onehot;
  logic [NUM_PORTS-1:0]         full;
  logic [NUM_PORTS-1:0]         reached;
  logic [       FULL:1]         total_th;

  always_comb begin
    total_th = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pos_onehot[p]  = th_onehot(pos_th[p]);
      reached[p]     = !pos_th[p][FULL];
      active[p]      = fire && reached[p];
      full[p]        = active[p] && end_th[p][FULL];
      done[p]        = active[p] && !end_th[p][FULL];

      rest_onehot[p] = '0;
      for (int x = 1; x <= FULL; x++) begin
        rest_onehot[p][x] = pos_onehot[p][FULL-x];
      end

      take_onehot[p] = '0;
      if (!active[p]) begin
        take_onehot[p][0] = 1'b1;
      end else if (end_th[p][FULL]) begin
        take_onehot[p] = rest_onehot[p];
      end else begin
        take_onehot[p] = stop[p];
      end
      total_th |= end_th[p];
    end
  end

  // The end of the flit is known last, so the binary take and the group flag
  // are formed for both outcomes and chosen by it. Encoding the one-hot take
  // after the choice put the encoder on the path from the queue views.
  logic [NUM_PORTS-1:0][TAKE_W-1:0] stop_count;
  logic [NUM_PORTS-1:0][TAKE_W-1:0] rest_count;
  logic [NUM_PORTS-1:0]             stop_in_group;
  logic [NUM_PORTS-1:0]             rest_in_group;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      stop_count[p]    = TAKE_W'(onehot_count(stop[p]));
      rest_count[p]    = TAKE_W'(onehot_count(rest_onehot[p]));
      stop_in_group[p] = |(stop[p] & {~slot_end[p][FULL-1:0], in_group_r[p]});
      rest_in_group[p] = |(rest_onehot[p] & {~slot_end[p][FULL-1:0], in_group_r[p]});

      if (!active[p]) begin
        take[p]         = '0;
        in_group_nxt[p] = in_group_r[p];
      end else if (end_th[p][FULL]) begin
        take[p]         = rest_count[p];
        in_group_nxt[p] = rest_in_group[p];
      end else begin
        take[p]         = stop_count[p];
        in_group_nxt[p] = stop_in_group[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    cur_nxt   = cur_r;
    fresh_nxt = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (full[p]) begin
        cur_nxt   = PORT_W'(p);
        fresh_nxt = 1'b0;
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      port_fresh_nxt[p] = (cur_nxt != PORT_W'(p)) || fresh_nxt;
    end
    ahead_nxt = ahead_of(cur_nxt);
  end

  // ---------------------------------------------------------------------------
  // Selection stage
  // ---------------------------------------------------------------------------
  // Selection needs only registered occupancy: the stage is free whenever the
  // output skid entry is, so the ready input never reaches the queue takes.
  assign fire     = i_link_active && !i_credit_init && !(s1_valid_r && skid_valid_r);
  assign o_q_take = take_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_active) begin
      take_r          <= '0;
      flight_r        <= {NUM_PORTS{(FULL + 1)'(1)}};
      flight_data_n_r <= ~{NUM_PORTS{(FULL + 1)'(1)}};
    end else begin
      take_r          <= take;
      flight_r        <= take_onehot;
      flight_data_n_r <= ~take_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_active) begin
      cur_r             <= '0;
      fresh_r           <= 1'b1;
      in_group_r        <= '0;
      port_fresh_r      <= '1;
      ahead_r           <= ahead_of('0);
    end else if (fire) begin
      cur_r             <= cur_nxt;
      fresh_r           <= fresh_nxt;
      in_group_r        <= in_group_nxt;
      port_fresh_r      <= port_fresh_nxt;
      ahead_r           <= ahead_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_active) begin
      s1_valid_r <= 1'b0;
    end else if (fire) begin
      s1_valid_r <= total_th[1];
    end else if (s1_advance) begin
      s1_valid_r <= 1'b0;
    end
  end

  // Positions, lengths and the slot count are registered in the codes of the
  // position network and made binary in the crossbar stage, to keep the
  // conversion off the selection path.
  always_ff @(posedge i_clk) begin
    if (fire) begin
      s1_slots_r      <= head_slots;
      s1_count_th_r   <= total_th;
      s1_pos_th_r     <= pos_th;
      s1_len_onehot_r <= take_onehot;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossbar stage
  // ---------------------------------------------------------------------------
  snz_packer_xbar #(
    .NUM_PORTS (NUM_PORTS),
    .RUN_W     (RUN_W),
    .SLOT_LIMIT(SLOT_LIMIT)
  ) u_xbar (
    .i_slots         (s1_slots_r),
    .i_run_pos_th    (s1_pos_th_r),
    .i_run_len_onehot(s1_len_onehot_r),
    .i_slot_count_th (s1_count_th_r),
    .o_pay           (s2_pay)
  );

  // ---------------------------------------------------------------------------
  // Output register with one skid entry
  // ---------------------------------------------------------------------------
  assign s1_advance = s1_valid_r && !skid_valid_r;
  assign pop        = out_valid_r && i_pay_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_active) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (skid_valid_r) begin
        if (pop) begin
          skid_valid_r <= 1'b0;
        end
      end else if (s1_advance) begin
        if (out_valid_r && !pop) begin
          skid_valid_r <= 1'b1;
        end else begin
          out_valid_r <= 1'b1;
        end
      end else if (pop) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_valid_r) begin
      if (pop) begin
        out_r <= skid_r;
      end
    end else if (s1_advance) begin
      if (out_valid_r && !pop) begin
        skid_r <= s2_pay;
      end else begin
        out_r <= s2_pay;
      end
    end
  end

  assign o_pay_valid = out_valid_r;
  assign o_pay       = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic runs_contiguous(slot_map_t [PAYLOAD_SLOTS-1:0] map,
                                           logic [SLOT_CNT_W-1:0] count);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < PAYLOAD_SLOTS; i++) begin
      for (int k = i + 2; k < PAYLOAD_SLOTS; k++) begin
        if ((k < int'(count))
            && (map[i].stream == map[k].stream)
            && (map[i].stream != map[k-1].stream)) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic int unsigned take_total(logic [NUM_PORTS-1:0][TAKE_W-1:0] takes);
    int unsigned total;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      total += int'(takes[p]);
    end
    return total;
  endfunction

  function automatic logic past_limit_zero(slot_map_t [PAYLOAD_SLOTS-1:0] map,
                                           logic [PAYLOAD_SLOTS-1:0][SLOT_W-1:0] slots);
    logic zero;
    zero = 1'b1;
    for (int i = SLOT_LIMIT; i < PAYLOAD_SLOTS; i++) begin
      zero &= (map[i] == '0) && (slots[i] == '0);
    end
    return zero;
  endfunction

  initial begin
    snz_ports_power_of_two_a : assert ((NUM_PORTS == 2) || (NUM_PORTS == 4));
    snz_slot_limit_range_a : assert ((SLOT_LIMIT >= 1) && (SLOT_LIMIT <= PAYLOAD_SLOTS));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_sva
    // verilog_format: off (Verible splits the calls in long assertions apart)
    snz_flight_within_count_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_active |-> COUNT_W'(o_q_take[p]) <= i_q_count[p]);

    snz_take_within_count_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_active |-> int'(take[p]) + int'(take_r[p]) <= int'(i_q_count[p]));

    snz_take_within_view_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[p] == '0 || head_valid[p][(int'(take[p]) + PAYLOAD_SLOTS - 1) % PAYLOAD_SLOTS]);

    snz_take_encoded_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take[p] == TAKE_W'(onehot_count(take_onehot[p])))
          && (in_group_nxt[p] == |(take_onehot[p] & {~slot_end[p][FULL-1:0], in_group_r[p]})));

    snz_take_within_flit_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_q_take[p] <= TAKE_W'(PAYLOAD_SLOTS));

    snz_flight_onehot_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot(flight_r[p]) && flight_r[p][int'(take_r[p])]);

    snz_no_take_idle_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_link_active |-> (take[p] == '0));

    snz_no_flight_idle_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_link_active |=> (o_q_take[p] == '0));

    snz_port_fresh_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_fresh_r[p] == ((cur_r != PORT_W'(p)) || fresh_r));

    snz_group_only_current_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_group_r[p] |-> ((cur_r == PORT_W'(p)) && !fresh_r));

    snz_group_rest_goes_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_group_r[p] && i_link_active |-> stop_th[p][1]);

    snz_group_rest_queued_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_group_r[p] && i_link_active |-> head_grp_valid[p]);
  end

  snz_turn_decode_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_r == ahead_of(cur_r));

  snz_flight_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_data_n_r == ~flight_r);

  snz_slot_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pay_valid |-> ((o_pay.slot_count != '0) && (o_pay.slot_count <= SLOT_CNT_W'(PAYLOAD_SLOTS))));

  snz_takes_within_limit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_total(take) <= SLOT_LIMIT);

  snz_slot_limit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pay_valid |-> (o_pay.slot_count <= SLOT_CNT_W'(SLOT_LIMIT))
        && past_limit_zero(o_pay.slot_map, o_pay.slots));

  snz_runs_contiguous_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pay_valid |-> runs_contiguous(
      o_pay.slot_map, o_pay.slot_count
  ));

  snz_pay_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pay_valid && !i_pay_ready && i_link_active |=> o_pay_valid && $stable(
      o_pay
  ));

  snz_no_pay_after_down_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_active |=> !o_pay_valid);

  snz_skid_not_overrun_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(skid_valid_r && s1_advance));

  snz_skid_behind_out_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);
  // verilog_format: on
`endif

endmodule
