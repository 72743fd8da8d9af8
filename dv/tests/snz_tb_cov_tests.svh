// =============================================================================
// snz_tb_cov_tests.svh
// Tests for the cover points of the test plan
// =============================================================================

class snz_tb_cov_tests;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam bit [11:0] PORT_STATUS     = 12'h018;
  localparam bit [11:0] PORT_CTRL       = 12'h020;
  localparam bit [11:0] REPLAY_TIMEOUT  = 12'h030;
  localparam bit [11:0] PRBS_CLOCKS     = 12'h03C;
  localparam bit [11:0] TRAIN_TIMEOUT   = 12'h040;
  localparam bit [11:0] REPLAY_TIMEOUTS = 12'h118;
  localparam bit [11:0] LINK_DOWNS      = 12'h120;

  // ---------------------------------------------------------------------------
  // Replays of one flit, of a short burst and of a full window
  // ---------------------------------------------------------------------------
  // A burst from ingress 0 of die A on an idle link, its first data flit
  // corrupted once. Go-back-N sends the whole burst again.
  static task burst_replay(snz_tb_env env, int unsigned len, int unsigned count, string label);
    snz_tb_lane_monitor m;
    bit [7:0]           first;
    longint             data_start;
    longint             replays_start;
    longint             starts_start;
    longint             flits;
    m = env.lmon[0];
    env.traffic(len, len, 1, 0, 0);
    first         = m.next_seq;
    data_start    = m.data_new;
    replays_start = m.replays;
    starts_start  = m.replay_starts;
    m.corrupt_seq(first, 0);
    env.drv[0][0].pkt_limit += count;
    env.model.last_progress = snz_tb_cycle;
    env.drain(100000);
    flits = m.data_new - data_start;
    $display("MEASURE %s: burst of %0d data flit(s) from %0d, %0d replayed in %0d replay(s)", label, flits, first,
             m.replays - replays_start, m.replay_starts - starts_start);
    snz_tb_log::check(m.replay_starts - starts_start == 1 && m.replays - replays_start == flits,
                      $sformatf("%s: burst of %0d data flit(s) not replayed once and whole (%0d flits in %0d replays)",
                                label, flits, m.replays - replays_start, m.replay_starts - starts_start));
  endtask

  // Acknowledges lost while die A saturates its window, so the replay timer
  // sends the whole window again
  static task window_replay(snz_tb_env env);
    snz_tb_lane_monitor m;
    bit [31:0]          value;
    longint             timeouts_start;
    longint             starts_start;
    longint             replays_start;
    longint             start_cycle;
    longint             length;
    m = env.lmon[0];
    env.write_reg(0, REPLAY_TIMEOUT, 32'd300);
    env.read_reg(0, REPLAY_TIMEOUTS, value);
    timeouts_start = value;
    env.traffic(64, 64, 1, 0, 0);
    for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit = 64'd1_000_000_000;
    env.model.last_progress = snz_tb_cycle;
    env.clocks(2000);

    // Every flit from die B corrupted until the first replay starts
    starts_start  = m.replay_starts;
    replays_start = m.replays;
    env.lmon[1].corrupt_all = 1'b1;
    start_cycle = snz_tb_cycle;
    while (m.replay_starts == starts_start && snz_tb_cycle - start_cycle < 2000) env.clocks(1);
    env.lmon[1].corrupt_all = 1'b0;
    while (m.in_replay && snz_tb_cycle - start_cycle < 4000) env.clocks(1);
    length = m.replays - replays_start;
    $display("MEASURE window_replay: replay of %0d flits %0d clocks after the acknowledges stopped, window %0d",
             length, snz_tb_cycle - start_cycle, env.cfg.retry_depth);
    snz_tb_log::check(m.replay_starts == starts_start + 1 && length == env.cfg.retry_depth,
                      $sformatf("window_replay: %0d replay(s), first of %0d flits, expected one of %0d",
                                m.replay_starts - starts_start, length, env.cfg.retry_depth));
    env.clocks(3000);
    env.stop_traffic();
    env.drain(300000);
    env.read_reg(0, REPLAY_TIMEOUTS, value);
    snz_tb_log::check(value - timeouts_start == m.replay_starts - starts_start,
                      $sformatf("window_replay: REPLAY_TIMEOUTS rose by %0d, %0d replays on the lanes",
                                value - timeouts_start, m.replay_starts - starts_start));
    env.write_reg(0, REPLAY_TIMEOUT, 32'd512);
  endtask

  static task cov_replay_len(snz_tb_env env);
    env.bring_up();
    burst_replay(env, 16, 1, "cov_replay_len one packet");
    burst_replay(env, 64, 4, "cov_replay_len four packets");
    window_replay(env);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Link down from the PRBS step
  // ---------------------------------------------------------------------------
  // Die A's own PRBS time outlasts its training timeout, so every training
  // ends in LINK_DOWN from PRBS until the PRBS time is set back
  static task cov_prbs_down(snz_tb_env env);
    bit [31:0] value;
    longint    start_cycle;
    longint    runs;
    longint    length;
    env.reset(1'b0);
    env.write_reg(0, PRBS_CLOCKS, 32'd6000);
    env.write_reg(0, TRAIN_TIMEOUT, 32'd3000);
    for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;

    // First PRBS run A->B, from its seeds to the lanes going off
    start_cycle = snz_tb_cycle;
    while (!(env.lmon[0].prbs_runs != 0 && env.lmon[0].prbs_end >= env.lmon[0].prbs_start)
           && snz_tb_cycle - start_cycle < 60000) begin
      env.clocks(1);
    end
    length = env.lmon[0].prbs_end - env.lmon[0].prbs_start;
    runs   = env.lmon[0].prbs_runs;
    env.clocks(200);
    env.read_reg(0, LINK_DOWNS, value);
    $display("MEASURE cov_prbs_down: LINK_DOWNS %0d, PRBS run A->B of %0d clocks, %0d run(s)", value, length, runs);
    snz_tb_log::check(value != 0, "cov_prbs_down: no link down of die A after the PRBS run");
    snz_tb_log::check(runs >= 1 && length >= 3000 - 40 && length <= 3000 + 40,
                      $sformatf("cov_prbs_down: PRBS run A->B of %0d clocks, expected 3,000 within 40", length));

    env.write_reg(0, PRBS_CLOCKS, 32'd256);
    env.write_reg(0, TRAIN_TIMEOUT, 32'd100000);
    env.wait_link(300000);
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(100);
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Port reset of an ingress in ACTIVATE
  // ---------------------------------------------------------------------------
  // The upstream requests while the PHY is not ready, although CXSDEACTHINT
  // is high, so the port waits in ACTIVATE. A quarantine clear resets it,
  // and the upstream with it.
  static task cov_act_reset(snz_tb_env env);
    snz_tb_cxs_driver drv;
    bit [31:0]        value;
    int unsigned      p;
    env.reset(1'b0);
    p   = env.cfg.ports - 1;
    drv = env.drv[0][p];
    env.traffic(64, 64, 1, 0, 0);
    drv.pkt_limit = 20;
    drv.req       = 1'b1;
    drv.activations++;
    env.clocks(200);
    env.read_reg(0, PORT_STATUS, value);
    snz_tb_log::check(value[2*p+:2] == 2'd1 && env.ing_vif[0][p].activereq === 1'b1,
                      $sformatf("cov_act_reset: die A ingress %0d state %0d with the PHY not ready, expected ACTIVATE",
                                p, value[2*p+:2]));

    drv.hold_stop = 1'b1;
    fork
      env.write_reg(0, PORT_CTRL, 32'h10 << p);
      begin
        while (env.dif[0].ing_state[2*p+:2] != 2'd0) env.clocks(1);
        drv.clear();
      end
    join
    env.clocks(100);
    env.read_reg(0, PORT_STATUS, value);
    snz_tb_log::check(value[2*p+:2] == 2'd0 && env.ing_vif[0][p].activeack === 1'b0,
                      $sformatf("cov_act_reset: die A ingress %0d state %0d after the port reset, expected STOP",
                                p, value[2*p+:2]));

    drv.hold_stop = 1'b0;
    for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;
    env.wait_link(300000);
    env.add_packets(40);
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Continuous-data packets across link flits into a full far pool
  // ---------------------------------------------------------------------------
  // Every far egress holds back its grants, so each stream sends 512-byte
  // packets (32 slots, at least three link flits each) until its far pool is
  // full, then the grants resume
  static task cov_cont_full(snz_tb_env env);
    longint start_cycle;
    bit     full;
    env.reset(1'b0);
    env.set_cont_mode(4'((1 << env.cfg.ports) - 1));
    for (int d = 0; d < 2; d++) begin
      env.dif[d].phy_ready = 1'b1;
      for (int p = 0; p < env.cfg.ports; p++) env.rsp[d][p].cont_check = 1'b1;
    end
    env.wait_link(300000);

    env.traffic(512, 512, 1, 0, 0);
    env.backpressure(15, 0);
    env.add_packets(env.cfg.pool_slots / 32 + 4);
    start_cycle = snz_tb_cycle;
    full        = 1'b0;
    while (!full && snz_tb_cycle - start_cycle < 20000) begin
      env.clocks(100);
      env.model.last_progress = snz_tb_cycle;
      full = 1'b1;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) full &= env.lmon[d].max_outstanding[p] >= env.cfg.pool_slots - 31;
      end
    end
    env.clocks(500);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        $display("MEASURE cov_cont_full %s: far pool filled to %0d of %0d slots", env.model.stream_name(d, p),
                 env.lmon[d].max_outstanding[p], env.cfg.pool_slots);
        snz_tb_log::check(env.lmon[d].max_outstanding[p] >= env.cfg.pool_slots - 31,
                          $sformatf("cov_cont_full %s: far pool took only %0d of %0d slots", env.model.stream_name(d, p),
                                    env.lmon[d].max_outstanding[p], env.cfg.pool_slots));
      end
    end
    env.backpressure(15, 100);
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Credit return and flit in one clock
  // ---------------------------------------------------------------------------
  // The upstream of die A ingress 0 adds a CXSCRDRTN to eight of its flits
  // while it holds a further credit. Both use a credit, so no control error
  // is counted and the port still reaches STOP with every credit back.
  static task cov_return_flit(snz_tb_env env);
    snz_tb_cxs_driver drv;
    bit [31:0]        value;
    longint           ctrl_start;
    longint           start_cycle;
    int unsigned      done;
    env.bring_up();
    drv = env.drv[0][0];

    // Gaps between packets let the upstream gather credits
    env.traffic(64, 256, 1, 50, 20);
    env.add_packets(200);
    env.read_reg(0, 12'h208, value);
    ctrl_start = value;

    done        = 0;
    start_cycle = snz_tb_cycle;
    while (done < 8 && snz_tb_cycle - start_cycle < 20000) begin
      @(negedge env.dif[0].clk);
      #1;
      if (env.ing_vif[0][0].valid === 1'b1 && env.ing_vif[0][0].crdrtn === 1'b0 && drv.credits >= 1) begin
        env.ing_vif[0][0].crdrtn    = 1'b1;
        env.ing_vif[0][0].crdrtnchk = 1'b0;
        drv.credits--;
        drv.returns_sent++;
        done++;
        env.clocks(50);
      end
    end
    snz_tb_log::check(done == 8, $sformatf("cov_return_flit: %0d of 8 returns sent with a flit", done));
    env.drain(300000);

    drv.idle_deact = 50;
    start_cycle    = snz_tb_cycle;
    while ((env.ing_vif[0][0].activeack !== 1'b0 || drv.credits != 0) && snz_tb_cycle - start_cycle < 5000) begin
      env.clocks(1);
    end
    snz_tb_log::check(env.ing_vif[0][0].activeack === 1'b0 && drv.credits == 0,
                      $sformatf("cov_return_flit: die A ingress 0 not in STOP within 5,000 clocks (%0d credits out)",
                                drv.credits));
    drv.idle_deact = 0;
    env.read_reg(0, 12'h208, value);
    snz_tb_log::check(value == ctrl_start,
                      $sformatf("cov_return_flit: die A ING_CTRL_PARITY[0] rose by %0d", value - ctrl_start));
    env.add_packets(20);
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Fatal link error: a flit with a good CRC and 15 slots
  // ---------------------------------------------------------------------------
  // Each lane A->B is delayed by a bit offset, so the PHY flip of received
  // word bit 0 lands on a chosen bit of the transmitted lane word. A full
  // data flit gets its slot count bit 0 flipped (14 becomes 15), and further
  // flipped bits, found by Gaussian elimination over the CRC, keep its CRC
  // good. Each physical lane offers one bit per lane word.
  static function int unsigned lane_bit(int unsigned lane);
    return lane == 0 ? 0 : (13 * lane + 5) % 32;
  endfunction

  // Flit bits that the PHY can flip, slot count bit 0 first
  static function void flip_candidates(snz_tb_env env, output int unsigned bits [$], output int unsigned beats [$],
                                       output int unsigned lanes [$]);
    bits.delete();
    beats.delete();
    lanes.delete();
    for (int unsigned k = 0; k < env.cfg.beats; k++) begin
      for (int unsigned l = 0; l < env.cfg.data_lanes; l++) begin
        bits.push_back(512 * k + 32 * l + lane_bit(env.lmon[0].used[l]));
        beats.push_back(k);
        lanes.push_back(l);
      end
    end
  endfunction

  // CRC change of one flipped flit bit: zlib's CRC is affine in the message
  // bits, and a bit of the stored CRC changes only itself
  static function bit [31:0] crc_change(int unsigned flit_bit);
    bit [2015:0] one;
    if (flit_bit >= 2016) return 32'h1 << (flit_bit - 2016);
    one           = '0;
    one[flit_bit] = 1'b1;
    return snz_tb_crc32(one) ^ snz_tb_crc32('0);
  endfunction

  // Candidates other than the first whose CRC changes cancel the first one
  static function bit solve_flips(int unsigned bits [$], output bit [127:0] chosen);
    bit [31:0]  basis [32];
    bit [127:0] combo [32];
    bit         have [32];
    bit [31:0]  target;
    bit [127:0] used;
    for (int b = 0; b < 32; b++) have[b] = 1'b0;
    for (int i = 1; i < bits.size(); i++) begin
      bit [31:0]  vec;
      bit [127:0] mix;
      vec    = crc_change(bits[i]);
      mix    = '0;
      mix[i] = 1'b1;
      for (int b = 31; b >= 0; b--) begin
        if (!vec[b]) continue;
        if (!have[b]) begin
          basis[b] = vec;
          combo[b] = mix;
          have[b]  = 1'b1;
          break;
        end
        vec ^= basis[b];
        mix ^= combo[b];
      end
    end
    target = crc_change(bits[0]);
    used   = '0;
    used[0] = 1'b1;
    for (int b = 31; b >= 0; b--) begin
      if (!target[b]) continue;
      if (!have[b]) return 1'b0;
      target ^= basis[b];
      used   ^= combo[b];
    end
    chosen = used;
    return 1'b1;
  endfunction

  static function void schedule_flip(snz_tb_env env, longint cycle, int unsigned lane);
    int unsigned slot;
    slot = env.pif[0].flip_count;
    for (int unsigned i = 0; i < env.pif[0].flip_count; i++) begin
      if (env.pif[0].flip_cycle[i] + 600 < cycle) begin
        slot = i;
        break;
      end
    end
    if (slot == env.pif[0].flip_count) env.pif[0].flip_count++;
    env.pif[0].flip_cycle[slot] = cycle;
    env.pif[0].flip_lane[slot]  = lane;
  endfunction

  static task cov_fatal(snz_tb_env env);
    int unsigned bits [$];
    int unsigned beats [$];
    int unsigned lanes [$];
    bit [127:0]  chosen;
    bit [2047:0] window;
    bit [31:0]   value;
    longint      window_time;
    longint      start_cycle;
    longint      downs;
    longint      hit_cycle;
    int unsigned flips;
    bit          found;
    bit          up;

    for (int l = 0; l < env.cfg.phys_lanes; l++) begin
      env.pif[0].delay_bits[l] = 32 * env.phy_delay + (32 - lane_bit(l)) % 32;
    end
    env.bring_up();
    flip_candidates(env, bits, beats, lanes);
    snz_tb_log::check(bits[0] == 0, $sformatf("cov_fatal: first flippable bit is flit bit %0d, not slot count bit 0",
                                              bits[0]));
    snz_tb_log::check(solve_flips(bits, chosen), "cov_fatal: no set of flippable bits keeps the CRC good");
    flips = 0;
    for (int i = 0; i < bits.size(); i++) if (chosen[i]) flips++;
    snz_tb_log::info($sformatf("cov_fatal: %0d flipped bits per flit keep the CRC good", flips));

    env.link_down_ok = 1'b1;
    env.traffic(64, 64, 1, 0, 0);
    for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit = 64'd1_000_000_000;
    env.model.last_progress = snz_tb_cycle;
    env.clocks(2000);

    // The first full data flit A->B after this point
    downs       = env.down_events[1];
    start_cycle = snz_tb_cycle;
    found       = 1'b0;
    window      = '0;
    window_time = 0;
    while (!found && snz_tb_cycle - start_cycle < 20000) begin
      longint      now;
      int unsigned beat;
      env.clocks(1);
      now  = snz_tb_cycle;
      beat = int'((now - env.lmon[0].phase) % env.cfg.beats);
      if (beat == 0) begin
        window      = '0;
        window_time = now;
      end
      for (int l = 0; l < env.cfg.data_lanes; l++) begin
        window[512*beat+32*l+:32] = env.pif[0].tx[env.lmon[0].used[l]];
      end
      if (beat == env.cfg.beats - 1 && window[3:0] == 4'd14 && snz_tb_crc32(window[2015:0]) == window[2047:2016]) begin
        found     = 1'b1;
        hit_cycle = window_time;
        for (int i = 0; i < bits.size(); i++) begin
          if (chosen[i]) schedule_flip(env, window_time + beats[i], env.lmon[0].used[lanes[i]]);
        end
      end
    end
    snz_tb_log::check(found, "cov_fatal: no data flit of 14 slots A->B in 20,000 clocks");
    snz_tb_log::info($sformatf("cov_fatal: flit of clock %0d sent to die B with 15 slots and a good CRC", hit_cycle));

    // Die B takes the link down, and die A follows
    start_cycle = snz_tb_cycle;
    while (env.down_events[1] == downs && snz_tb_cycle - start_cycle < 2000) env.clocks(1);
    snz_tb_log::check(env.down_events[1] != downs,
                      $sformatf("cov_fatal: die B kept the link up %0d clocks after the flit", snz_tb_cycle - hit_cycle));
    env.wait_relink(300000, up);
    env.read_reg(1, 12'h050, value);
    snz_tb_log::check(value[3] == 1'b1, $sformatf("cov_fatal: die B IRQ_STATUS %08x, fatal not set", value));
    env.read_reg(0, 12'h050, value);
    snz_tb_log::check(value[3] == 1'b0, $sformatf("cov_fatal: die A IRQ_STATUS %08x, fatal set", value));
    env.read_reg(1, LINK_DOWNS, value);
    snz_tb_log::check(value != 0, "cov_fatal: die B LINK_DOWNS 0 after the fatal error");

    env.clocks(2000);
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "cov_replay_len": cov_replay_len(env);
      "cov_prbs_down":  cov_prbs_down(env);
      "cov_act_reset":  cov_act_reset(env);
      "cov_fatal":      cov_fatal(env);
      "cov_cont_full":  cov_cont_full(env);
      "cov_return_flit": cov_return_flit(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
