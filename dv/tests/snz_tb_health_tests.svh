// =============================================================================
// snz_tb_health_tests.svh
// Link health tests on an idle or active link
// =============================================================================

typedef class snz_tb_tests;

class snz_tb_health_tests;

  // ---------------------------------------------------------------------------
  // Registers and link states
  // ---------------------------------------------------------------------------
  localparam bit [11:0]   LINK_STATUS       = 12'h014;
  localparam bit [11:0]   IRQ_STATUS        = 12'h050;
  localparam bit [11:0]   IRQ_ENABLE        = 12'h054;
  localparam bit [11:0]   CRC_ERRORS        = 12'h100;
  localparam bit [11:0]   NAKS_SENT         = 12'h10C;
  localparam bit [11:0]   RETRAINS          = 12'h11C;
  localparam bit [11:0]   LINK_DOWNS        = 12'h120;
  localparam bit [11:0]   LANE_ERRORS       = 12'h400;
  localparam bit [11:0]   BURST_THRESHOLD   = 12'h044;
  localparam bit [11:0]   CRC_BURSTS        = 12'h124;
  localparam bit [31:0]   BURST_DEFAULT     = 32'd16;
  localparam int unsigned BURST_WIDTH       = 8;
  localparam bit [31:0]   IRQ_LINK_UP       = 32'h0000_0001;
  localparam bit [31:0]   IRQ_LINK_DOWN     = 32'h0000_0002;
  localparam bit [31:0]   IRQ_RETRAIN       = 32'h0000_0004;
  localparam bit [31:0]   IRQ_CRC_ERROR     = 32'h0000_0010;
  localparam bit [31:0]   IRQ_CRC_BURST     = 32'h0000_0040;
  localparam bit [3:0]    STATE_ACTIVE      = 4'd6;

  static function string die_name(int unsigned d);
    return d == 0 ? "A" : "B";
  endfunction

  // ---------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------
  static task expect_reg(snz_tb_env env, int unsigned d, bit [11:0] addr, string reg_name,
                         bit [31:0] expected, string label);
    bit [31:0] value;
    env.read_reg(d, addr, value);
    snz_tb_log::check(value == expected, $sformatf("%s: die %s %s reads %08x, expected %08x", label, die_name(d),
                                                   reg_name, value, expected));
  endtask

  // Interrupt causes that must be set and that must be clear
  static task expect_causes(snz_tb_env env, int unsigned d, bit [31:0] set, bit [31:0] clear, string label);
    bit [31:0] value;
    env.read_reg(d, IRQ_STATUS, value);
    snz_tb_log::check((value & set) == set && (value & clear) == 0,
                      $sformatf("%s: die %s IRQ_STATUS reads %08x, expected %08x set and %08x clear", label,
                                die_name(d), value, set, clear));
  endtask

  static task expect_active(snz_tb_env env, int unsigned d, string label);
    bit [31:0] value;
    env.read_reg(d, LINK_STATUS, value);
    snz_tb_log::check(value[3:0] == STATE_ACTIVE && value[5:4] == 2'b11,
                      $sformatf("%s: die %s LINK_STATUS reads %08x, expected ACTIVE", label, die_name(d), value));
  endtask

  // Link counters of both dies, taken as a base for later checks
  static task read_counts(snz_tb_env env, output bit [31:0] retrains [2], output bit [31:0] downs [2],
                          output bit [31:0] bursts [2]);
    for (int d = 0; d < 2; d++) begin
      env.read_reg(d, RETRAINS, retrains[d]);
      env.read_reg(d, LINK_DOWNS, downs[d]);
      env.read_reg(d, CRC_BURSTS, bursts[d]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bursts of flits with a bad CRC
  // ---------------------------------------------------------------------------
  // First clock of a flit on the lanes of direction d at least lead clocks
  // from now, from the beat phase that the lane monitor found
  static function longint flit_start(snz_tb_env env, int unsigned d, longint lead);
    longint start;
    start = snz_tb_cycle + lead;
    start += (env.cfg.beats - (start - env.lmon[d].phase) % env.cfg.beats) % env.cfg.beats;
    return start;
  endfunction

  // Bit 0 of the first word on the first used lane inverted in count flits
  // from the flit that starts in clock start, every flit cycle. The flips
  // are scheduled in the PHY, so the lane monitor does not count them.
  static function void schedule_burst(snz_tb_env env, int unsigned d, longint start, int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      int slot;
      slot = -1;
      for (int unsigned i = 0; i < env.pif[d].flip_count; i++) begin
        if (env.pif[d].flip_cycle[i] + 600 < snz_tb_cycle) begin
          slot = i;
          break;
        end
      end
      if (slot < 0) begin
        slot = env.pif[d].flip_count;
        env.pif[d].flip_count++;
      end
      env.pif[d].flip_cycle[slot] = start + longint'(k) * env.cfg.beats;
      env.pif[d].flip_lane[slot]  = env.lmon[d].used[0];
    end
  endfunction

  // Bursts of bad flits separated by one good flit each, on an idle link in
  // data mode. Returns after the last corrupted flit has arrived, and checks
  // that every flit in the bursts was an idle flit and was corrupted.
  static task idle_bursts(snz_tb_env env, int unsigned d, int unsigned counts [$], string label);
    longint      start;
    longint      next;
    longint      last;
    longint      idles0;
    longint      data0;
    int unsigned flips0;
    int unsigned total;
    snz_tb_log::check(env.lmon[d].in_data && env.lmon[d].locked,
                      $sformatf("%s %s: not in data mode before the burst", label, env.lmon[d].name));
    idles0 = env.lmon[d].idles;
    data0  = env.lmon[d].data_new + env.lmon[d].replays;
    flips0 = env.pif[d].flips_applied;
    start  = flit_start(env, d, 8);
    next   = start;
    total  = 0;
    foreach (counts[i]) begin
      schedule_burst(env, d, next, counts[i]);
      total += counts[i];
      next  += longint'(counts[i] + 1) * env.cfg.beats;
    end
    last = next - 2 * env.cfg.beats;
    snz_tb_log::info($sformatf("%s %s: bursts %p of bad flits from clock %0d", label, env.lmon[d].name, counts, start));
    while (snz_tb_cycle < last + env.phy_delay + 8) env.clocks(1);
    snz_tb_log::check(env.pif[d].flips_applied - flips0 == total,
                      $sformatf("%s %s: %0d of %0d flits corrupted", label, env.lmon[d].name,
                                env.pif[d].flips_applied - flips0, total));
    snz_tb_log::check(env.lmon[d].data_new + env.lmon[d].replays == data0
                      && env.lmon[d].idles - idles0 >= total + counts.size() - 1,
                      $sformatf("%s %s: %0d idle and %0d data flits sent over the bursts", label, env.lmon[d].name,
                                env.lmon[d].idles - idles0, env.lmon[d].data_new + env.lmon[d].replays - data0));
  endtask

  // No retrain and no link down for count clocks
  static task watch_steady(snz_tb_env env, longint count, string label);
    longint breaks0 [2];
    for (int d = 0; d < 2; d++) breaks0[d] = env.lmon[d].data_breaks;
    repeat (count / 16) begin
      env.clocks(16);
      env.model.last_progress = snz_tb_cycle;
    end
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks0[d] && env.lmon[d].in_data,
                        $sformatf("%s %s: %0d break(s) in data", label, env.lmon[d].name,
                                  env.lmon[d].data_breaks - breaks0[d]));
      snz_tb_log::check(env.down_events[d] == 0, $sformatf("%s: die %s went down", label, die_name(d)));
    end
  endtask

  // One retrain seen on the lanes of both directions, back in data mode
  static task wait_retrain(snz_tb_env env, longint breaks0 [2], longint timeout, string label);
    longint start_cycle;
    bit     done;
    start_cycle = snz_tb_cycle;
    done        = 1'b0;
    while (!done && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(16);
      env.model.last_progress = snz_tb_cycle;
      done = env.lmon[0].data_breaks > breaks0[0] && env.lmon[1].data_breaks > breaks0[1]
             && env.lmon[0].in_data && env.lmon[1].in_data;
    end
    snz_tb_log::check(done, $sformatf("%s: no retrain within %0d clocks (breaks %0d and %0d)", label, timeout,
                                      env.lmon[0].data_breaks - breaks0[0], env.lmon[1].data_breaks - breaks0[1]));
    env.clocks(200);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks0[d] + 1,
                        $sformatf("%s %s: %0d break(s) in data, expected one retrain", label, env.lmon[d].name,
                                  env.lmon[d].data_breaks - breaks0[d]));
    end
  endtask

  // Packets on every stream with the scoreboard, then the final checks
  static task traffic_and_finish(snz_tb_env env, string label);
    longint breaks0 [2];
    for (int d = 0; d < 2; d++) breaks0[d] = env.lmon[d].data_breaks;
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(env.cfg.is_small ? 100 : 200);
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks0[d],
                        $sformatf("%s %s: %0d retrain(s) under traffic", label, env.lmon[d].name,
                                  env.lmon[d].data_breaks - breaks0[d]));
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Bursts below, across and at the threshold
  // ---------------------------------------------------------------------------
  // Die r receives the bursts from die t
  static task burst_case(snz_tb_env env, int unsigned t, int unsigned counts [$], bit expect_retrain,
                         string label);
    int unsigned r;
    longint      breaks0 [2];
    bit [31:0]   retrains0 [2];
    bit [31:0]   downs0 [2];
    bit [31:0]   bursts0 [2];
    bit [31:0]   crc0;
    bit [31:0]   naks0;
    int unsigned total;
    r = 1 - t;
    total = 0;
    foreach (counts[i]) total += counts[i];
    read_counts(env, retrains0, downs0, bursts0);
    env.read_reg(r, CRC_ERRORS, crc0);
    env.read_reg(r, NAKS_SENT, naks0);
    for (int d = 0; d < 2; d++) breaks0[d] = env.lmon[d].data_breaks;
    idle_bursts(env, t, counts, label);
    if (expect_retrain) begin
      wait_retrain(env, breaks0, 40000, label);
    end else begin
      watch_steady(env, 4000, label);
    end
    for (int d = 0; d < 2; d++) begin
      expect_active(env, d, label);
      expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d] + 32'(expect_retrain), label);
      expect_reg(env, d, LINK_DOWNS, "LINK_DOWNS", downs0[d], label);
      expect_reg(env, d, CRC_BURSTS, "CRC_BURSTS", bursts0[d] + 32'(expect_retrain && d == r), label);
    end
    if (!expect_retrain) begin
      expect_reg(env, r, CRC_ERRORS, "CRC_ERRORS", crc0 + total, label);
      expect_reg(env, r, NAKS_SENT, "NAKS_SENT", naks0 + counts.size(), label);
    end
  endtask

  // Threshold of the direction from die t: the default A->B, a written one
  // B->A
  static task set_threshold(snz_tb_env env, int unsigned t, output bit [31:0] threshold, input string label);
    int unsigned r;
    r = 1 - t;
    threshold = BURST_DEFAULT;
    expect_reg(env, r, BURST_THRESHOLD, "BURST_THRESHOLD", BURST_DEFAULT, {label, ", reset value"});
    if (t == 1) begin
      threshold = env.rng.range(3, 40);
      env.write_reg(r, BURST_THRESHOLD, threshold);
      expect_reg(env, r, BURST_THRESHOLD, "BURST_THRESHOLD", threshold, {label, ", after a write"});
    end
  endtask

  // A burst one short of the threshold each way: no retrain
  static task health_burst_short(snz_tb_env env);
    bit [31:0] threshold;
    env.bring_up();
    for (int t = 0; t < 2; t++) begin
      string label;
      label = $sformatf("health_burst_short %s->%s", die_name(t), die_name(1 - t));
      set_threshold(env, t, threshold, label);
      burst_case(env, t, '{threshold - 1}, 1'b0, $sformatf("%s, %0d bad flits", label, threshold - 1));
      expect_causes(env, 1 - t, IRQ_CRC_ERROR, IRQ_CRC_BURST | IRQ_RETRAIN, label);
    end
    traffic_and_finish(env, "health_burst_short");
  endtask

  // Two bursts each one short of the threshold with one good flit between
  // them: the good flit clears the count, so no retrain
  static task health_burst_good_flit(snz_tb_env env);
    bit [31:0] threshold;
    env.bring_up();
    for (int t = 0; t < 2; t++) begin
      string label;
      label = $sformatf("health_burst_good_flit %s->%s", die_name(t), die_name(1 - t));
      set_threshold(env, t, threshold, label);
      burst_case(env, t, '{threshold - 1, threshold - 1}, 1'b0,
                 $sformatf("%s, %0d bad flits, one good flit, %0d bad flits", label, threshold - 1, threshold - 1));
      expect_causes(env, 1 - t, IRQ_CRC_ERROR, IRQ_CRC_BURST | IRQ_RETRAIN, label);
    end
    traffic_and_finish(env, "health_burst_good_flit");
  endtask

  // A burst exactly at the threshold each way: one retrain, counted as a
  // threshold event at the receiver
  static task health_burst_boundary(snz_tb_env env);
    bit [31:0] threshold;
    bit [67:0] none [2];
    for (int d = 0; d < 2; d++) none[d] = '0;
    env.bring_up();
    for (int t = 0; t < 2; t++) begin
      string label;
      int unsigned r;
      r     = 1 - t;
      label = $sformatf("health_burst_boundary %s->%s", die_name(t), die_name(r));
      set_threshold(env, t, threshold, label);
      burst_case(env, t, '{threshold}, 1'b1, $sformatf("%s, %0d bad flits", label, threshold));
      expect_causes(env, r, IRQ_CRC_BURST | IRQ_RETRAIN | IRQ_CRC_ERROR, IRQ_LINK_DOWN, label);
      expect_causes(env, t, IRQ_RETRAIN, IRQ_CRC_BURST | IRQ_LINK_DOWN, label);
      for (int d = 0; d < 2; d++) snz_tb_tests::expect_map(env, d, none[d], label);
      snz_tb_tests::expect_map_regs(env, none, label);
      env.write_reg(r, IRQ_STATUS, IRQ_CRC_BURST);
      expect_causes(env, r, 32'h0, IRQ_CRC_BURST, {label, ", after W1C"});
    end
    traffic_and_finish(env, "health_burst_boundary");
  endtask

  // ---------------------------------------------------------------------------
  // Failing lanes on an idle link
  // ---------------------------------------------------------------------------
  // One used lane of direction t stuck at 1, so every idle flit fails its
  // CRC. The receiver retrains, the PRBS step finds the lane and a spare
  // takes over.
  static task health_idle_stuck_lane(snz_tb_env env);
    int unsigned t;
    int unsigned r;
    int unsigned lane;
    bit [67:0]   failing [2];
    longint      breaks0 [2];
    bit [31:0]   retrains0 [2];
    bit [31:0]   downs0 [2];
    bit [31:0]   bursts0 [2];
    string       label;
    env.bring_up();
    t    = env.rng.range(0, 1);
    r    = 1 - t;
    lane = env.lmon[t].used[env.rng.range(0, env.cfg.data_lanes - 1)];
    for (int d = 0; d < 2; d++) failing[d] = '0;
    failing[t][lane] = 1'b1;
    label = $sformatf("health_idle_stuck_lane lane %0d %s->%s", lane, die_name(t), die_name(r));
    for (int d = 0; d < 2; d++) env.write_reg(d, IRQ_ENABLE, IRQ_CRC_BURST);
    env.clocks(2000);
    read_counts(env, retrains0, downs0, bursts0);
    for (int d = 0; d < 2; d++) begin
      breaks0[d] = env.lmon[d].data_breaks;
      snz_tb_log::check(env.dif[d].irq === 1'b0, $sformatf("%s: die %s o_irq high before the fault", label,
                                                           die_name(d)));
    end

    env.pif[t].stuck[lane]       = 1'b1;
    env.pif[t].stuck_value[lane] = 1'b1;
    snz_tb_log::info($sformatf("%s: stuck at 1 on an idle link", label));
    wait_retrain(env, breaks0, 60000, label);
    for (int d = 0; d < 2; d++) snz_tb_tests::expect_map(env, d, failing[d], label);
    snz_tb_tests::expect_map_regs(env, failing, label);
    for (int d = 0; d < 2; d++) begin
      expect_active(env, d, label);
      expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d] + 1, label);
      expect_reg(env, d, LINK_DOWNS, "LINK_DOWNS", downs0[d], label);
      expect_reg(env, d, CRC_BURSTS, "CRC_BURSTS", bursts0[d] + 32'(d == r), label);
      snz_tb_log::check(env.dif[d].irq === 1'(d == r), $sformatf("%s: die %s o_irq %b with the burst cause enabled",
                                                                 label, die_name(d), env.dif[d].irq));
    end
    expect_causes(env, r, IRQ_CRC_BURST | IRQ_RETRAIN | IRQ_CRC_ERROR, IRQ_LINK_DOWN, label);
    expect_causes(env, t, IRQ_RETRAIN, IRQ_CRC_BURST | IRQ_LINK_DOWN, label);
    env.write_reg(r, IRQ_STATUS, IRQ_CRC_BURST);
    env.clocks(4);
    snz_tb_log::check(env.dif[r].irq === 1'b0, $sformatf("%s: die %s o_irq high after W1C of the burst cause", label,
                                                         die_name(r)));

    // Spare in use, no further retrain
    watch_steady(env, 4000, label);
    traffic_and_finish(env, label);
    for (int d = 0; d < 2; d++) snz_tb_tests::expect_map(env, d, failing[d], {label, " after traffic"});
  endtask

  // Every lane of direction t stuck at 1: the retrain finds more failing
  // lanes than spares and takes the link down. Training is retried until
  // the lanes recover.
  static task health_idle_all_lanes(snz_tb_env env);
    int unsigned t;
    int unsigned r;
    bit [67:0]   none [2];
    bit [31:0]   retrains0 [2];
    bit [31:0]   downs0 [2];
    bit [31:0]   bursts0 [2];
    bit [31:0]   value;
    bit          down;
    bit          up;
    string       label;
    env.link_down_ok = 1'b1;
    env.bring_up();
    t     = env.rng.range(0, 1);
    r     = 1 - t;
    label = $sformatf("health_idle_all_lanes %s->%s", die_name(t), die_name(r));
    for (int d = 0; d < 2; d++) none[d] = '0;
    for (int d = 0; d < 2; d++) env.write_reg(d, IRQ_ENABLE, IRQ_CRC_BURST | IRQ_LINK_DOWN);
    env.clocks(2000);
    read_counts(env, retrains0, downs0, bursts0);

    env.pif[t].stuck       = '1;
    env.pif[t].stuck_value = '1;
    snz_tb_log::info($sformatf("%s: every lane stuck at 1 on an idle link", label));
    snz_tb_tests::wait_down(env, 60000, down);
    snz_tb_log::check(down, $sformatf("%s: link not down within 60000 clocks", label));
    env.clocks(300);
    snz_tb_tests::watch_down(env, 20000, label, 1'b0);
    for (int d = 0; d < 2; d++) begin
      env.read_reg(d, LINK_STATUS, value);
      snz_tb_log::check(value[5:4] == 2'b00, $sformatf("%s: die %s LINK_STATUS %08x with every lane failing", label,
                                                        die_name(d), value));
      env.read_reg(d, LINK_DOWNS, value);
      snz_tb_log::check(value > downs0[d], $sformatf("%s: die %s LINK_DOWNS %0d, was %0d", label, die_name(d), value,
                                                     downs0[d]));
      expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d] + 1, label);
      expect_reg(env, d, CRC_BURSTS, "CRC_BURSTS", bursts0[d] + 32'(d == r), label);
      expect_causes(env, d, IRQ_LINK_DOWN | IRQ_RETRAIN, 32'h0, label);
      snz_tb_log::check(env.dif[d].irq === 1'b1, $sformatf("%s: die %s o_irq low with link_down enabled", label,
                                                           die_name(d)));
    end
    expect_causes(env, r, IRQ_CRC_BURST, 32'h0, label);
    expect_causes(env, t, 32'h0, IRQ_CRC_BURST, label);

    // Lanes recover
    env.pif[t].stuck       = '0;
    env.pif[t].stuck_value = '0;
    env.wait_relink(300000, up);
    for (int d = 0; d < 2; d++) snz_tb_tests::expect_map(env, d, none[d], {label, " after the lanes recovered"});
    snz_tb_tests::expect_map_regs(env, none, {label, " after the lanes recovered"});
    env.check_pool_refill(label, 20000);
    traffic_and_finish(env, label);
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "health_idle_stuck_lane": health_idle_stuck_lane(env);
      "health_idle_all_lanes":  health_idle_all_lanes(env);
      "health_burst_short":     health_burst_short(env);
      "health_burst_good_flit": health_burst_good_flit(env);
      "health_burst_boundary":  health_burst_boundary(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
