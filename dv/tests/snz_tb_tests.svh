// =============================================================================
// snz_tb_tests.svh
// Top-level tests, selected with +TEST=name
// =============================================================================

class snz_tb_tests;

  // ---------------------------------------------------------------------------
  // Link bring-up and single packets on an idle link
  // ---------------------------------------------------------------------------
  static task bringup(snz_tb_env env);
    int unsigned lengths [5] = '{4, 16, 64, 100, 512};
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].used.size() == env.cfg.data_lanes,
                        $sformatf("%s: %0d lanes in use", env.lmon[d].name, env.lmon[d].used.size()));
      foreach (env.lmon[d].used[i]) begin
        snz_tb_log::check(env.lmon[d].used[i] == i,
                          $sformatf("%s: logical lane %0d on physical lane %0d with no failing lane",
                                    env.lmon[d].name, i, env.lmon[d].used[i]));
      end
    end
    foreach (lengths[k]) begin
      env.traffic(lengths[k], lengths[k], 1, 0, 0);
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          env.drv[d][p].pkt_limit++;
          env.model.last_progress = snz_tb_cycle;
          env.drain(4000);
        end
      end
    end
    env.final_checks();
  endtask

  // The shortest test of the whole adapter, for the gate-level netlist: the
  // link comes up, then every stream of both dies carries three packets of
  // 4 to 512 bytes at once. The scoreboard checks every packet and the lane
  // monitors check every flit's CRC.
  static task gate_smoke(snz_tb_env env);
    env.bring_up();
    env.traffic(4, 512, 1, 0, 0);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) env.drv[d][p].pkt_limit = 3;
    end
    env.drain(20000);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(env.model.delivered[d][p] == 3,
                          $sformatf("gate_smoke %s: %0d packets delivered, expected 3",
                                    env.model.stream_name(d, p), env.model.delivered[d][p]));
      end
    end
    $display("MEASURE gate_smoke: finished at clock %0d", snz_tb_cycle);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Traffic mixes
  // ---------------------------------------------------------------------------
  static task saturate64(snz_tb_env env);
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(env.cfg.is_small ? 600 : 1500);
    env.drain(200000);
    env.final_checks();
  endtask

  static task mixed_len(snz_tb_env env);
    env.bring_up();
    env.traffic(4, 512, 2, 20, 12);
    env.add_packets(250);
    env.drain(300000);
    env.final_checks();
  endtask

  static task groups(snz_tb_env env);
    env.bring_up();
    env.traffic(4, 256, 8, 10, 8);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) env.drv[d][p].early_last_pct = 30;
    end
    env.add_packets(400);
    env.drain(300000);
    env.final_checks();
  endtask

  static task prcltype(snz_tb_env env);
    env.bring_up();
    env.traffic(4, 512, 3, 10, 8);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.drv[d][p].prcltype_mask = 3'b111;
        env.drv[d][p].end_error_pct = 25;
      end
    end
    env.add_packets(300);
    env.drain(300000);
    env.final_checks();
  endtask

  static task egress_bp(snz_tb_env env);
    env.bring_up();
    env.traffic(4, 512, 2, 0, 0);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.rsp[d][p].max_credit = env.rng.range(1, 15);
        env.rsp[d][p].grant_pct  = env.rng.range(5, 60);
      end
    end
    env.add_packets(250);
    env.drain(600000);
    env.final_checks();
  endtask

  // Slow egress until every far pool is full, then drain at full rate
  static task credit_exhaust(snz_tb_env env);
    longint start_cycle;
    bit     full;
    env.bring_up();
    env.traffic(256, 512, 1, 0, 0);
    env.backpressure(1, 2);
    env.add_packets(env.cfg.is_small ? 60 : 100);
    start_cycle = snz_tb_cycle;
    full        = 1'b0;
    while (!full && snz_tb_cycle - start_cycle < 200000) begin
      env.clocks(100);
      full = 1'b1;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          full &= env.lmon[d].max_outstanding[p] >= env.cfg.pool_slots - 32;
        end
      end
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(env.lmon[d].max_outstanding[p] >= env.cfg.pool_slots - 32,
                          $sformatf("%s: far pool never filled (at most %0d of %0d slots out)",
                                    env.model.stream_name(d, p), env.lmon[d].max_outstanding[p],
                                    env.cfg.pool_slots));
      end
    end
    snz_tb_log::info("far pools full, egress at full rate");
    env.backpressure(15, 100);
    env.drain(300000);
    env.final_checks();
  endtask

  // cont_mode is written with the PHY held not ready, so every egress port
  // is still in STOP. Groups of up to 32 slots spill across link flits.
  static task cont_mode(snz_tb_env env);
    longint group_flits;
    longint spills;
    env.reset(1'b0);
    env.set_cont_mode(4'((1 << env.cfg.ports) - 1));
    for (int d = 0; d < 2; d++) begin
      env.dif[d].phy_ready = 1'b1;
      for (int p = 0; p < env.cfg.ports; p++) env.rsp[d][p].cont_check = 1'b1;
    end
    env.wait_link(300000);

    // Full credit, then egress backpressure
    env.traffic(64, 512, 4, 10, 8);
    env.add_packets(150);
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.rsp[d][p].max_credit = env.rng.range(2, 15);
        env.rsp[d][p].grant_pct  = env.rng.range(30, 70);
      end
    end
    env.add_packets(100);
    env.drain(400000);

    group_flits = 0;
    spills      = 0;
    for (int d = 0; d < 2; d++) begin
      spills += env.lmon[d].spills;
      for (int p = 0; p < env.cfg.ports; p++) group_flits += env.rsp[d][p].group_flits;
    end
    $display("MEASURE cont_mode: %0d egress flits inside multi-flit groups, %0d link flits ending inside a group",
             group_flits, spills);
    snz_tb_log::check(group_flits != 0 && spills != 0, "cont_mode: no group spanned CXS flits and link flits");
    env.final_checks();
  endtask

  static task lane_skew(snz_tb_env env);
    env.phy_skew(8, 31);
    for (int d = 0; d < 2; d++) begin
      string delays;
      delays = "";
      for (int l = 0; l < env.cfg.phys_lanes; l++) delays = {delays, $sformatf(" %0d", env.pif[d].delay_bits[l])};
      snz_tb_log::info($sformatf("%s delays in bits:%s", env.lmon[d].name, delays));
    end
    env.bring_up();
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(200);
    env.drain(300000);
    env.final_checks();
  endtask

  static task act_races(snz_tb_env env);
    env.bring_up();
    env.traffic(4, 256, 2, 40, 200);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.drv[d][p].idle_deact     = env.rng.range(8, 64);
        env.drv[d][p].skew_pct       = 50;
        env.drv[d][p].return_ppm     = 20000;
        env.rsp[d][p].hint_ppm       = 2000;
        env.rsp[d][p].race_grant_pct = 50;
        env.rsp[d][p].ack_delay_max  = 10;
        env.rsp[d][p].grant_pct      = 60;
        env.rsp[d][p].max_credit     = env.rng.range(1, 15);
      end
    end
    env.add_packets(200);
    env.drain(400000);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(env.drv[d][p].activations > 1,
                          $sformatf("die %0d ingress %0d: only %0d activation(s)", d, p, env.drv[d][p].activations));
      end
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Target 1: goodput and slot fill under saturation
  // ---------------------------------------------------------------------------
  static task measure_window(snz_tb_env env, string label, output real goodput[2],
                             output real payload_fill[2], output real used_fill[2]);
    longint window;
    longint egress0 [2];
    longint egress1 [2];
    longint windows0 [2];
    longint slots0 [2];
    longint bytes0 [2];
    longint idles0 [2];
    window = env.cfg.is_small ? 8000 : 4000;
    env.clocks(3000);
    for (int d = 0; d < 2; d++) begin
      egress0[d] = 0;
      for (int p = 0; p < env.cfg.ports; p++) egress0[d] += env.emon[1-d][p].bytes;
      windows0[d] = env.lmon[d].windows;
      slots0[d]   = env.lmon[d].slots_new;
      bytes0[d]   = env.lmon[d].bytes_new;
      idles0[d]   = env.lmon[d].idles;
    end
    env.clocks(window);
    for (int d = 0; d < 2; d++) begin
      longint flit_cycles;
      egress1[d] = 0;
      for (int p = 0; p < env.cfg.ports; p++) egress1[d] += env.emon[1-d][p].bytes;
      flit_cycles     = env.lmon[d].windows - windows0[d];
      goodput[d]      = real'(egress1[d] - egress0[d]) / real'(window * env.cfg.data_lanes * 4);
      payload_fill[d] = real'(env.lmon[d].bytes_new - bytes0[d]) / real'(flit_cycles * 14 * 16);
      used_fill[d]    = real'(env.lmon[d].bytes_new - bytes0[d])
                        / real'((env.lmon[d].slots_new - slots0[d]) * 16);
      $display("MEASURE %s %s: %0d clocks, %0d flit cycles, %0d idle flits, goodput %0.4f of raw lane bandwidth, payload slots %0.4f full, used slots %0.4f full",
               label, env.lmon[d].name, window, flit_cycles, env.lmon[d].idles - idles0[d],
               goodput[d], payload_fill[d], used_fill[d]);
    end
  endtask

  static function void report_loop(snz_tb_env env);
    for (int d = 0; d < 2; d++) begin
      snz_tb_lane_monitor m;
      m = env.lmon[d];
      if (m.loop_count == 0) begin
        snz_tb_log::fail({m.name, ": no acknowledge seen, round trip not measured"});
      end else begin
        $display("MEASURE loop %s: first beat sent to acknowledge at this adapter's lane input, min %0d mean %0.1f max %0d clocks (PHY %0d clocks each way, retry buffer and receive pipelines not included)",
                 m.name, m.loop_min, real'(m.loop_sum) / real'(m.loop_count), m.loop_max, env.phy_delay);
      end
    end
  endfunction

  static task target1(snz_tb_env env);
    real goodput [2];
    real payload_fill [2];
    real used_fill [2];
    string build;
    build = env.cfg.is_small ? "small" : "large";
    env.bring_up();

    // Saturated 64-byte packets
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    measure_window(env, "target1 64-byte", goodput, payload_fill, used_fill);
    for (int d = 0; d < 2; d++) begin
      $display("TARGET 1 %s %s goodput %0.2f%% (required 87%%)", build, env.lmon[d].name, 100.0 * goodput[d]);
      snz_tb_log::check(goodput[d] >= 0.87, $sformatf("%s: goodput %0.4f below 0.87", env.lmon[d].name, goodput[d]));
    end
    report_loop(env);
    env.stop_traffic();
    env.drain(200000);

    // Lengths 4 to 512
    env.traffic(4, 512, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    measure_window(env, "target1 4..512", goodput, payload_fill, used_fill);
    for (int d = 0; d < 2; d++) begin
      $display("TARGET 1 %s %s payload-slot bytes carrying packet bytes %0.2f%% (required 95%%), of used slots %0.2f%%",
               build, env.lmon[d].name, 100.0 * payload_fill[d], 100.0 * used_fill[d]);
      snz_tb_log::check(payload_fill[d] >= 0.95,
                        $sformatf("%s: payload slot fill %0.4f below 0.95", env.lmon[d].name, payload_fill[d]));
    end
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Target 3: latency on an idle link, large build
  // ---------------------------------------------------------------------------
  static task one_packet_each(snz_tb_env env, int unsigned len, int unsigned rounds);
    env.traffic(len, len, 1, 0, 0);
    repeat (rounds) begin
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          env.drv[d][p].pkt_limit++;
          env.model.last_progress = snz_tb_cycle;
          env.drain(4000);
          env.clocks(50);
        end
      end
    end
  endtask

  static task target3(snz_tb_env env);
    if (env.cfg.is_small) begin
      snz_tb_log::fail("target3 is defined for the large build");
      return;
    end
    env.bring_up();
    env.backpressure(15, 100);

    // One packet per port first, so every ingress is in RUN and holds credit
    one_packet_each(env, 64, 1);
    env.clocks(500);
    env.model.measure = 1'b1;
    one_packet_each(env, 64, 4);
    one_packet_each(env, 16, 2);
    $display("MEASURE target3 %s", env.model.lat_in_single.show());
    $display("MEASURE target3 %s", env.model.lat_out_single.show());
    snz_tb_log::check(env.model.lat_in_single.count != 0 && env.model.lat_out_single.count != 0,
                      "target3: no latency samples");
    $display("TARGET 3 large ingress to lane output max %0d clocks (required 10), lane input to egress max %0d clocks (required 12)",
             env.model.lat_in_single.high, env.model.lat_out_single.high);
    snz_tb_log::check(env.model.lat_in_single.high <= 10,
                      $sformatf("target3: ingress to lane output %0d clocks", env.model.lat_in_single.high));
    snz_tb_log::check(env.model.lat_out_single.high <= 12,
                      $sformatf("target3: lane input to egress %0d clocks", env.model.lat_out_single.high));

    // Groups of several CXS flits, reported only
    one_packet_each(env, 256, 2);
    $display("MEASURE target3 %s", env.model.lat_in_multi.show());
    $display("MEASURE target3 %s", env.model.lat_out_multi.show());
    env.model.measure = 1'b0;
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // APB: access in core reset, identification, link status and interrupts
  // ---------------------------------------------------------------------------
  // Expected IRQ_STATUS, and counter values at the last clear in lane monitor
  // counts
  static bit [31:0] irq_expect [2];
  static longint    crc_base [2];
  static longint    nak_base [2];

  // IRQ_STATUS and IRQ_ENABLE bits that the build implements
  static function bit [31:0] irq_implemented(snz_tb_env env);
    bit [31:0] mask;
    mask = 32'h0000_007F;
    for (int p = 0; p < env.cfg.ports; p++) begin
      mask |= 32'h0001_1111 << (8 + p);
    end
    return mask;
  endfunction

  // Value of an RW register after a write with byte strobes
  static function bit [31:0] strobe_merge(bit [31:0] old_value, bit [31:0] wdata, bit [3:0] strb,
                                          bit [31:0] field_mask);
    bit [31:0] bytes;
    for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
    return ((old_value & ~bytes) | (wdata & bytes)) & field_mask;
  endfunction

  // o_irq holds one level for 32 clocks, starting two clocks from now
  static task irq_level(snz_tb_env env, int unsigned d, bit level, string label);
    int unsigned wrong;
    wrong = 0;
    env.clocks(2);
    repeat (32) begin
      env.clocks(1);
      if (env.dif[d].irq !== level) wrong++;
    end
    snz_tb_log::check(wrong == 0, $sformatf("%s: o_irq not %0d in %0d of 32 clocks (%s)", env.apb[d].name, level,
                                            wrong, label));
  endtask

  static task expect_status(snz_tb_env env, int unsigned d, bit [31:0] expected, string label);
    bit [31:0] value;
    env.read_reg(d, 12'h050, value);
    snz_tb_log::check(value == expected, $sformatf("%s: IRQ_STATUS reads %08x, expected %08x (%s)", env.apb[d].name,
                                                   value, expected, label));
  endtask

  static task expect_reg(snz_tb_env env, int unsigned d, bit [11:0] addr, bit [31:0] expected, string label);
    bit [31:0] value;
    env.read_reg(d, addr, value);
    snz_tb_log::check(value == expected, $sformatf("%s: 0x%03x reads %08x, expected %08x (%s)", env.apb[d].name,
                                                   addr, value, expected, label));
  endtask

  static task write_strobe(snz_tb_env env, int unsigned d, bit [11:0] addr, bit [31:0] value, bit [3:0] strb);
    bit slverr;
    env.apb[d].write(addr, value, slverr, strb);
    snz_tb_log::check(!slverr, $sformatf("%s: write of %08x with PSTRB %h to 0x%03x ended with PSLVERR",
                                         env.apb[d].name, value, strb, addr));
  endtask

  // Other RW registers written with their own values leave IRQ_STATUS alone.
  // LINK_CTRL and IRQ_ENABLE carry ones in the bit positions of set status bits.
  static task other_writes(snz_tb_env env, int unsigned d, bit [31:0] status, string label);
    bit [11:0] addrs [4] = '{12'h010, 12'h024, 12'h034, 12'h054};
    bit [31:0] value;
    foreach (addrs[i]) begin
      env.read_reg(d, addrs[i], value);
      env.write_reg(d, addrs[i], value);
      expect_reg(env, d, addrs[i], value, {label, ", written with its own value"});
    end
    expect_status(env, d, status, {label, ", after writes to other registers"});
  endtask

  // PSTRB 0 writes change no RW or W1C register
  static task strobe_checks(snz_tb_env env, int unsigned d, bit [31:0] status, bit [31:0] enable);
    write_strobe(env, d, 12'h050, 32'hFFFF_FFFF, 4'h0);
    expect_status(env, d, status, "IRQ_STATUS written with PSTRB 0");
    write_strobe(env, d, 12'h054, 32'hFFFF_FFFF, 4'h0);
    expect_reg(env, d, 12'h054, enable, "IRQ_ENABLE written with PSTRB 0");
    write_strobe(env, d, 12'h03C, 32'hFFFF_FFFF, 4'h0);
    expect_reg(env, d, 12'h03C, 32'h0000_0100, "PRBS_CLOCKS written with PSTRB 0");
    write_strobe(env, d, 12'h03C, 32'hA5A5_5A77, 4'h2);
    expect_reg(env, d, 12'h03C, strobe_merge(32'h0000_0100, 32'hA5A5_5A77, 4'h2, 32'h0000_FFFF),
               "PRBS_CLOCKS written with PSTRB 2");
    env.write_reg(d, 12'h03C, 32'h0000_0100);
    expect_reg(env, d, 12'h03C, 32'h0000_0100, "PRBS_CLOCKS restored");
  endtask

  // Every n-th idle flit from die t corrupted, the link otherwise idle. Die r
  // must count each bad flit, NAK it and raise crc_error, die t nothing.
  static task idle_crc_phase(snz_tb_env env, int unsigned t);
    int unsigned r;
    longint      corrupted0;
    longint      rise_at;
    int unsigned falls;
    int unsigned tx_high;
    bit          prev;
    bit [31:0]   naks;
    string       label;

    r          = 1 - t;
    label      = $sformatf("idle flits from die %s corrupted", t == 0 ? "A" : "B");
    corrupted0 = env.lmon[t].corrupted;
    rise_at    = -1;
    falls      = 0;
    tx_high    = 0;
    prev       = env.dif[r].irq;
    snz_tb_log::check(prev === 1'b0, $sformatf("%s: o_irq high before %s", env.apb[r].name, label));
    env.lmon[t].idle_every = env.cfg.is_small ? 250 : 1000;
    for (int i = 0; i < 12000; i++) begin
      if (i == 10000) env.lmon[t].idle_every = 0;
      env.clocks(1);
      if (env.dif[r].irq === 1'b1 && prev !== 1'b1 && rise_at < 0) rise_at = snz_tb_cycle;
      if (env.dif[r].irq !== 1'b1 && prev === 1'b1) falls++;
      if (env.dif[t].irq !== 1'b0) tx_high++;
      prev = env.dif[r].irq;
    end

    // Interrupt
    snz_tb_log::check(env.lmon[t].corrupted - corrupted0 >= 3,
                      $sformatf("%s: only %0d flits corrupted", label, env.lmon[t].corrupted - corrupted0));
    irq_expect[r] |= 32'h0000_0010;
    snz_tb_log::check(rise_at >= 0 && falls == 0,
                      $sformatf("%s: o_irq with crc_error enabled rose at clock %0d and fell %0d time(s)",
                                env.apb[r].name, rise_at, falls));
    snz_tb_log::check(tx_high == 0, $sformatf("%s: o_irq high in %0d clocks with no event (%s)", env.apb[t].name,
                                              tx_high, label));
    expect_status(env, r, irq_expect[r], label);
    expect_status(env, t, irq_expect[t], label);

    // Counters against the lane monitors
    for (int d = 0; d < 2; d++) begin
      expect_reg(env, d, 12'h100, 32'(env.lmon[1-d].corrupted - crc_base[d]), {label, ", CRC_ERRORS"});
      expect_reg(env, d, 12'h10C, 32'(env.lmon[d].naks - nak_base[d]), {label, ", NAKS_SENT"});
      expect_reg(env, d, 12'h110, 32'(env.lmon[1-d].naks), {label, ", NAKS_RECEIVED"});
    end
    snz_tb_log::check(env.lmon[r].naks - nak_base[r] != 0, $sformatf("%s: %s sent no NAK", label, env.apb[r].name));

    // Counter clears, any data and strobe
    env.read_reg(r, 12'h10C, naks);
    write_strobe(env, r, 12'h100, 32'h5A5A_5A5A, 4'h0);
    crc_base[r] = env.lmon[t].corrupted;
    expect_reg(env, r, 12'h100, 32'h0, "CRC_ERRORS after a write with PSTRB 0");
    expect_reg(env, r, 12'h10C, naks, "NAKS_SENT after CRC_ERRORS was cleared");
    env.write_reg(r, 12'h10C, 32'hFFFF_FFFF);
    nak_base[r] = env.lmon[r].naks;
    expect_reg(env, r, 12'h10C, 32'h0, "NAKS_SENT after a write of all ones");
    expect_status(env, r, irq_expect[r], "after counter clears");

    // W1C and o_irq = |(IRQ_STATUS & IRQ_ENABLE)
    other_writes(env, r, irq_expect[r], label);
    irq_level(env, r, 1'b1, "crc_error set and enabled");
    write_strobe(env, r, 12'h050, irq_expect[r], 4'hE);
    expect_status(env, r, irq_expect[r], "W1C with byte 0 not selected");
    irq_level(env, r, 1'b1, "W1C with byte 0 not selected");
    env.write_reg(r, 12'h050, 32'h0000_0010);
    irq_expect[r] &= ~32'h0000_0010;
    expect_status(env, r, irq_expect[r], "crc_error cleared by W1C");
    irq_level(env, r, 1'b0, "link_up set but not enabled");
    env.write_reg(r, 12'h054, 32'h0000_0001);
    irq_level(env, r, 1'b1, "link_up set and enabled");
    write_strobe(env, r, 12'h050, 32'h0000_0001, 4'h1);
    irq_expect[r] &= ~32'h0000_0001;
    expect_status(env, r, irq_expect[r], "link_up cleared by W1C");
    irq_level(env, r, 1'b0, "nothing set");
    env.write_reg(r, 12'h054, 32'h0000_0010);
    irq_level(env, r, 1'b0, "crc_error enabled, nothing set");
  endtask

  static task apb_regs(snz_tb_env env);
    bit [31:0] rdata;
    bit        slverr;
    int        fd;
    env.reset();
    for (int d = 0; d < 2; d++) env.dif[d].rst_n = 1'b0;
    env.clocks(20);
    for (int d = 0; d < 2; d++) begin
      env.apb[d].read(12'h000, rdata, slverr);
      snz_tb_log::check(slverr, $sformatf("%s: read in core reset completed without PSLVERR", env.apb[d].name));
    end
    for (int d = 0; d < 2; d++) env.dif[d].rst_n = 1'b1;
    env.wait_link(300000);

    // Register expectations come from the register map
    fd = $fopen("dv/tests/cases/registers.txt", "r");
    if (fd == 0) begin
      snz_tb_log::fail("register map: dv/tests/cases/registers.txt not found, identification and link status unchecked");
    end
    while (fd != 0 && !$feof(fd)) begin
      string     reg_name;
      bit [11:0] addr;
      bit [31:0] expect_value;
      bit [31:0] mask;
      if ($fscanf(fd, "%s %h %h %h", reg_name, addr, expect_value, mask) != 4) break;
      for (int d = 0; d < 2; d++) begin
        env.apb[d].read(addr, rdata, slverr);
        snz_tb_log::check(!slverr && ((rdata & mask) == (expect_value & mask)),
                          $sformatf("%s: %s at 0x%03x reads %08x (error %0d), expected %08x under mask %08x",
                                    env.apb[d].name, reg_name, addr, rdata, slverr, expect_value, mask));
      end
    end
    if (fd != 0) $fclose(fd);

    // Interrupts after link up, where link_up is the only cause raised
    for (int d = 0; d < 2; d++) begin
      irq_expect[d] = 32'h0000_0001;
      crc_base[d]   = 0;
      nak_base[d]   = 0;
      expect_status(env, d, irq_expect[d], "after link up");
      irq_level(env, d, 1'b0, "IRQ_ENABLE at reset");
      env.write_reg(d, 12'h054, 32'hFFFF_FFFF);
      expect_reg(env, d, 12'h054, irq_implemented(env), "IRQ_ENABLE written with all ones");
      irq_level(env, d, 1'b1, "every cause enabled");
      env.write_reg(d, 12'h054, 32'h0000_0010);
      irq_level(env, d, 1'b0, "only crc_error enabled");
      other_writes(env, d, irq_expect[d], "after link up");
      strobe_checks(env, d, irq_expect[d], 32'h0000_0010);
    end

    // CRC errors each way in turn
    idle_crc_phase(env, 0);
    idle_crc_phase(env, 1);
  endtask

  // ---------------------------------------------------------------------------
  // One port alone with target 1's length mix
  // ---------------------------------------------------------------------------
  // The port must run at its own full rate of one CXS flit per clock, and the
  // far egress must keep up. A queue too small for 15 credits and a whole
  // group halves it.
  static task one_port_mix(snz_tb_env env);
    longint window;
    longint in_flits0;
    longint in_bytes0;
    longint out_bytes0;
    real    in_rate;
    real    out_ratio;
    window = env.cfg.is_small ? 8000 : 6000;
    env.bring_up();
    env.traffic(4, 512, 1, 0, 0);
    env.drv[0][0].pkt_limit = 64'd1_000_000_000;
    env.model.last_progress = snz_tb_cycle;
    env.clocks(2000);
    in_flits0  = env.imon[0][0].flits;
    in_bytes0  = env.imon[0][0].bytes;
    out_bytes0 = env.emon[1][0].bytes;
    env.clocks(window);
    in_rate   = real'(env.imon[0][0].flits - in_flits0) / real'(window);
    out_ratio = real'(env.emon[1][0].bytes - out_bytes0) / real'(env.imon[0][0].bytes - in_bytes0);
    $display("MEASURE one_port_mix: ingress 0 of die A takes a CXS flit in %0.4f of %0d clocks, far egress delivers %0.4f of the bytes taken",
             in_rate, window, out_ratio);
    snz_tb_log::check(in_rate >= 0.95, $sformatf("one_port_mix: ingress flit rate %0.4f below 0.95", in_rate));
    snz_tb_log::check(out_ratio >= 0.95, $sformatf("one_port_mix: egress byte ratio %0.4f below 0.95", out_ratio));
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Latency after a long idle period
  // ---------------------------------------------------------------------------
  static task idle_watch(snz_tb_env env, int unsigned count);
    repeat (count) begin
      env.clocks(1);
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          snz_tb_log::check(env.egr_vif[d][p].activereq && env.egr_vif[d][p].activeack,
                            $sformatf("die %0d egress %0d left RUN on an idle link", d, p));
        end
      end
    end
  endtask

  static task latency_idle(snz_tb_env env);
    env.bring_up();
    env.backpressure(15, 100);
    one_packet_each(env, env.cfg.cxs_bytes, 1);
    env.model.measure = 1'b1;
    env.traffic(env.cfg.cxs_bytes, env.cfg.cxs_bytes, 1, 0, 0);
    for (int round = 0; round < 2; round++) begin
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          idle_watch(env, round == 0 && d == 0 && p == 0 ? 20000 : 4000);
          env.drv[d][p].pkt_limit++;
          env.model.last_progress = snz_tb_cycle;
          env.drain(4000);
        end
      end
    end
    env.model.measure = 1'b0;
    $display("MEASURE latency_idle %s", env.model.lat_in_single.show());
    $display("MEASURE latency_idle %s", env.model.lat_out_single.show());
    snz_tb_log::check(env.model.lat_in_single.count != 0 && env.model.lat_out_single.count != 0,
                      "latency_idle: no latency samples");
    if (!env.cfg.is_small) begin
      snz_tb_log::check(env.model.lat_in_single.high <= 10,
                        $sformatf("latency_idle: ingress to lane output %0d clocks after idle", env.model.lat_in_single.high));
      snz_tb_log::check(env.model.lat_out_single.high <= 12,
                        $sformatf("latency_idle: lane input to egress %0d clocks after idle", env.model.lat_out_single.high));
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Groups over the 32-slot limit on port 0, the other ports saturated
  // ---------------------------------------------------------------------------
  static task group_overflow(snz_tb_env env);
    env.bring_up();
    env.traffic(4, 512, 1, 0, 0);
    for (int d = 0; d < 2; d++) begin
      env.drv[d][0].long_group_pct  = 100;
      env.imon[d][0].long_groups_ok = 1'b1;
      env.drv[d][0].pkt_limit       = 250;
      for (int p = 1; p < env.cfg.ports; p++) env.drv[d][p].pkt_limit = 400;
    end
    env.model.last_progress = snz_tb_cycle;
    env.drain(400000);
    for (int d = 0; d < 2; d++) begin
      $display("MEASURE group_overflow %s: %0d group(s) ended by the ingress on a packet end, %0d inside a packet, %0d packet(s) cut at the egress",
               env.model.stream_name(d, 0), env.model.forced_at_end[d][0], env.model.forced_inside[d][0],
               env.model.cut_packets[d][0]);
      snz_tb_log::check(env.model.forced_at_end[d][0] != 0 && env.model.forced_inside[d][0] != 0,
                        $sformatf("group_overflow %s: both kinds of forced group end needed", env.model.stream_name(d, 0)));
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Egress 0 of die B waits for a packet on egress 1 before it grants
  // ---------------------------------------------------------------------------
  static task group_credit_deadlock(snz_tb_env env);
    longint start_cycle;
    env.rsp[1][0].gate_monitor   = env.emon[1][1];
    env.rsp[1][0].gate_packets   = 1;
    env.bring_up();
    env.traffic(16, 512, 1, 0, 0);
    env.drv[0][0].group_slots    = 32;
    env.drv[0][0].pkt_limit      = env.cfg.is_small ? 400 : 700;
    env.model.last_progress      = snz_tb_cycle;

    // Stream 0 fills its far pool
    start_cycle = snz_tb_cycle;
    while (env.lmon[0].max_outstanding[0] < env.cfg.pool_slots - 31 && snz_tb_cycle - start_cycle < 100000) begin
      env.clocks(100);
      env.model.last_progress = snz_tb_cycle;
    end
    env.clocks(2000);
    $display("MEASURE group_credit_deadlock: stream A->B 0 holds %0d of %0d far pool slots, %0d packet(s) delivered before stream 1 starts",
             env.lmon[0].max_outstanding[0], env.cfg.pool_slots, env.emon[1][0].packets);
    snz_tb_log::check(env.lmon[0].max_outstanding[0] >= env.cfg.pool_slots - 31,
                      "group_credit_deadlock: stream 0 never ran out of remote credit for a 32-slot group");
    snz_tb_log::check(env.emon[1][0].packets == 0, "group_credit_deadlock: egress 0 of die B sent before its gate opened");

    // Stream 1 must still get through
    env.drv[0][1].pkt_limit = 20;
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Core reset of die B alone in mid-traffic
  // ---------------------------------------------------------------------------
  // The reset is applied and released on a clock edge with a nonblocking
  // update, so that the DUT, monitors and agents agree on the last flit taken.
  static task core_reset(snz_tb_env env);
    bit        seen_stop [2][2][4];
    bit        up;
    bit [31:0] rdata;
    bit        slverr;
    bit        done;
    longint    start_cycle;
    env.bring_up();
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(64'd1_000_000_000);
    env.clocks(3000);

    @(posedge env.dif[1].clk);
    env.dif[1].rst_n <= 1'b0;
    env.loss_begin("core reset of die B");
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < 4; p++) seen_stop[d][k][p] = 1'b0;
      end
    end
    for (int i = 0; i < 200; i++) begin
      env.clocks(1);
      for (int p = 0; p < env.cfg.ports; p++) begin
        if (i > 2) begin
          seen_stop[1][0][p] |= !env.ing_vif[1][p].activereq && !env.ing_vif[1][p].activeack;
          seen_stop[1][1][p] |= !env.egr_vif[1][p].activereq && !env.egr_vif[1][p].activeack;
          snz_tb_log::check(!env.ing_vif[1][p].activeack && !env.ing_vif[1][p].crdgnt,
                            $sformatf("die B ingress %0d: CXSACTIVEACK or CXSCRDGNT in core reset", p));
        end
      end
    end
    @(posedge env.dif[1].clk);
    env.dif[1].rst_n <= 1'b1;

    // First clock out of reset: every port of die B in STOP
    env.clocks(1);
    for (int p = 0; p < env.cfg.ports; p++) begin
      snz_tb_log::check(!env.egr_vif[1][p].activereq && !env.egr_vif[1][p].valid,
                        $sformatf("die B egress %0d: not in STOP in the first clock after core reset", p));
      snz_tb_log::check(!env.ing_vif[1][p].activeack && !env.ing_vif[1][p].crdgnt,
                        $sformatf("die B ingress %0d: not in STOP in the first clock after core reset", p));
    end

    // APB access in the first PCLK cycle after the core reset ends
    env.apb[1].access(1'b0, 12'h000, '0, rdata, slverr, done);
    snz_tb_log::check(slverr || rdata == 32'h534E_5A44,
                      $sformatf("die B: ID read in the first PCLK cycle after core reset gives %08x without PSLVERR", rdata));

    // Die A ports go back to STOP before the link is up again
    start_cycle = snz_tb_cycle;
    up          = 1'b0;
    while (!up && snz_tb_cycle - start_cycle < 300000) begin
      env.clocks(1);
      env.model.last_progress = snz_tb_cycle;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          if (!env.ing_vif[d][p].activereq && !env.ing_vif[d][p].activeack) seen_stop[d][0][p] = 1'b1;
          if (!env.egr_vif[d][p].activereq && !env.egr_vif[d][p].activeack) seen_stop[d][1][p] = 1'b1;
        end
      end
      if (env.lmon[0].restart_pending || env.lmon[1].restart_pending) continue;
      up = env.lmon[0].in_data && env.lmon[1].in_data;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) up &= env.rsp[d][p].ack && env.egr_vif[d][p].activereq;
      end
    end
    snz_tb_log::check(up, "core_reset: link not up again within 300000 clocks");
    env.model.loss_end();
    snz_tb_log::info($sformatf("link up again %0d clocks after the core reset ended", snz_tb_cycle - start_cycle));
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(seen_stop[d][0][p] && seen_stop[d][1][p],
                          $sformatf("die %s port %0d: ingress %0s STOP, egress %0s STOP after the core reset",
                                    d == 0 ? "A" : "B", p, seen_stop[d][0][p] ? "passed" : "never in",
                                    seen_stop[d][1][p] ? "passed" : "never in"));
      end
    end

    // Traffic afterwards is delivered exactly
    if (up) env.clocks(4000);
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // APB reset alone in mid-traffic
  // ---------------------------------------------------------------------------
  // Releases PRESETn on a falling PCLK edge and starts the setup phase in the
  // same edge, so the first PCLK cycle out of reset carries the access
  static task apb_first_access(snz_tb_env env, int unsigned d, output bit [31:0] rdata,
                               output bit slverr, output bit done);
    @(negedge env.aif[d].pclk);
    env.aif[d].presetn = 1'b1;
    env.aif[d].psel    = 1'b1;
    env.aif[d].penable = 1'b0;
    env.aif[d].pwrite  = 1'b0;
    env.aif[d].paddr   = 12'h000;
    env.aif[d].pstrb   = 4'h0;
    @(negedge env.aif[d].pclk);
    env.aif[d].penable = 1'b1;
    done   = 1'b0;
    slverr = 1'b0;
    rdata  = '0;
    for (int i = 0; i < 256; i++) begin
      @(posedge env.aif[d].pclk);
      if (env.aif[d].pready) begin
        rdata  = env.aif[d].prdata;
        slverr = env.aif[d].pslverr;
        done   = 1'b1;
        break;
      end
    end
    @(negedge env.aif[d].pclk);
    env.apb[d].idle();
    snz_tb_log::check(done, $sformatf("%s: first access after reset got no PREADY", env.apb[d].name));
  endtask

  static task apb_reset(snz_tb_env env);
    bit [31:0] rdata;
    bit [31:0] value;
    bit        slverr;
    bit        done;
    longint    breaks [2];

    // Both resets at start-up, the APB reset ending first, with an access in
    // the first PCLK cycle after the core reset ends
    for (int d = 0; d < 2; d++) begin
      env.dif[d].rst_n     = 1'b0;
      env.dif[d].phy_ready = 1'b0;
      env.aif[d].presetn   = 1'b0;
    end
    env.clocks(40);
    for (int d = 0; d < 2; d++) env.aif[d].presetn = 1'b1;
    env.clocks(40);
    @(negedge env.aif[0].pclk);
    for (int d = 0; d < 2; d++) env.dif[d].rst_n = 1'b1;
    env.apb[0].access(1'b0, 12'h000, '0, rdata, slverr, done);
    snz_tb_log::check(slverr || rdata == 32'h534E_5A44,
                      $sformatf("die A: ID read in the first PCLK cycle after core reset gives %08x without PSLVERR", rdata));
    for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;
    env.wait_link(300000);

    // Register written before the APB reset keeps its value
    env.write_reg(0, 12'h034, 32'h0000_0300);
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);
    for (int d = 0; d < 2; d++) breaks[d] = env.lmon[d].data_breaks;

    // A write cut by the APB reset one cycle into its access phase takes
    // effect or not, nothing else
    @(negedge env.aif[0].pclk);
    env.aif[0].psel    = 1'b1;
    env.aif[0].penable = 1'b0;
    env.aif[0].pwrite  = 1'b1;
    env.aif[0].paddr   = 12'h030;
    env.aif[0].pwdata  = 32'h0000_0280;
    env.aif[0].pstrb   = 4'hF;
    @(negedge env.aif[0].pclk);
    env.aif[0].penable = 1'b1;
    @(negedge env.aif[0].pclk);
    env.aif[0].presetn = 1'b0;
    env.apb[0].idle();
    repeat (10) @(posedge env.aif[0].pclk);
    apb_first_access(env, 0, rdata, slverr, done);
    snz_tb_log::check(!slverr && rdata == 32'h534E_5A44,
                      $sformatf("die A: ID read in the first PCLK cycle after APB reset gives %08x, PSLVERR %0d", rdata, slverr));

    env.clocks(2000);
    env.read_reg(0, 12'h030, value);
    snz_tb_log::check(value == 32'h0000_0200 || value == 32'h0000_0280,
                      $sformatf("die A: REPLAY_TIMEOUT reads %08x after a write cut by APB reset", value));
    env.read_reg(0, 12'h034, value);
    snz_tb_log::check(value == 32'h0000_0300, $sformatf("die A: NAK_TIMEOUT reads %08x after APB reset, wrote 0x300", value));
    env.read_reg(0, 12'h014, value);
    snz_tb_log::check(value[3:0] == 4'd6 && value[5], $sformatf("die A: LINK_STATUS %08x after APB reset", value));
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks[d],
                        $sformatf("%s: link left the data mode during the APB reset", env.lmon[d].name));
    end
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Flit errors with replay
  // ---------------------------------------------------------------------------
  static function void replay_seen(snz_tb_env env, string label);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.pif[d].errors_injected + env.lmon[d].corrupted != 0,
                        $sformatf("%s %s: no flit error injected", label, env.lmon[d].name));
      snz_tb_log::check(env.lmon[1-d].naks != 0 && env.lmon[d].replays != 0,
                        $sformatf("%s %s: %0d errors, %0d NAKs back and %0d flits replayed", label, env.lmon[d].name,
                                  env.pif[d].errors_injected + env.lmon[d].corrupted, env.lmon[1-d].naks,
                                  env.lmon[d].replays));
    end
  endfunction

  // Runs for a set time so that every direction sees a few tens of errors
  static task flit_errors(snz_tb_env env, int unsigned flit_ppm, longint run, string label);
    env.bring_up();
    env.phy_errors(flit_ppm);
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(64'd1_000_000_000);
    env.clocks(run);
    env.stop_traffic();
    env.drain(600000);
    env.phy_errors(0);
    env.clocks(2000);
    replay_seen(env, label);
    env.final_checks();
  endtask

  // Data flits 0 to RETRY_DEPTH - 1 all corrupted, so the window fills and
  // the next idle flit is a whole window ahead of the far receiver
  static task idle_window_ahead(snz_tb_env env);
    env.phy_delay = 80;
    env.phy_default();
    for (int s = 0; s < int'(env.cfg.retry_depth); s++) env.lmon[0].corrupt_seq(s, 0);
    env.traffic(64, 64, 1, 0, 0);
    for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit = env.cfg.is_small ? 300 : 600;
    env.bring_up();
    env.drain(300000);
    $display("MEASURE idle_window_ahead: %0d data flits corrupted, %0d idle flits at a full window, NAKs from B with acknowledge %p",
             env.lmon[0].corrupted_data, env.lmon[0].window_full_idles, env.lmon[1].nak_ack);
    snz_tb_log::check(env.lmon[0].corrupted_data == env.cfg.retry_depth,
                      $sformatf("idle_window_ahead: %0d of %0d data flits corrupted", env.lmon[0].corrupted_data,
                                env.cfg.retry_depth));
    snz_tb_log::check(env.lmon[0].window_full_idles != 0, "idle_window_ahead: window never full");
    snz_tb_log::check(env.lmon[1].nak_ack.size() == 1 && env.lmon[1].nak_ack[0] == 8'd255,
                      $sformatf("idle_window_ahead: NAKs from B %p, expected one with acknowledge 255", env.lmon[1].nak_ack));
    env.final_checks();
  endtask

  // A burst of data flits from one port, the first corrupted: the replay of
  // the whole burst runs on consecutive flit cycles with no idle flit
  static task replay_no_idle(snz_tb_env env);
    bit [7:0] first;
    longint   data0;
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    env.clocks(200);
    first = env.lmon[0].next_seq;
    data0 = env.lmon[0].data_new;
    env.lmon[0].corrupt_seq(first, 0);
    env.drv[0][0].pkt_limit = env.cfg.is_small ? 20 : 40;
    env.model.last_progress = snz_tb_cycle;
    env.drain(100000);
    $display("MEASURE replay_no_idle: burst of %0d data flits from %0d, %0d replayed in %0d replay(s), NAKs %p",
             env.lmon[0].data_new - data0, first, env.lmon[0].replays, env.lmon[0].replay_starts, env.lmon[1].nak_ack);
    snz_tb_log::check(env.lmon[0].data_new - data0 >= 8, "replay_no_idle: burst shorter than 8 data flits");
    snz_tb_log::check(env.lmon[0].replay_starts == 1 && env.lmon[0].replays == env.lmon[0].data_new - data0,
                      "replay_no_idle: the burst was not replayed once and whole");
    snz_tb_log::check(env.lmon[1].nak_ack.size() == 1 && env.lmon[1].nak_ack[0] == 8'(first - 8'd1),
                      $sformatf("replay_no_idle: NAKs %p, expected one with acknowledge %0d", env.lmon[1].nak_ack,
                                8'(first - 8'd1)));
    env.final_checks();
  endtask

  // G1 and finding 11: one idle flit in every 1000 corrupted each way
  static task idle_errors(snz_tb_env env);
    longint run;
    run = env.cfg.is_small ? 200000 : 100000;
    env.bring_up();
    for (int d = 0; d < 2; d++) env.lmon[d].idle_every = 1000;
    env.clocks(run);
    for (int d = 0; d < 2; d++) env.lmon[d].idle_every = 0;
    env.clocks(2000);
    for (int d = 0; d < 2; d++) begin
      $display("MEASURE idle_errors %s: %0d idle flits corrupted, %0d NAKs back, %0d flits replayed, %0d break(s) in data",
               env.lmon[d].name, env.lmon[d].corrupted_idle, env.lmon[1-d].naks, env.lmon[d].replays,
               env.lmon[d].data_breaks);
      snz_tb_log::check(env.lmon[d].corrupted_idle >= 20, $sformatf("idle_errors %s: too few errors", env.lmon[d].name));
      snz_tb_log::check(env.lmon[1-d].naks == env.lmon[d].corrupted_idle,
                        $sformatf("idle_errors %s: %0d NAKs for %0d corrupted idle flits", env.lmon[d].name,
                                  env.lmon[1-d].naks, env.lmon[d].corrupted_idle));
      snz_tb_log::check(env.lmon[d].replays == 0, $sformatf("idle_errors %s: flits replayed", env.lmon[d].name));
      snz_tb_log::check(env.lmon[d].data_breaks == 0, $sformatf("idle_errors %s: link retrained", env.lmon[d].name));
    end
    one_packet_each(env, 64, 1);
    env.final_checks();
  endtask

  // G2: a lane stuck while a replay runs
  static task stuck_lane_midreplay(snz_tb_env env);
    longint      start_cycle;
    int unsigned lane;
    env.bring_up();
    env.traffic(64, 512, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(1000);
    env.lmon[0].corrupt_seq(8'(env.lmon[0].next_seq + 8'd20), 0);
    start_cycle = snz_tb_cycle;
    while (env.lmon[0].replay_starts == 0 && snz_tb_cycle - start_cycle < 20000) env.clocks(1);
    lane = env.lmon[0].used[3];
    env.pif[0].stuck[lane] = 1'b1;
    snz_tb_log::info($sformatf("physical lane %0d A->B stuck at 0 in replay %0d", lane, env.lmon[0].replay_starts));
    env.clocks(20000);
    env.stop_traffic();
    env.drain(300000);
    snz_tb_log::check(env.lmon[0].replay_starts != 0, "stuck_lane_midreplay: no replay before the lane stuck");
    snz_tb_log::check(env.lmon[0].data_breaks == 1,
                      $sformatf("stuck_lane_midreplay: %0d retrain(s), expected one", env.lmon[0].data_breaks));
    foreach (env.lmon[0].used[i]) begin
      snz_tb_log::check(env.lmon[0].used[i] != lane, $sformatf("stuck_lane_midreplay: stuck lane %0d still in use", lane));
    end
    env.final_checks();
  endtask

  // G3: acknowledges held back until the window is full
  static task window_full(snz_tb_env env);
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit = 64'd1_000_000_000;
    env.clocks(2000);
    env.lmon[1].corrupt_all = 1'b1;
    env.clocks(300);
    env.lmon[1].corrupt_all = 1'b0;
    env.clocks(2000);
    env.stop_traffic();
    env.drain(300000);
    $display("MEASURE window_full: %0d idle flits sent at a full window", env.lmon[0].window_full_idles);
    snz_tb_log::check(env.lmon[0].window_full_idles != 0, "window_full: the retry window never filled");
    env.final_checks();
  endtask

  // G4: replay timer below the round trip, duplicates dropped without a NAK
  static task dup_window_behind(snz_tb_env env);
    env.bring_up();
    env.write_reg(0, 12'h030, 32'd64);
    env.traffic(64, 64, 1, 0, 0);
    for (int burst = 0; burst < 8; burst++) begin
      for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit += 40;
      env.model.last_progress = snz_tb_cycle;
      env.drain(100000);
      env.clocks(1000);
    end
    $display("MEASURE dup_window_behind: %0d flits replayed in %0d replay(s), %0d NAKs from B",
             env.lmon[0].replays, env.lmon[0].replay_starts, env.lmon[1].naks);
    snz_tb_log::check(env.lmon[0].replays != 0, "dup_window_behind: the short replay timer never fired");
    snz_tb_log::check(env.lmon[1].naks == 0, $sformatf("dup_window_behind: %0d NAK(s) for duplicates", env.lmon[1].naks));
    env.final_checks();
  endtask

  // G5: a NAK during a replay whose range crosses sequence 255 to 0. A short
  // PHY delay makes the round trip shorter than the replay of a full window.
  static task nak_in_replay_wrap(snz_tb_env env);
    longint start_cycle;
    bit     restarted;
    env.phy_delay = 20;
    env.phy_default();
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit = 64'd1_000_000_000;
    start_cycle = snz_tb_cycle;
    while (env.lmon[0].data_new < 200 && snz_tb_cycle - start_cycle < 50000) env.clocks(1);
    env.lmon[0].corrupt_seq(250, 0);
    env.lmon[0].corrupt_seq(2, 1);
    while (env.lmon[0].corrupted_data == 0 && snz_tb_cycle - start_cycle < 50000) env.clocks(1);

    // Acknowledges and the first NAK lost, so the window fills
    env.lmon[1].corrupt_all = 1'b1;
    env.clocks(400);
    env.lmon[1].corrupt_all = 1'b0;
    env.clocks(3000);
    env.stop_traffic();
    env.drain(300000);
    restarted = 1'b0;
    foreach (env.lmon[0].restart_seq[i]) if (env.lmon[0].restart_seq[i] == 8'd2) restarted = 1'b1;
    $display("MEASURE nak_in_replay_wrap: NAKs from B %p, replay restarts at %p, %0d replay(s)",
             env.lmon[1].nak_ack, env.lmon[0].restart_seq, env.lmon[0].replay_starts);
    snz_tb_log::check(env.lmon[0].corrupted_data == 2, "nak_in_replay_wrap: flits 250 and replayed 2 not both corrupted");
    snz_tb_log::check(restarted, "nak_in_replay_wrap: no replay restarted at flit 2");
    env.final_checks();
  endtask

  // G6: single corrupted data flits under saturation in both directions,
  // so every NAK meets data flits in the transmit pipeline
  static task nak_pipeline(snz_tb_env env);
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    for (int k = 0; k < 5; k++) begin
      env.clocks(1500);
      for (int d = 0; d < 2; d++) env.lmon[d].corrupt_seq(8'(env.lmon[d].next_seq + 8'd10), 0);
    end
    env.clocks(1500);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].corrupted_data == 5,
                        $sformatf("nak_pipeline %s: %0d of 5 flits corrupted", env.lmon[d].name, env.lmon[d].corrupted_data));
    end
    replay_seen(env, "nak_pipeline");
    env.final_checks();
  endtask

  // G7 and model section 6.2: retrain requested under saturation
  static task retrain_replay(snz_tb_env env);
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);
    env.write_reg(0, 12'h010, 32'h0000_0003);
    env.clocks(20000);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      $display("MEASURE retrain_replay %s: %0d break(s) in data, %0d replay(s), %0d flits replayed",
               env.lmon[d].name, env.lmon[d].data_breaks, env.lmon[d].replay_starts, env.lmon[d].replays);
      snz_tb_log::check(env.lmon[d].data_breaks == 1,
                        $sformatf("retrain_replay %s: %0d retrain(s), expected one", env.lmon[d].name, env.lmon[d].data_breaks));
    end
    snz_tb_log::check(env.lmon[0].replay_starts != 0, "retrain_replay: no replay after the retrain");
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Target 2: goodput at a flit error rate of 1e-3
  // ---------------------------------------------------------------------------
  static task target2(snz_tb_env env);
    real    goodput_clean [2];
    real    goodput_errors [2];
    longint window;
    longint egress0 [2];
    longint errors0 [2];
    string  build;
    build  = env.cfg.is_small ? "small" : "large";
    window = env.cfg.is_small ? 60000 : 30000;
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) env.phy_errors(1000);
      env.clocks(3000);
      for (int d = 0; d < 2; d++) begin
        egress0[d] = 0;
        for (int p = 0; p < env.cfg.ports; p++) egress0[d] += env.emon[1-d][p].bytes;
        errors0[d] = env.pif[d].errors_injected;
      end
      env.clocks(window);
      for (int d = 0; d < 2; d++) begin
        longint bytes;
        real    goodput;
        bytes = 0;
        for (int p = 0; p < env.cfg.ports; p++) bytes += env.emon[1-d][p].bytes;
        goodput = real'(bytes - egress0[d]) / real'(window * env.cfg.data_lanes * 4);
        if (pass == 0) goodput_clean[d] = goodput;
        else goodput_errors[d] = goodput;
        $display("MEASURE target2 %s %s: %0d clocks, %0d bit errors, goodput %0.4f of raw lane bandwidth",
                 pass == 0 ? "error-free" : "errors 1e-3", env.lmon[d].name, window,
                 env.pif[d].errors_injected - errors0[d], goodput);
      end
    end
    for (int d = 0; d < 2; d++) begin
      real ratio;
      ratio = goodput_clean[d] > 0.0 ? goodput_errors[d] / goodput_clean[d] : 0.0;
      $display("TARGET 2 %s %s goodput at flit error rate 1e-3 is %0.2f%% of error-free (required 80%%)",
               build, env.lmon[d].name, 100.0 * ratio);
      snz_tb_log::check(ratio >= 0.80, $sformatf("target2 %s: goodput ratio %0.4f below 0.80", env.lmon[d].name, ratio));
    end
    env.stop_traffic();
    env.drain(300000);
    env.phy_errors(0);
    env.clocks(2000);
    env.final_checks();
  endtask


  // ---------------------------------------------------------------------------
  // Continuous-data groups fed by replays (finding 7)
  // ---------------------------------------------------------------------------
  // Stream 0 carries 32-slot groups at full rate while the other streams are
  // light, so a replay refills one stream buffer at up to 14 slots per flit
  static task cont_replay(snz_tb_env env);
    longint group_flits;
    longint bursts;
    env.reset(1'b0);
    env.set_cont_mode(4'((1 << env.cfg.ports) - 1));
    for (int d = 0; d < 2; d++) begin
      env.dif[d].phy_ready = 1'b1;
      for (int p = 0; p < env.cfg.ports; p++) env.rsp[d][p].cont_check = 1'b1;
    end
    env.wait_link(300000);

    env.traffic(4, 256, 2, 50, 40);
    for (int d = 0; d < 2; d++) begin
      env.drv[d][0].group_slots = 32;
      env.drv[d][0].len_max     = 512;
      env.drv[d][0].gap_pct     = 0;
    end
    env.add_packets(64'd1_000_000_000);
    env.phy_errors(10000);
    env.clocks(env.cfg.is_small ? 40000 : 15000);
    env.stop_traffic();
    env.drain(600000);
    env.phy_errors(0);
    env.clocks(2000);
    replay_seen(env, "cont_replay");

    group_flits = 0;
    bursts      = 0;
    for (int d = 0; d < 2; d++) begin
      bursts += env.lmon[d].replay_bursts;
      for (int p = 0; p < env.cfg.ports; p++) group_flits += env.rsp[d][p].group_flits;
    end
    $display("MEASURE cont_replay: %0d egress flits inside multi-flit groups, %0d replayed flits of 14 slots of one stream",
             group_flits, bursts);
    snz_tb_log::check(group_flits != 0, "cont_replay: no group spanned CXS flits");
    snz_tb_log::check(bursts != 0, "cont_replay: no replay carried a full flit of one stream");
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Lane maps, link down and retrain
  // ---------------------------------------------------------------------------
  // Lane map on the wire by the shift repair rule: logical lane i on the i-th
  // physical lane that is not failing
  static function void expect_map(snz_tb_env env, int unsigned d, bit [67:0] failing, string label);
    int unsigned lanes [$];
    string       expect_text;
    bit          same;
    for (int l = 0; l < int'(env.cfg.phys_lanes) && lanes.size() < env.cfg.data_lanes; l++) begin
      if (!failing[l]) lanes.push_back(l);
    end
    same = env.lmon[d].used.size() == lanes.size();
    foreach (lanes[i]) if (same && env.lmon[d].used[i] != lanes[i]) same = 1'b0;
    expect_text = $sformatf("%p", lanes);
    snz_tb_log::check(same, $sformatf("%s %s: lane map on the wire %p, expected %s", label, env.lmon[d].name,
                                      env.lmon[d].used, expect_text));
  endfunction

  // Failing lanes of direction d: the transmit map of die d, the receive map
  // and PRBS result of the far die
  static task expect_map_regs(snz_tb_env env, bit [67:0] failing [2], string label);
    bit [31:0] value;
    bit [95:0] wide [2];
    for (int d = 0; d < 2; d++) wide[d] = 96'(failing[d]);
    for (int d = 0; d < 2; d++) begin
      for (int n = 0; n < 3; n++) begin
        env.read_reg(d, 12'(12'h060 + 4 * n), value);
        snz_tb_log::check(value == wide[d][32*n+:32],
                          $sformatf("%s: die %s TX_FAIL_MAP[%0d] reads %08x, expected %08x", label,
                                    d == 0 ? "A" : "B", n, value, wide[d][32*n+:32]));
        env.read_reg(1 - d, 12'(12'h070 + 4 * n), value);
        snz_tb_log::check(value == wide[d][32*n+:32],
                          $sformatf("%s: die %s RX_FAIL_MAP[%0d] reads %08x, expected %08x", label,
                                    d == 0 ? "B" : "A", n, value, wide[d][32*n+:32]));
        env.read_reg(1 - d, 12'(12'h080 + 4 * n), value);
        snz_tb_log::check(value == wide[d][32*n+:32],
                          $sformatf("%s: die %s PRBS_FAIL[%0d] reads %08x, expected %08x", label,
                                    d == 0 ? "B" : "A", n, value, wide[d][32*n+:32]));
      end
    end
  endtask

  static task read_link_counters(snz_tb_env env, int unsigned d, output bit [31:0] retrains,
                                 output bit [31:0] downs);
    env.read_reg(d, 12'h11C, retrains);
    env.read_reg(d, 12'h120, downs);
  endtask

  // Waits for a link down on the lanes, 0 if none came in time
  static task wait_down(snz_tb_env env, longint timeout, output bit down);
    longint start_cycle;
    longint offs;
    offs        = env.down_events[0] + env.down_events[1];
    start_cycle = snz_tb_cycle;
    down        = 1'b0;
    while (!down && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(1);
      env.model.last_progress = snz_tb_cycle;
      down = env.down_events[0] + env.down_events[1] != offs;
    end
  endtask

  // While the link cannot come up: no grant, no egress flit or request, no
  // flit on the lanes, and (after a link down) CXSDEACTHINT on every ingress
  static task watch_down(snz_tb_env env, longint count, string label, bit never_up);
    longint flits0 [2];
    bit     hint_seen [2][4];
    for (int d = 0; d < 2; d++) begin
      flits0[d] = env.lmon[d].flits;
      for (int p = 0; p < 4; p++) hint_seen[d][p] = 1'b0;
    end
    repeat (count) begin
      env.clocks(1);
      env.model.last_progress = snz_tb_cycle;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          string port;
          port = $sformatf("%s: die %s port %0d", label, d == 0 ? "A" : "B", p);
          snz_tb_log::check(!env.ing_vif[d][p].crdgnt, {port, " ingress granted a credit with the link down"});
          snz_tb_log::check(!env.egr_vif[d][p].valid, {port, " egress sent a flit with the link down"});
          snz_tb_log::check(!env.egr_vif[d][p].activereq, {port, " egress requested activation with the link down"});
          if (never_up) begin
            snz_tb_log::check(!env.ing_vif[d][p].activeack, {port, " ingress acknowledged activation before link up"});
          end
          hint_seen[d][p] |= env.ing_vif[d][p].deacthint;
        end
      end
    end
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].flits == flits0[d],
                        $sformatf("%s %s: %0d flits with a good CRC while the link was down", label,
                                  env.lmon[d].name, env.lmon[d].flits - flits0[d]));
      for (int p = 0; p < env.cfg.ports; p++) begin
        if (!never_up) begin
          snz_tb_log::check(hint_seen[d][p], $sformatf("%s: die %s ingress %0d never asserted CXSDEACTHINT with the link down",
                                                       label, d == 0 ? "A" : "B", p));
        end
      end
    end
  endtask

  // ING_DROPPED counts only packets that never left the ingress, so it is at
  // most the packets lost. EGR_CLOSED counts the packets the egress closed
  // with ENDERROR, which the scoreboard saw since closed_base was taken.
  static function void check_loss_counters(snz_tb_env env, int unsigned d, longint dropped [4],
                                           longint closed [4], longint closed_base [4], string label);
    for (int p = 0; p < env.cfg.ports; p++) begin
      longint lost;
      longint seen_closed;
      lost        = env.model.lost_total(d, p);
      seen_closed = env.model.truncated[1-d][p] - closed_base[p];
      $display("MEASURE %s die %s port %0d: ING_DROPPED %0d with %0d packet(s) of %s lost, EGR_CLOSED %0d with %0d closed packet(s) of %s seen",
               label, d == 0 ? "A" : "B", p, dropped[p], lost, env.model.stream_name(d, p), closed[p],
               seen_closed, env.model.stream_name(1 - d, p));
      snz_tb_log::check(dropped[p] <= lost,
                        $sformatf("%s: die %s ING_DROPPED[%0d] is %0d, more than the %0d packets lost", label,
                                  d == 0 ? "A" : "B", p, dropped[p], lost));
      snz_tb_log::check(closed[p] == seen_closed,
                        $sformatf("%s: die %s EGR_CLOSED[%0d] is %0d, %0d packet(s) closed with ENDERROR seen",
                                  label, d == 0 ? "A" : "B", p, closed[p], seen_closed));
    end
  endfunction

  // One data lane stuck at 0 in A->B and one at 1 in B->A before training
  static task stuck_lane_training(snz_tb_env env);
    bit [67:0]   failing [2];
    longint      breaks [2];
    bit [31:0]   value;
    for (int d = 0; d < 2; d++) begin
      int unsigned lane;
      lane       = env.rng.range(0, env.cfg.data_lanes - 1);
      failing[d] = '0;
      failing[d][lane]              = 1'b1;
      env.pif[d].stuck[lane]        = 1'b1;
      env.pif[d].stuck_value[lane]  = 1'(d);
      snz_tb_log::info($sformatf("%s: physical lane %0d stuck at %0d", env.lmon[d].name, lane, d));
    end
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      expect_map(env, d, failing[d], "stuck_lane_training");
      snz_tb_log::check(env.lmon[d].prbs_runs >= 1,
                        $sformatf("stuck_lane_training %s: no PRBS step seen", env.lmon[d].name));
      breaks[d] = env.lmon[d].data_breaks;
    end
    expect_map_regs(env, failing, "stuck_lane_training");
    for (int n = 0; n < 17; n++) begin
      for (int d = 0; d < 2; d++) begin
        env.read_reg(d, 12'(12'h400 + 4 * n), value);
        snz_tb_log::check(value == 0, $sformatf("stuck_lane_training: die %s LANE_ERRORS[%0d] reads %08x without bit errors",
                                                d == 0 ? "A" : "B", n, value));
      end
    end

    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(env.cfg.is_small ? 150 : 250);
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks[d],
                        $sformatf("stuck_lane_training %s: %0d retrain(s) with the spare in use",
                                  env.lmon[d].name, env.lmon[d].data_breaks - breaks[d]));
      expect_map(env, d, failing[d], "stuck_lane_training after traffic");
    end
    env.final_checks();
  endtask

  // More stuck lanes than spares, first before training, then in mid-traffic
  static task too_many_failures(snz_tb_env env);
    bit [67:0]   failing;
    bit [67:0]   none [2];
    longint      downs0;
    bit [31:0]   retrains;
    bit [31:0]   downs;
    bit [31:0]   value;
    bit          down;
    bit          up;
    longint      dropped [2][4];
    longint      closed [2][4];
    longint      zero [4];
    for (int p = 0; p < 4; p++) zero[p] = 0;
    for (int d = 0; d < 2; d++) none[d] = '0;

    // Before training: queued packets wait at the upstream
    failing = '0;
    while ($countones(failing) < env.cfg.spare_lanes + 1) failing[env.rng.range(0, env.cfg.data_lanes - 1)] = 1'b1;
    env.pif[0].stuck = failing;
    snz_tb_log::info($sformatf("lanes A->B %h stuck at 0 before training", failing));
    env.traffic(4, 512, 2, 0, 0);
    env.add_packets(env.cfg.is_small ? 40 : 60);
    env.reset();
    watch_down(env, 20000, "too_many_failures before training", 1'b1);
    for (int d = 0; d < 2; d++) begin
      $display("MEASURE too_many_failures %s: %0d PRBS steps while the lanes were stuck", env.lmon[d].name,
               env.lmon[d].prbs_runs);
      snz_tb_log::check(env.lmon[d].prbs_runs >= 2,
                        $sformatf("too_many_failures %s: %0d PRBS step(s), training not retried", env.lmon[d].name,
                                  env.lmon[d].prbs_runs));
      env.read_reg(d, 12'h014, value);
      snz_tb_log::check(value[5:4] == 2'b00, $sformatf("too_many_failures: die %s LINK_STATUS %08x with more stuck lanes than spares",
                                                        d == 0 ? "A" : "B", value));
      read_link_counters(env, d, retrains, downs);
      snz_tb_log::check(downs >= 1, $sformatf("too_many_failures: die %s LINK_DOWNS %0d after failed trainings",
                                              d == 0 ? "A" : "B", downs));
    end
    env.pif[0].stuck = '0;
    env.wait_link(300000);
    for (int d = 0; d < 2; d++) expect_map(env, d, none[d], "too_many_failures after the fault was removed");
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(env.model.delivered[d][p] == env.drv[d][p].generated,
                          $sformatf("too_many_failures %s: %0d of %0d packets queued before link up delivered",
                                    env.model.stream_name(d, p), env.model.delivered[d][p], env.drv[d][p].generated));
      end
    end

    // In mid-traffic: the retrain fails the map check and the link goes down
    env.link_down_ok = 1'b1;
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);
    failing = '0;
    while ($countones(failing) < env.cfg.spare_lanes + 1) begin
      failing[env.lmon[0].used[env.rng.range(0, env.cfg.data_lanes - 1)]] = 1'b1;
    end
    env.pif[0].stuck = failing;
    snz_tb_log::info($sformatf("lanes A->B %h stuck at 0 in mid-traffic", failing));
    wait_down(env, 100000, down);
    snz_tb_log::check(down, "too_many_failures: link not down within 100000 clocks of the stuck lanes");
    env.clocks(300);
    watch_down(env, 20000, "too_many_failures in mid-traffic", 1'b0);
    env.pif[0].stuck = '0;
    env.wait_relink(300000, up);
    for (int d = 0; d < 2; d++) expect_map(env, d, none[d], "too_many_failures after the second fault");
    env.clocks(3000);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) env.read_port_counters(d, dropped[d], closed[d]);
    for (int d = 0; d < 2; d++) check_loss_counters(env, d, dropped[d], closed[d], zero, "too_many_failures");
    env.final_checks();
  endtask

  // Finding 2: every ingress and every egress inside a multi-flit packet when
  // the link goes down
  static task link_down_midpacket(snz_tb_env env);
    longint      start_cycle;
    bit          frozen;
    bit          down;
    bit          up;
    int unsigned open_in;
    int unsigned open_out;
    bit          released [2];
    longint      dropped [2][4];
    longint      closed [2][4];
    longint      zero [4];
    for (int p = 0; p < 4; p++) zero[p] = 0;
    env.link_down_ok = 1'b1;
    env.bring_up();
    env.traffic(2 * env.cfg.cxs_bytes, 512, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);

    // Upstreams stop inside a packet, downstreams grant one credit at a time
    // and stop while a packet is open
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.drv[d][p].hold_mid   = 1'b1;
        env.rsp[d][p].hold_mid   = 1'b1;
        env.rsp[d][p].max_credit = 1;
      end
    end
    start_cycle = snz_tb_cycle;
    frozen      = 1'b0;
    while (!frozen && snz_tb_cycle - start_cycle < 20000) begin
      env.clocks(10);
      env.model.last_progress = snz_tb_cycle;
      frozen = 1'b1;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          frozen &= env.imon[d][p].cur != null && env.emon[d][p].cur != null && env.rsp[d][p].outstanding == 0;
        end
      end
    end
    snz_tb_log::check(frozen, "link_down_midpacket: not every port held inside a packet within 20000 clocks");

    // Every lane stuck both ways, then a retrain request: the PRBS step finds
    // more failing lanes than spares
    for (int d = 0; d < 2; d++) env.pif[d].stuck = '1;
    env.write_reg(0, 12'h010, 32'h0000_0003);
    wait_down(env, 100000, down);
    snz_tb_log::check(down, "link_down_midpacket: link not down within 100000 clocks");

    // Each die's ports are released at its own link down, so that its egress
    // ports hold credit for the closing flit
    open_in  = 0;
    open_out = 0;
    start_cycle = snz_tb_cycle;
    for (int d = 0; d < 2; d++) released[d] = 1'b0;
    while (!(released[0] && released[1]) && snz_tb_cycle - start_cycle < 5000) begin
      for (int d = 0; d < 2; d++) begin
        if (released[d] || env.down_events[d] == 0) continue;
        released[d] = 1'b1;
        for (int p = 0; p < env.cfg.ports; p++) begin
          open_in  += env.imon[d][p].cur != null;
          open_out += env.emon[d][p].cur != null;
          env.drv[d][p].hold_mid   = 1'b0;
          env.rsp[d][p].hold_mid   = 1'b0;
          env.rsp[d][p].max_credit = 15;
        end
      end
      env.clocks(1);
    end
    snz_tb_log::check(released[0] && released[1], "link_down_midpacket: one die stayed up for 5000 clocks");
    $display("MEASURE link_down_midpacket: at the link down %0d of %0d ingress ports and %0d of %0d egress ports had a packet open",
             open_in, 2 * env.cfg.ports, open_out, 2 * env.cfg.ports);
    snz_tb_log::check(open_in == 2 * env.cfg.ports && open_out == 2 * env.cfg.ports,
                      "link_down_midpacket: not every port had a packet open at the link down");
    env.clocks(3000);
    for (int d = 0; d < 2; d++) env.pif[d].stuck = '0;
    env.wait_relink(300000, up);
    env.check_pool_refill("link_down_midpacket", 20000);
    env.clocks(2000);
    env.stop_traffic();
    env.drain(300000);

    // One packet closed at each egress, at least one dropped at each ingress
    for (int d = 0; d < 2; d++) env.read_port_counters(d, dropped[d], closed[d]);
    for (int d = 0; d < 2; d++) begin
      check_loss_counters(env, d, dropped[d], closed[d], zero, "link_down_midpacket");
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(env.model.truncated[d][p] == 1,
                          $sformatf("link_down_midpacket %s: %0d packet(s) closed with ENDERROR at the egress, expected the one open",
                                    env.model.stream_name(d, p), env.model.truncated[d][p]));
        snz_tb_log::check(dropped[d][p] >= 1,
                          $sformatf("link_down_midpacket: die %s ING_DROPPED[%0d] is 0 with a packet partly queued",
                                    d == 0 ? "A" : "B", p));
      end
    end
    env.final_checks();
  endtask

  // Finding 5: a lane moved 12 clocks late cannot be deskewed, so the retrain
  // that the replays call for times out in its alignment step
  static task train_timeout(snz_tb_env env);
    int unsigned timeout_clocks;
    int unsigned lane;
    longint      align_time;
    longint      dropped [2][4];
    longint      closed [2][4];
    longint      zero [4];
    bit [31:0]   value;
    bit [31:0]   retrains;
    bit [31:0]   downs;
    bit          down;
    bit          up;
    for (int p = 0; p < 4; p++) zero[p] = 0;
    timeout_clocks = 3000;
    env.link_down_ok = 1'b1;
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      env.write_reg(d, 12'h040, timeout_clocks);
      env.read_reg(d, 12'h040, value);
      snz_tb_log::check(value == timeout_clocks, $sformatf("train_timeout: die %s TRAIN_TIMEOUT reads %0d after writing %0d",
                                                           d == 0 ? "A" : "B", value, timeout_clocks));
    end
    env.traffic(64, 512, 2, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);

    lane = env.lmon[0].used[5];
    env.pif[0].delay_bits[lane] += 32 * 12;
    snz_tb_log::info($sformatf("physical lane %0d A->B moved 12 clocks late", lane));
    wait_down(env, 150000, down);
    snz_tb_log::check(down, "train_timeout: link not down within 150000 clocks");
    // From the end of the PRBS pattern on a die's lanes (alignment starts) to
    // its link down, for the die that went down first
    env.clocks(200);
    align_time = -1;
    for (int d = 0; d < 2; d++) begin
      if (env.down_events[d] != 0 && env.lmon[d].prbs_end >= 0 && env.lmon[d].prbs_end < env.down_time[d]
          && (align_time < 0 || env.down_time[d] - env.lmon[d].prbs_end < align_time)) begin
        align_time = env.down_time[d] - env.lmon[d].prbs_end;
      end
    end
    $display("MEASURE train_timeout: alignment to link down %0d clocks, TRAIN_TIMEOUT %0d", align_time, timeout_clocks);
    snz_tb_log::check(align_time >= timeout_clocks - 40 && align_time <= timeout_clocks + 40,
                      $sformatf("train_timeout: the link went down %0d clocks into alignment, expected the timeout of %0d",
                                align_time, timeout_clocks));
    env.pif[0].delay_bits[lane] -= 32 * 12;
    env.wait_relink(300000, up);
    for (int d = 0; d < 2; d++) begin
      read_link_counters(env, d, retrains, downs);
      snz_tb_log::check(retrains >= 1 && downs >= 1,
                        $sformatf("train_timeout: die %s RETRAINS %0d and LINK_DOWNS %0d, expected a retrain and a link down",
                                  d == 0 ? "A" : "B", retrains, downs));
    end
    env.check_pool_refill("train_timeout", 20000);
    env.clocks(2000);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) env.read_port_counters(d, dropped[d], closed[d]);
    for (int d = 0; d < 2; d++) check_loss_counters(env, d, dropped[d], closed[d], zero, "train_timeout");
    env.final_checks();
  endtask

  // Finding 5: core reset of die B, then of die A, each in mid-traffic. The
  // die that stays up must take the link down and initialize credits again.
  static task far_reset(snz_tb_env env);
    longint dropped [2][4];
    longint closed [2][4];
    longint closed_base [2][4];
    longint offs;
    bit     up;
    env.bring_up();
    env.traffic(64, 512, 2, 0, 0);
    env.add_packets(64'd1_000_000_000);
    for (int round = 0; round < 2; round++) begin
      int unsigned victim;
      int unsigned other;
      victim = 1 - round;
      other  = round;
      env.clocks(3000);
      offs = env.down_events[other];
      for (int p = 0; p < 4; p++) closed_base[other][p] = env.model.truncated[victim][p];
      @(posedge env.dif[victim].clk);
      env.dif[victim].rst_n <= 1'b0;
      env.loss_begin($sformatf("core reset of die %s", victim == 0 ? "A" : "B"));
      env.clocks(200);
      @(posedge env.dif[victim].clk);
      env.dif[victim].rst_n <= 1'b1;
      env.wait_relink(300000, up);
      snz_tb_log::check(env.down_events[other] > offs,
                        $sformatf("far_reset: die %s never took the link down after the far core reset",
                                  other == 0 ? "A" : "B"));
      env.check_pool_refill($sformatf("far_reset %0d", round), 20000);
      env.clocks(2000);
      env.read_port_counters(other, dropped[other], closed[other]);
    end
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) check_loss_counters(env, d, dropped[d], closed[d], closed_base[d], "far_reset");
    env.final_checks();
  endtask

  // Register retrains under saturation from A, from B and from both at once
  static task retrain_traffic(snz_tb_env env);
    longint    start_cycle;
    bit [67:0] none;
    bit [31:0] retrains;
    bit [31:0] downs;
    bit        done;
    none = '0;
    env.bring_up();
    env.traffic(4, 512, 3, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);
    for (int round = 0; round < 3; round++) begin
      if (round == 2) begin
        fork
          env.write_reg(0, 12'h010, 32'h0000_0003);
          env.write_reg(1, 12'h010, 32'h0000_0003);
        join
      end else begin
        env.write_reg(round, 12'h010, 32'h0000_0003);
      end
      start_cycle = snz_tb_cycle;
      done        = 1'b0;
      while (!done && snz_tb_cycle - start_cycle < 40000) begin
        env.clocks(16);
        done = env.lmon[0].data_breaks == round + 1 && env.lmon[1].data_breaks == round + 1
               && env.lmon[0].in_data && env.lmon[1].in_data;
      end
      snz_tb_log::check(done, $sformatf("retrain_traffic: retrain %0d not done within 40000 clocks (breaks %0d and %0d)",
                                        round + 1, env.lmon[0].data_breaks, env.lmon[1].data_breaks));
      env.clocks(2000);
    end
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      $display("MEASURE retrain_traffic %s: %0d break(s) in data, %0d replay(s), %0d flits replayed",
               env.lmon[d].name, env.lmon[d].data_breaks, env.lmon[d].replay_starts, env.lmon[d].replays);
      snz_tb_log::check(env.lmon[d].data_breaks == 3,
                        $sformatf("retrain_traffic %s: %0d retrain(s), expected 3", env.lmon[d].name,
                                  env.lmon[d].data_breaks));
      expect_map(env, d, none, "retrain_traffic");
      read_link_counters(env, d, retrains, downs);
      snz_tb_log::check(retrains == 3 && downs == 0,
                        $sformatf("retrain_traffic: die %s RETRAINS %0d and LINK_DOWNS %0d, expected 3 and 0",
                                  d == 0 ? "A" : "B", retrains, downs));
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name);
    case (name)
      "bringup":        bringup(env);
      "gate_smoke":     gate_smoke(env);
      "saturate64":     saturate64(env);
      "mixed_len":      mixed_len(env);
      "groups":         groups(env);
      "prcltype":       prcltype(env);
      "egress_bp":      egress_bp(env);
      "credit_exhaust": credit_exhaust(env);
      "cont_mode":      cont_mode(env);
      "lane_skew":      lane_skew(env);
      "act_races":      act_races(env);
      "target1":        target1(env);
      "target3":        target3(env);
      "apb_regs":       apb_regs(env);
      "one_port_mix":   one_port_mix(env);
      "latency_idle":   latency_idle(env);
      "group_overflow": group_overflow(env);
      "group_credit_deadlock": group_credit_deadlock(env);
      "core_reset":     core_reset(env);
      "apb_reset":      apb_reset(env);
      "flit_errors_1e3": flit_errors(env, 1000, env.cfg.is_small ? 100000 : 30000, "flit_errors_1e3");
      "flit_errors_1e2": flit_errors(env, 10000, env.cfg.is_small ? 40000 : 12000, "flit_errors_1e2");
      "idle_window_ahead": idle_window_ahead(env);
      "replay_no_idle": replay_no_idle(env);
      "idle_errors":    idle_errors(env);
      "stuck_lane_midreplay": stuck_lane_midreplay(env);
      "window_full":    window_full(env);
      "dup_window_behind": dup_window_behind(env);
      "nak_in_replay_wrap": nak_in_replay_wrap(env);
      "nak_pipeline":   nak_pipeline(env);
      "retrain_replay": retrain_replay(env);
      "target2":        target2(env);
      "cont_replay":    cont_replay(env);
      "stuck_lane_training": stuck_lane_training(env);
      "too_many_failures": too_many_failures(env);
      "link_down_midpacket": link_down_midpacket(env);
      "train_timeout":  train_timeout(env);
      "far_reset":      far_reset(env);
      "retrain_traffic": retrain_traffic(env);
      default: begin
        bit found;
        snz_tb_port_tests::run(env, name, found);
        if (!found) snz_tb_reg_tests::run(env, name, found);
        if (!found) snz_tb_health_tests::run(env, name, found);
        if (!found) snz_tb_review_tests::run(env, name, found);
        if (!found) snz_tb_cov_tests::run(env, name, found);
        if (!found) snz_tb_fec_tests::run(env, name, found);
        if (!found) snz_tb_fec2_tests::run(env, name, found);
        if (!found) snz_tb_fec_infra_tests::run(env, name, found);
        if (!found) snz_tb_reset_tests::run(env, name, found);
        if (!found) snz_tb_log::fail({"unknown test ", name});
      end
    endcase
  endtask
endclass
