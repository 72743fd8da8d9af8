// =============================================================================
// snz_tb_review_tests.svh
// Top-level tests of the design review cases
// =============================================================================

typedef class snz_tb_tests;

class snz_tb_review_tests;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam bit [11:0] LINK_CTRL     = 12'h010;
  localparam bit [11:0] PORT_CTRL     = 12'h020;
  localparam bit [11:0] BAD_THRESHOLD = 12'h044;
  localparam bit [11:0] CRC_ERRORS    = 12'h100;
  localparam bit [11:0] NAKS_SENT     = 12'h10C;
  localparam bit [11:0] RETRAINS      = 12'h11C;
  localparam bit [11:0] LINK_DOWNS    = 12'h120;
  localparam bit [11:0] BAD_FLIT_RUNS = 12'h124;

  static function string die_name(int unsigned d);
    return d == 0 ? "A" : "B";
  endfunction

  // Clocks with the watchdog told that the wait is intended
  static task idle_clocks(snz_tb_env env, longint count);
    repeat (count / 16) begin
      env.clocks(16);
      env.model.last_progress = snz_tb_cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Quarantine clear with slots still queued
  // ---------------------------------------------------------------------------
  // The far egress of stream p withholds every grant, so the far pool fills
  // and the last packets of the stream wait in the ingress queue. A parity
  // error on CXSVALIDCHK, with no packet open, quarantines the port. The
  // pool is released at a seed-chosen time around the clear, so that takes
  // run before, across or after it. Every packet queued before the error
  // must still arrive once and in order.
  static task review_quarantine_queued(snz_tb_env env);
    int unsigned      d;
    int unsigned      f;
    int unsigned      p;
    int unsigned      packets;
    int unsigned      release_delay;
    longint           queued;
    longint           consumed0;
    longint           start_cycle;
    longint           ing_base [5];
    longint           egr_base [2];
    longint           ing_delta [5];
    longint           egr_delta [2];
    int unsigned      ing_state;
    int unsigned      egr_state;
    bit               ing_q;
    bit               egr_q;
    snz_tb_cxs_driver drv;
    string            label;
    d   = env.cfg.seed % 2;
    f   = 1 - d;
    p   = env.rng.range(0, env.cfg.ports - 1);
    drv = env.drv[d][p];
    label = $sformatf("review_quarantine_queued die %s ingress %0d", die_name(d), p);
    env.bring_up();

    // Other streams carry mixed traffic, stream p 64-byte packets in
    // groups of one, so no group is open when the queue stops
    env.traffic(4, 512, 2, 10, 8);
    for (int k = 0; k < 2; k++) begin
      for (int q = 0; q < env.cfg.ports; q++) begin
        if (q != p) env.drv[k][q].pkt_limit += 100;
      end
    end
    drv.len_min        = 64;
    drv.len_max        = 64;
    drv.group_pkts_max = 1;
    drv.gap_pct        = 0;

    // Far pool full, a few packets left in the ingress queue. The far
    // egress still holds the credits it granted before, so packets are
    // added two at a time until slots stay queued.
    env.rsp[f][p].grant_pct = 0;
    consumed0     = env.lmon[d].consumed[p];
    packets       = env.cfg.pool_slots / 4 - 16;
    drv.pkt_limit = drv.generated + packets;
    queued        = 0;
    for (int step = 0; step < 100 && queued < 8; step++) begin
      if (step != 0) begin
        drv.pkt_limit += 2;
        packets       += 2;
      end
      start_cycle = snz_tb_cycle;
      while (drv.has_work() && snz_tb_cycle - start_cycle < 20000) begin
        env.clocks(16);
        env.model.last_progress = snz_tb_cycle;
      end
      idle_clocks(env, 320);
      queued = 4 * longint'(packets) - (env.lmon[d].consumed[p] - consumed0);
    end
    snz_tb_log::check(!drv.has_work(), $sformatf("%s: %0d packets not all taken by the ingress", label, packets));
    idle_clocks(env, 1000);
    queued = 4 * longint'(packets) - (env.lmon[d].consumed[p] - consumed0);
    $display("MEASURE %s: %0d slots queued at the ingress with the far pool full", label, queued);
    snz_tb_log::check(queued >= 8 && queued <= 80,
                      $sformatf("%s: %0d slots queued at the error, expected 8 to 80", label, queued));
    snz_tb_port_tests::read_counts(env, d, p, ing_base, egr_base);

    // Parity error on CXSVALIDCHK with no flit: quarantine, and the
    // upstream leaves RUN on CXSDEACTHINT
    env.imon[d][p].parity_action = 1'b1;
    drv.flip_validchk = 1'b1;
    start_cycle = snz_tb_cycle;
    while (!env.ing_vif[d][p].deacthint && snz_tb_cycle - start_cycle < 64) env.clocks(1);
    snz_tb_log::check(env.ing_vif[d][p].deacthint === 1'b1,
                      $sformatf("%s: no CXSDEACTHINT within 64 clocks of the error", label));
    snz_tb_port_tests::wait_ingress_stop(env, d, p, 2000, label);
    env.model.last_progress = snz_tb_cycle;
    snz_tb_port_tests::port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
    snz_tb_log::check(ing_state == 0 && ing_q,
                      $sformatf("%s: PORT_STATUS ingress state %0d quarantined %0d after the error", label,
                                ing_state, ing_q));

    // Egress of the port to STOP, then the clear, with the far pool
    // released release_delay clocks after the clear write starts
    env.write_reg(d, PORT_CTRL, 32'h1 << p);
    snz_tb_port_tests::wait_egress_state(env, d, p, 1'b0, 5000, label);
    env.model.last_progress = snz_tb_cycle;
    release_delay = env.rng.range(0, 300);
    snz_tb_log::info($sformatf("%s: %0d slots queued, far pool released %0d clocks into the clear", label, queued,
                               release_delay));
    fork
      env.write_reg(d, PORT_CTRL, (32'h1 << p) | (32'h10 << p));
      begin
        env.clocks(release_delay);
        env.rsp[f][p].grant_pct = 100;
      end
    join
    start_cycle = snz_tb_cycle;
    while (env.ing_vif[d][p].deacthint && snz_tb_cycle - start_cycle < 200) env.clocks(1);
    snz_tb_log::check(!env.ing_vif[d][p].deacthint, $sformatf("%s: CXSDEACTHINT still high after the clear", label));
    snz_tb_port_tests::port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
    snz_tb_log::check(!ing_q && !egr_q, $sformatf("%s: quarantined %0d and %0d after the clear", label, ing_q, egr_q));
    env.write_reg(d, PORT_CTRL, 32'h0);
    snz_tb_port_tests::wait_egress_state(env, d, p, 1'b1, 5000, {label, " after the clear"});
    env.imon[d][p].parity_action = 1'b0;

    // Queued packets first, then new traffic both ways on the port
    drv.pkt_limit = drv.generated + 40;
    env.drv[f][p].pkt_limit = env.drv[f][p].generated + 40;
    env.drain(300000);
    ing_delta = '{0, 0, 1, 0, 0};
    egr_delta = '{0, 0};
    snz_tb_port_tests::expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Retrain with one die leaving RETRAIN a sideband message later
  // ---------------------------------------------------------------------------
  // The sideband of one direction takes 60 clocks and the other the default,
  // so the two dies leave RETRAIN apart. BAD_FLIT_THRESHOLD is 2 on both
  // dies, so any marker of the later die counted as a bad flit by the
  // earlier one starts a second retrain. The seed picks the slow direction
  // and the die that asks for the retrain.
  static task review_retrain_sideband(snz_tb_env env);
    int unsigned asker;
    int unsigned slow;
    longint      breaks0 [2];
    bit [31:0]   retrains0 [2];
    bit [31:0]   downs0 [2];
    bit [31:0]   runs0 [2];
    bit [31:0]   crc0 [2];
    bit [31:0]   naks0 [2];
    longint      left [2];
    longint      returned [2];
    string       label;
    bit [67:0]   none;
    none  = '0;
    asker = env.cfg.seed % 2;
    slow  = (env.cfg.seed / 2) % 2;
    label = $sformatf("review_retrain_sideband asked by die %s, sideband %s->%s 60 clocks", die_name(asker),
                      die_name(slow), die_name(1 - slow));
    env.pif[slow].sb_delay = 60;
    env.bring_up();
    for (int d = 0; d < 2; d++) env.write_reg(d, BAD_THRESHOLD, 2);
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(64'd1_000_000_000);
    idle_clocks(env, 2000);

    snz_tb_health_tests::read_counts(env, retrains0, downs0, runs0);
    for (int d = 0; d < 2; d++) begin
      env.read_reg(d, CRC_ERRORS, crc0[d]);
      env.read_reg(d, NAKS_SENT, naks0[d]);
      breaks0[d] = env.lmon[d].data_breaks;
    end
    snz_tb_log::info($sformatf("%s: retrain requested", label));
    for (int d = 0; d < 2; d++) begin
      left[d]     = -1;
      returned[d] = -1;
    end
    fork
      env.write_reg(asker, LINK_CTRL, 32'h0000_0003);
      begin
        longint start_cycle;
        start_cycle = snz_tb_cycle;
        while ((returned[0] < 0 || returned[1] < 0) && snz_tb_cycle - start_cycle < 40000) begin
          env.clocks(1);
          for (int d = 0; d < 2; d++) begin
            if (left[d] < 0 && env.lmon[d].data_breaks != breaks0[d]) left[d] = snz_tb_cycle;
            if (left[d] >= 0 && returned[d] < 0 && env.lmon[d].in_data) returned[d] = snz_tb_cycle;
          end
        end
      end
    join
    for (int d = 0; d < 2; d++) begin
      $display("MEASURE %s: %s left data in clock %0d and returned in clock %0d", label, env.lmon[d].name, left[d],
               returned[d]);
    end
    snz_tb_health_tests::wait_retrain(env, breaks0, 40000, label);

    // No second retrain from markers after the return
    idle_clocks(env, 4000);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks0[d] + 1,
                        $sformatf("%s %s: %0d break(s) in data, expected one retrain", label, env.lmon[d].name,
                                  env.lmon[d].data_breaks - breaks0[d]));
      snz_tb_health_tests::expect_active(env, d, label);
      snz_tb_health_tests::expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d] + 1, label);
      snz_tb_health_tests::expect_reg(env, d, LINK_DOWNS, "LINK_DOWNS", downs0[d], label);
      snz_tb_health_tests::expect_reg(env, d, BAD_FLIT_RUNS, "BAD_FLIT_RUNS", runs0[d], label);
      snz_tb_health_tests::expect_reg(env, d, CRC_ERRORS, "CRC_ERRORS", crc0[d], label);
      snz_tb_health_tests::expect_reg(env, d, NAKS_SENT, "NAKS_SENT", naks0[d], label);
      snz_tb_tests::expect_map(env, d, none, label);
    end
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // One direction dead under traffic
  // ---------------------------------------------------------------------------
  // Every lane of direction t stuck at 1 under traffic. Either the bad-flit
  // run at the receiver or the replays without progress at the transmitter
  // starts the retrain. The lanes recover as soon as the retrain shows on
  // the lanes, so training keeps every lane and no packet is lost.
  static task review_dead_direction(snz_tb_env env);
    int unsigned t;
    int unsigned r;
    longint      breaks0 [2];
    bit [31:0]   retrains0 [2];
    bit [31:0]   downs0 [2];
    bit [31:0]   runs0 [2];
    bit [31:0]   runs [2];
    longint      dead_at;
    bit          seen;
    string       label;
    bit [67:0]   none;
    bit [67:0]   no_maps [2];
    none  = '0;
    for (int d = 0; d < 2; d++) no_maps[d] = '0;
    t     = env.cfg.seed % 2;
    r     = 1 - t;
    label = $sformatf("review_dead_direction %s->%s", die_name(t), die_name(r));
    env.bring_up();
    snz_tb_health_tests::read_counts(env, retrains0, downs0, runs0);
    for (int d = 0; d < 2; d++) breaks0[d] = env.lmon[d].data_breaks;
    env.traffic(4, 512, 2, 0, 0);
    env.add_packets(64'd1_000_000_000);
    idle_clocks(env, 2000 + env.rng.range(0, 500));

    env.pif[t].stuck       = '1;
    env.pif[t].stuck_value = '1;
    dead_at = snz_tb_cycle;
    snz_tb_log::info($sformatf("%s: every lane stuck at 1 under traffic", label));
    seen = 1'b0;
    while (!seen && snz_tb_cycle - dead_at < 20000) begin
      env.clocks(1);
      env.model.last_progress = snz_tb_cycle;
      seen = env.lmon[0].data_breaks != breaks0[0] || env.lmon[1].data_breaks != breaks0[1];
    end
    snz_tb_log::check(seen, $sformatf("%s: no retrain within 20000 clocks of the fault", label));
    $display("MEASURE %s: retrain on the lanes %0d clocks after the direction failed", label,
             snz_tb_cycle - dead_at);
    env.pif[t].stuck       = '0;
    env.pif[t].stuck_value = '0;
    snz_tb_health_tests::wait_retrain(env, breaks0, 40000, label);

    // Exactly one retrain, from either rule
    idle_clocks(env, 4000);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks0[d] + 1,
                        $sformatf("%s %s: %0d break(s) in data, expected one retrain", label, env.lmon[d].name,
                                  env.lmon[d].data_breaks - breaks0[d]));
      snz_tb_health_tests::expect_active(env, d, label);
      snz_tb_health_tests::expect_reg(env, d, RETRAINS, "RETRAINS", retrains0[d] + 1, label);
      snz_tb_health_tests::expect_reg(env, d, LINK_DOWNS, "LINK_DOWNS", downs0[d], label);
      env.read_reg(d, BAD_FLIT_RUNS, runs[d]);
      snz_tb_tests::expect_map(env, d, none, label);
    end
    $display("MEASURE %s: BAD_FLIT_RUNS rose by %0d at die %s", label, runs[r] - runs0[r], die_name(r));
    snz_tb_log::check(runs[t] == runs0[t] && runs[r] - runs0[r] <= 1,
                      $sformatf("%s: BAD_FLIT_RUNS rose by %0d at die %s and %0d at die %s, expected 0 and 0 or 1",
                                label, runs[t] - runs0[t], die_name(t), runs[r] - runs0[r], die_name(r)));
    snz_tb_tests::expect_map_regs(env, no_maps, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "review_quarantine_queued": review_quarantine_queued(env);
      "review_retrain_sideband":  review_retrain_sideband(env);
      "review_dead_direction":    review_dead_direction(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
