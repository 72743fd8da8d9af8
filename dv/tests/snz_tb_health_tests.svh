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
  localparam bit [11:0]   NAK_TIMEOUT       = 12'h034;
  localparam bit [11:0]   TRAIN_TIMEOUT     = 12'h040;
  localparam bit [11:0]   PRBS_FAIL         = 12'h080;
  localparam bit [11:0]   NAKS_SENT         = 12'h10C;
  localparam bit [11:0]   RETRAINS          = 12'h11C;
  localparam bit [11:0]   LINK_DOWNS        = 12'h120;
  localparam bit [11:0]   LANE_ERRORS       = 12'h400;
  localparam bit [11:0]   BAD_THRESHOLD     = 12'h044;
  localparam bit [11:0]   BAD_FLIT_RUNS     = 12'h124;
  localparam bit [31:0]   BAD_DEFAULT       = 32'd512;
  localparam bit [31:0]   IRQ_LINK_UP       = 32'h0000_0001;
  localparam bit [31:0]   IRQ_LINK_DOWN     = 32'h0000_0002;
  localparam bit [31:0]   IRQ_RETRAIN       = 32'h0000_0004;
  localparam bit [31:0]   IRQ_CRC_ERROR     = 32'h0000_0010;
  localparam bit [31:0]   IRQ_BAD_FLIT_RUN  = 32'h0000_0040;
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
                          output bit [31:0] runs [2]);
    for (int d = 0; d < 2; d++) begin
      env.read_reg(d, RETRAINS, retrains[d]);
      env.read_reg(d, LINK_DOWNS, downs[d]);
      env.read_reg(d, BAD_FLIT_RUNS, runs[d]);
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
        if (env.pif[d].flip_count >= 1024) begin
          snz_tb_log::fail($sformatf("%s: more than 1024 corrupted flits in flight", env.lmon[d].name));
          return;
        end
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
  // Die r receives the bursts from die t. Every bad flit is counted in
  // CRC_ERRORS of die r, and each burst enters discard state once, with a
  // NAK again after every nak_timeout clocks in it.
  static task burst_case(snz_tb_env env, int unsigned t, int unsigned counts [$], bit expect_retrain,
                         string label);
    int unsigned r;
    longint      breaks0 [2];
    bit [31:0]   retrains0 [2];
    bit [31:0]   downs0 [2];
    bit [31:0]   runs0 [2];
    bit [31:0]   crc0 [2];
    bit [31:0]   naks0;
    bit [31:0]   naks;
    bit [31:0]   nak_timeout;
    int unsigned total;
    int unsigned nak_max;
    r = 1 - t;
    total   = 0;
    nak_max = 0;
    env.read_reg(r, NAK_TIMEOUT, nak_timeout);
    foreach (counts[i]) begin
      total   += counts[i];
      nak_max += 2 + counts[i] * env.cfg.beats / nak_timeout;
    end
    read_counts(env, retrains0, downs0, runs0);
    for (int d = 0; d < 2; d++) env.read_reg(d, CRC_ERRORS, crc0[d]);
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
      expect_reg(env, d, BAD_FLIT_RUNS, "BAD_FLIT_RUNS", runs0[d] + 32'(expect_retrain && d == r), label);
      expect_reg(env, d, CRC_ERRORS, "CRC_ERRORS", crc0[d] + (d == r ? total : 0), label);
    end
    env.read_reg(r, NAKS_SENT, naks);
    snz_tb_log::check(naks - naks0 >= 1 && naks - naks0 <= nak_max,
                      $sformatf("%s: die %s sent %0d NAKs for %0d burst(s), expected 1 to %0d", label, die_name(r),
                                naks - naks0, counts.size(), nak_max));
  endtask

  // Threshold of the direction from die t: the default A->B, a written one
  // B->A
  static task set_threshold(snz_tb_env env, int unsigned t, output bit [31:0] threshold, input string label);
    int unsigned r;
    r = 1 - t;
    threshold = BAD_DEFAULT;
    expect_reg(env, r, BAD_THRESHOLD, "BAD_FLIT_THRESHOLD", BAD_DEFAULT, {label, ", reset value"});
    if (t == 1) begin
      threshold = env.rng.range(2, 40);
      env.write_reg(r, BAD_THRESHOLD, threshold);
      expect_reg(env, r, BAD_THRESHOLD, "BAD_FLIT_THRESHOLD", threshold, {label, ", after a write"});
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
      expect_causes(env, 1 - t, IRQ_CRC_ERROR, IRQ_BAD_FLIT_RUN | IRQ_RETRAIN, label);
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
      expect_causes(env, 1 - t, IRQ_CRC_ERROR, IRQ_BAD_FLIT_RUN | IRQ_RETRAIN, label);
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
      expect_causes(env, r, IRQ_BAD_FLIT_RUN | IRQ_RETRAIN | IRQ_CRC_ERROR, IRQ_LINK_DOWN, label);
      expect_causes(env, t, IRQ_RETRAIN, IRQ_BAD_FLIT_RUN | IRQ_LINK_DOWN, label);
      for (int d = 0; d < 2; d++) snz_tb_tests::expect_map(env, d, none[d], label);
      snz_tb_tests::expect_map_regs(env, none, label);
      env.write_reg(r, IRQ_STATUS, IRQ_BAD_FLIT_RUN);
      expect_causes(env, r, 32'h0, IRQ_BAD_FLIT_RUN, {label, ", after W1C"});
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
    bit [31:0]   runs0 [2];
    string       label;
    env.bring_up();
    t    = env.cfg.seed % 2;
    r    = 1 - t;
    lane = env.lmon[t].used[env.rng.range(0, env.cfg.data_lanes - 1)];
    for (int d = 0; d < 2; d++) failing[d] = '0;
    failing[t][lane] = 1'b1;
    label = $sformatf("health_idle_stuck_lane lane %0d %s->%s", lane, die_name(t), die_name(r));
    for (int d = 0; d < 2; d++) env.write_reg(d, IRQ_ENABLE, IRQ_BAD_FLIT_RUN);
    env.clocks(2000);
    read_counts(env, retrains0, downs0, runs0);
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
      expect_reg(env, d, BAD_FLIT_RUNS, "BAD_FLIT_RUNS", runs0[d] + 32'(d == r), label);
      snz_tb_log::check(env.dif[d].irq === 1'(d == r), $sformatf("%s: die %s o_irq %b with the burst cause enabled",
                                                                 label, die_name(d), env.dif[d].irq));
    end
    expect_causes(env, r, IRQ_BAD_FLIT_RUN | IRQ_RETRAIN | IRQ_CRC_ERROR, IRQ_LINK_DOWN, label);
    expect_causes(env, t, IRQ_RETRAIN, IRQ_BAD_FLIT_RUN | IRQ_LINK_DOWN, label);
    env.write_reg(r, IRQ_STATUS, IRQ_BAD_FLIT_RUN);
    env.clocks(4);
    snz_tb_log::check(env.dif[r].irq === 1'b0, $sformatf("%s: die %s o_irq high after W1C of the burst cause", label,
                                                         die_name(r)));

    // Spare in use, no further retrain
    watch_steady(env, 4000, label);
    traffic_and_finish(env, label);
    for (int d = 0; d < 2; d++) snz_tb_tests::expect_map(env, d, failing[d], {label, " after traffic"});
  endtask

  // A lane stuck at 0 that carries only payload slots in every beat (logical
  // lanes 4 to 11 in both builds) leaves idle flits intact, so the idle link
  // stays up with no CRC error. Traffic then fails on it, and the replays
  // without progress start the retrain that maps it out.
  static task health_idle_stuck_zero(snz_tb_env env);
    int unsigned t;
    int unsigned r;
    int unsigned lane;
    bit [67:0]   failing [2];
    longint      breaks0 [2];
    bit [31:0]   retrains0 [2];
    bit [31:0]   downs0 [2];
    bit [31:0]   runs0 [2];
    bit [31:0]   crc0;
    string       label;
    env.bring_up();
    t    = env.cfg.seed % 2;
    r    = 1 - t;
    lane = env.lmon[t].used[env.rng.range(4, 11)];
    for (int d = 0; d < 2; d++) failing[d] = '0;
    failing[t][lane] = 1'b1;
    label = $sformatf("health_idle_stuck_zero lane %0d %s->%s", lane, die_name(t), die_name(r));
    read_counts(env, retrains0, downs0, runs0);
    env.read_reg(r, CRC_ERRORS, crc0);
    env.pif[t].stuck[lane]       = 1'b1;
    env.pif[t].stuck_value[lane] = 1'b0;
    snz_tb_log::info($sformatf("%s: stuck at 0 on an idle link", label));
    watch_steady(env, 4 * BAD_DEFAULT * env.cfg.beats, {label, " on the idle link"});
    expect_reg(env, r, CRC_ERRORS, "CRC_ERRORS", crc0, {label, " on the idle link"});
    for (int d = 0; d < 2; d++) begin
      expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d], {label, " on the idle link"});
      expect_reg(env, d, BAD_FLIT_RUNS, "BAD_FLIT_RUNS", runs0[d], {label, " on the idle link"});
    end

    // Traffic: one retrain, nothing lost
    for (int d = 0; d < 2; d++) breaks0[d] = env.lmon[d].data_breaks;
    env.traffic(4, 512, 2, 0, 0);
    env.add_packets(env.cfg.is_small ? 100 : 200);
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks0[d] + 1,
                        $sformatf("%s %s: %0d retrain(s) under traffic, expected one", label, env.lmon[d].name,
                                  env.lmon[d].data_breaks - breaks0[d]));
      snz_tb_tests::expect_map(env, d, failing[d], label);
      expect_active(env, d, label);
      expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d] + 1, label);
      expect_reg(env, d, LINK_DOWNS, "LINK_DOWNS", downs0[d], label);
    end
    snz_tb_tests::expect_map_regs(env, failing, label);
    traffic_and_finish(env, label);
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
    bit [31:0]   runs0 [2];
    bit [31:0]   value;
    longint      prbs0 [2];
    bit          down;
    bit          up;
    string       label;
    env.link_down_ok = 1'b1;
    env.bring_up();
    t     = env.cfg.seed % 2;
    r     = 1 - t;
    label = $sformatf("health_idle_all_lanes %s->%s", die_name(t), die_name(r));
    for (int d = 0; d < 2; d++) none[d] = '0;
    for (int d = 0; d < 2; d++) env.write_reg(d, IRQ_ENABLE, IRQ_BAD_FLIT_RUN | IRQ_LINK_DOWN);
    env.clocks(2000);
    read_counts(env, retrains0, downs0, runs0);

    for (int d = 0; d < 2; d++) prbs0[d] = env.lmon[d].prbs_runs;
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
      snz_tb_log::check(value >= downs0[d] + 2,
                        $sformatf("%s: die %s LINK_DOWNS %0d, was %0d, training not retried", label, die_name(d),
                                  value, downs0[d]));
      snz_tb_log::check(env.lmon[d].prbs_runs - prbs0[d] >= 2,
                        $sformatf("%s %s: %0d PRBS step(s) while the lanes were stuck", label, env.lmon[d].name,
                                  env.lmon[d].prbs_runs - prbs0[d]));
      expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d] + 1, label);
      expect_reg(env, d, BAD_FLIT_RUNS, "BAD_FLIT_RUNS", runs0[d] + 32'(d == r), label);
      expect_causes(env, d, IRQ_LINK_DOWN | IRQ_RETRAIN, 32'h0, label);
      snz_tb_log::check(env.dif[d].irq === 1'b1, $sformatf("%s: die %s o_irq low with link_down enabled", label,
                                                           die_name(d)));
    end
    expect_causes(env, r, IRQ_BAD_FLIT_RUN, 32'h0, label);
    expect_causes(env, t, 32'h0, IRQ_BAD_FLIT_RUN, label);
    for (int d = 0; d < 2; d++) begin
      env.write_reg(d, IRQ_STATUS, IRQ_LINK_UP);
      expect_causes(env, d, 32'h0, IRQ_LINK_UP, {label, ", link_up cleared with the link down"});
    end

    // Lanes recover
    env.pif[t].stuck       = '0;
    env.pif[t].stuck_value = '0;
    env.wait_relink(300000, up);
    for (int d = 0; d < 2; d++) begin
      snz_tb_tests::expect_map(env, d, none[d], {label, " after the lanes recovered"});
      expect_causes(env, d, IRQ_LINK_UP, 32'h0, {label, " after the lanes recovered"});
      expect_active(env, d, {label, " after the lanes recovered"});
    end
    snz_tb_tests::expect_map_regs(env, none, {label, " after the lanes recovered"});

    // Credit initialization ran again: every far pool fills up
    env.traffic(4, 512, 2, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.check_pool_refill(label, 20000);
    env.clocks(2000);
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Lane error registers while the link is active
  // ---------------------------------------------------------------------------
  // LANE_ERRORS and PRBS_FAIL of one die against the bad-word count and
  // failing bit of every lane
  static task expect_lane_regs(snz_tb_env env, int unsigned d, int unsigned counts [68], bit [67:0] fails,
                               string label);
    bit [31:0] value;
    bit [95:0] wide;
    int unsigned wrong;
    wrong = 0;
    for (int n = 0; n < 17; n++) begin
      bit [31:0] expected;
      for (int k = 0; k < 4; k++) expected[8*k+:8] = 8'(counts[4*n+k] > 255 ? 255 : counts[4*n+k]);
      env.read_reg(d, 12'(LANE_ERRORS + 4 * n), value);
      if (value != expected) begin
        wrong++;
        snz_tb_log::fail($sformatf("%s: die %s LANE_ERRORS[%0d] reads %08x, expected %08x", label, die_name(d), n,
                                   value, expected));
      end
    end
    wide = 96'(fails);
    for (int n = 0; n < 3; n++) begin
      env.read_reg(d, 12'(PRBS_FAIL + 4 * n), value);
      if (value != wide[32*n+:32]) begin
        wrong++;
        snz_tb_log::fail($sformatf("%s: die %s PRBS_FAIL[%0d] reads %08x, expected %08x", label, die_name(d), n,
                                   value, wide[32*n+:32]));
      end
    end
    snz_tb_log::check(wrong == 0, $sformatf("%s: die %s lane error registers", label, die_name(d)));
  endtask

  // Three single-bit errors at word bit 0 on one lane of direction t in the
  // PRBS step of the first training, then random bit errors under traffic
  // and a lane stuck on an idle link with the bad-flit rule off. LANE_ERRORS
  // and PRBS_FAIL keep the result of the training while the link is ACTIVE.
  // The threshold written back starts the retrain, whose PRBS step clears
  // the counts and finds the stuck lane, which never locks.
  static task health_lane_errors_active(snz_tb_env env);
    int unsigned t;
    int unsigned r;
    int unsigned noisy;
    int unsigned lane;
    int unsigned counts [2][68];
    bit [67:0]   fails [2];
    bit [67:0]   failing [2];
    longint      start_cycle;
    longint      breaks0 [2];
    bit [31:0]   retrains0 [2];
    bit [31:0]   downs0 [2];
    bit [31:0]   runs0 [2];
    bit [31:0]   crc0;
    bit [31:0]   crc;
    string       label;
    t     = env.cfg.seed % 2;
    r     = 1 - t;
    noisy = env.rng.range(0, env.cfg.phys_lanes - 1);
    label = $sformatf("health_lane_errors_active %s->%s", die_name(t), die_name(r));
    for (int d = 0; d < 2; d++) begin
      fails[d]   = '0;
      failing[d] = '0;
      for (int l = 0; l < 68; l++) counts[d][l] = 0;
    end

    // Bad PRBS words in training. Each word arrives PHY delay clocks after
    // it is sent, well after the far checker has locked and well before the
    // PRBS step of 256 clocks ends.
    env.reset();
    start_cycle = snz_tb_cycle;
    while (!env.lmon[t].prbs_on && snz_tb_cycle - start_cycle < 50000) env.clocks(1);
    snz_tb_log::check(env.lmon[t].prbs_on, {label, ": no PRBS step within 50000 clocks"});
    for (int k = 0; k < 3; k++) begin
      env.pif[t].flip_cycle[env.pif[t].flip_count] = env.lmon[t].prbs_start + 60 + 20 * k;
      env.pif[t].flip_lane[env.pif[t].flip_count]  = noisy;
      env.pif[t].flip_count++;
    end
    counts[r][noisy] = 3;
    snz_tb_log::info($sformatf("%s: three PRBS words with bit 0 inverted on physical lane %0d", label, noisy));
    env.wait_link(300000);
    for (int d = 0; d < 2; d++) expect_lane_regs(env, d, counts[d], fails[d], {label, " after training"});

    // Bit errors under traffic
    for (int d = 0; d < 2; d++) breaks0[d] = env.lmon[d].data_breaks;
    env.phy_errors(10000);
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(64'd1_000_000_000);
    env.clocks(env.cfg.is_small ? 20000 : 8000);
    env.stop_traffic();
    env.drain(300000);
    env.phy_errors(0);
    env.clocks(2000);
    for (int d = 0; d < 2; d++) begin
      env.read_reg(d, CRC_ERRORS, crc);
      $display("MEASURE %s die %s: %0d random bit errors into this die, CRC_ERRORS %0d", label, die_name(d),
               env.pif[1-d].errors_injected, crc);
      snz_tb_log::check(env.pif[1-d].errors_injected >= 10 && crc != 0,
                        $sformatf("%s: die %s CRC_ERRORS %0d after %0d random bit errors", label, die_name(d), crc,
                                  env.pif[1-d].errors_injected));
      snz_tb_log::check(env.lmon[d].data_breaks == breaks0[d],
                        $sformatf("%s %s: %0d retrain(s) under random bit errors", label, env.lmon[d].name,
                                  env.lmon[d].data_breaks - breaks0[d]));
      expect_lane_regs(env, d, counts[d], fails[d], {label, " after random bit errors in ACTIVE"});
    end

    // Stuck lane with the rule off
    env.write_reg(r, BAD_THRESHOLD, 0);
    expect_reg(env, r, BAD_THRESHOLD, "BAD_FLIT_THRESHOLD", 0, label);
    read_counts(env, retrains0, downs0, runs0);
    env.read_reg(r, CRC_ERRORS, crc0);
    for (int d = 0; d < 2; d++) breaks0[d] = env.lmon[d].data_breaks;
    lane = env.lmon[t].used[env.rng.range(0, env.cfg.data_lanes - 1)];
    failing[t][lane] = 1'b1;
    env.pif[t].stuck[lane]       = 1'b1;
    env.pif[t].stuck_value[lane] = 1'b1;
    snz_tb_log::info($sformatf("%s: lane %0d stuck at 1 with BAD_FLIT_THRESHOLD 0", label, lane));
    watch_steady(env, 12 * BAD_DEFAULT * env.cfg.beats, {label, " with the rule off"});
    env.read_reg(r, CRC_ERRORS, crc);
    snz_tb_log::check(crc - crc0 >= 8 * BAD_DEFAULT,
                      $sformatf("%s: die %s counted %0d bad flits in %0d flit cycles of a stuck lane", label,
                                die_name(r), crc - crc0, 12 * BAD_DEFAULT));
    for (int d = 0; d < 2; d++) begin
      expect_active(env, d, {label, " with the rule off"});
      expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d], {label, " with the rule off"});
      expect_reg(env, d, BAD_FLIT_RUNS, "BAD_FLIT_RUNS", runs0[d], {label, " with the rule off"});
      expect_causes(env, d, 32'h0, IRQ_BAD_FLIT_RUN | IRQ_RETRAIN, {label, " with the rule off"});
      expect_lane_regs(env, d, counts[d], fails[d], {label, " with a lane stuck in ACTIVE"});
    end

    // Rule back on with the count past the threshold already
    env.write_reg(r, BAD_THRESHOLD, BAD_DEFAULT);
    wait_retrain(env, breaks0, 40000, {label, " after the threshold was written"});
    for (int d = 0; d < 2; d++) begin
      expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d] + 1, label);
      expect_reg(env, d, LINK_DOWNS, "LINK_DOWNS", downs0[d], label);
      expect_reg(env, d, BAD_FLIT_RUNS, "BAD_FLIT_RUNS", runs0[d] + 32'(d == r), label);
      snz_tb_tests::expect_map(env, d, failing[d], label);
    end
    snz_tb_tests::expect_map_regs(env, failing, label);
    counts[r][noisy] = 0;
    fails[r]         = failing[t];
    for (int d = 0; d < 2; d++) expect_lane_regs(env, d, counts[d], fails[d], {label, " after the retrain"});
    traffic_and_finish(env, label);
  endtask

  // ---------------------------------------------------------------------------
  // No good flit after training
  // ---------------------------------------------------------------------------
  // A lane of direction t stuck at 1 from the first flit, after the PRBS step
  // and alignment, so die r never counts a bad flit. The retrain comes from
  // the missing good flit, TRAIN_TIMEOUT clocks into ACTIVE.
  static task health_no_good_flit(snz_tb_env env);
    int unsigned t;
    int unsigned r;
    int unsigned lane;
    int unsigned timeout_clocks;
    bit [67:0]   failing [2];
    longint      first_flit;
    longint      breaks0 [2];
    longint      start_cycle;
    longint      waited;
    string       label;
    t     = env.cfg.seed % 2;
    r     = 1 - t;
    timeout_clocks = 6000;
    env.reset(1'b0);
    for (int d = 0; d < 2; d++) env.write_reg(d, TRAIN_TIMEOUT, timeout_clocks);
    for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;

    start_cycle = snz_tb_cycle;
    while (!env.lmon[t].in_data && snz_tb_cycle - start_cycle < 100000) env.clocks(1);
    snz_tb_log::check(env.lmon[t].in_data, "health_no_good_flit: no flit within 100000 clocks");
    first_flit = snz_tb_cycle;
    lane = env.lmon[t].used[env.rng.range(0, env.cfg.data_lanes - 1)];
    for (int d = 0; d < 2; d++) failing[d] = '0;
    failing[t][lane] = 1'b1;
    env.pif[t].stuck[lane]       = 1'b1;
    env.pif[t].stuck_value[lane] = 1'b1;
    label = $sformatf("health_no_good_flit lane %0d %s->%s", lane, die_name(t), die_name(r));
    snz_tb_log::info($sformatf("%s: stuck at 1 from the first flit", label));

    for (int d = 0; d < 2; d++) breaks0[d] = env.lmon[d].data_breaks;
    start_cycle = snz_tb_cycle;
    while (env.lmon[t].data_breaks == breaks0[t] && snz_tb_cycle - start_cycle < 3 * timeout_clocks) env.clocks(1);
    waited = snz_tb_cycle - first_flit;
    $display("MEASURE %s: retrain %0d clocks after the first flit, TRAIN_TIMEOUT %0d", label, waited, timeout_clocks);
    snz_tb_log::check(waited >= timeout_clocks - 64 && waited <= timeout_clocks + 3000,
                      $sformatf("%s: retrain %0d clocks after the first flit, expected TRAIN_TIMEOUT %0d to %0d", label,
                                waited, timeout_clocks - 64, timeout_clocks + 3000));
    wait_retrain(env, breaks0, 40000, label);
    env.wait_link(40000);
    for (int d = 0; d < 2; d++) begin
      expect_active(env, d, label);
      expect_reg(env, d, RETRAINS, "RETRAINS", 1, label);
      expect_reg(env, d, LINK_DOWNS, "LINK_DOWNS", 0, label);
      expect_reg(env, d, BAD_FLIT_RUNS, "BAD_FLIT_RUNS", 0, label);
      expect_reg(env, d, CRC_ERRORS, "CRC_ERRORS", 0, label);
      expect_causes(env, d, IRQ_LINK_UP | IRQ_RETRAIN, IRQ_LINK_DOWN | IRQ_BAD_FLIT_RUN | IRQ_CRC_ERROR, label);
      snz_tb_tests::expect_map(env, d, failing[d], label);
    end
    snz_tb_tests::expect_map_regs(env, failing, label);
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
      "health_idle_stuck_zero": health_idle_stuck_zero(env);
      "health_burst_short":     health_burst_short(env);
      "health_burst_good_flit": health_burst_good_flit(env);
      "health_burst_boundary":  health_burst_boundary(env);
      "health_lane_errors_active": health_lane_errors_active(env);
      "health_no_good_flit":    health_no_good_flit(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
