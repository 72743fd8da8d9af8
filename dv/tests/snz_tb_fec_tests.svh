// =============================================================================
// snz_tb_fec_tests.svh
// Top-level tests of FEC mode, correction and selective replay
// =============================================================================

typedef class snz_tb_tests;
typedef class snz_tb_reg_tests;

class snz_tb_fec_tests;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The link counters sit at 0x100 + 4i, CRC_ERRORS first and
  // LANE_CORRECTION_RUNS last
  localparam int unsigned COUNTERS          = 19;
  localparam int unsigned LANES             = 64;
  localparam int unsigned SEQ_MOD           = 512;

  localparam bit [11:0]   BUILD             = 12'h004;
  localparam bit [11:0]   REPLAY_TIMEOUT    = 12'h030;
  localparam bit [11:0]   NAK_TIMEOUT       = 12'h034;
  localparam bit [11:0]   RETRAIN_THRESHOLD = 12'h038;
  localparam bit [11:0]   BAD_THRESHOLD     = 12'h044;
  localparam bit [11:0]   LANE_THRESHOLD    = 12'h048;
  localparam bit [11:0]   IRQ_STATUS        = 12'h050;
  localparam bit [11:0]   IRQ_ENABLE        = 12'h054;
  localparam bit [11:0]   COUNTER_BASE      = 12'h100;
  localparam bit [11:0]   SYMBOLS_BASE      = 12'h500;

  localparam int unsigned CRC_ERRORS        = 0;
  localparam int unsigned SEQ_ERRORS        = 1;
  localparam int unsigned DUPLICATES        = 2;
  localparam int unsigned NAKS_SENT         = 3;
  localparam int unsigned NAKS_RECEIVED     = 4;
  localparam int unsigned REPLAYS           = 5;
  localparam int unsigned REPLAY_TIMEOUTS   = 6;
  localparam int unsigned RETRAINS          = 7;
  localparam int unsigned LINK_DOWNS        = 8;
  localparam int unsigned BAD_FLIT_RUNS     = 9;
  localparam int unsigned CORRECTED_FLITS   = 10;
  localparam int unsigned UNCORRECTABLE     = 11;
  localparam int unsigned BAD_AFTER         = 12;
  localparam int unsigned SEL_NAKS_SENT     = 13;
  localparam int unsigned SEL_NAKS_RECEIVED = 14;
  localparam int unsigned NAKS_DROPPED      = 15;
  localparam int unsigned FLITS_REPLAYED    = 16;
  localparam int unsigned MODE_MISMATCHES   = 17;
  localparam int unsigned LANE_RUNS         = 18;

  localparam bit [31:0]   IRQ_LINK_UP       = 32'h0000_0001;
  localparam bit [31:0]   IRQ_MODE_MISMATCH = 32'h0000_0080;
  localparam bit [31:0]   IRQ_LANE_RUN      = 32'h1000_0000;
  localparam bit [31:0]   LANE_DEFAULT      = 32'd256;
  localparam bit [31:0]   RETRAIN_DEFAULT   = 32'd4;
  localparam bit [31:0]   TIMEOUT_DEFAULT   = 32'd512;

  typedef bit [COUNTERS-1:0][31:0] counters_t;
  typedef bit [LANES-1:0][31:0]    symbols_t;

  static string counter_names [COUNTERS] = '{
    "CRC_ERRORS", "SEQ_ERRORS", "DUPLICATES", "NAKS_SENT", "NAKS_RECEIVED", "REPLAYS",
    "REPLAY_TIMEOUTS", "RETRAINS", "LINK_DOWNS", "BAD_FLIT_RUNS", "CORRECTED_FLITS",
    "UNCORRECTABLE_FLITS", "BAD_AFTER_CORRECTION", "SELECTIVE_NAKS_SENT",
    "SELECTIVE_NAKS_RECEIVED", "NAKS_DROPPED", "FLITS_REPLAYED", "MODE_MISMATCHES",
    "LANE_CORRECTION_RUNS"
  };

  static function string die_name(int unsigned d);
    return d == 0 ? "A" : "B";
  endfunction

  static function bit [11:0] counter_addr(int unsigned index);
    return 12'(COUNTER_BASE + 4 * index);
  endfunction

  // ---------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------
  static task read_counters(snz_tb_env env, int unsigned d, output counters_t value);
    bit [31:0] word;
    for (int i = 0; i < COUNTERS; i++) begin
      env.read_reg(d, counter_addr(i), word);
      value[i] = word;
    end
  endtask

  static task read_symbols(snz_tb_env env, int unsigned d, output symbols_t value);
    bit [31:0] word;
    for (int l = 0; l < LANES; l++) begin
      env.read_reg(d, 12'(SYMBOLS_BASE + 4 * l), word);
      value[l] = word;
    end
  endtask

  static task read_both(snz_tb_env env, output counters_t value [2]);
    counters_t a;
    counters_t b;
    fork
      read_counters(env, 0, a);
      read_counters(env, 1, b);
    join
    value[0] = a;
    value[1] = b;
  endtask

  static function void expect_delta(counters_t now, counters_t base, int unsigned d, int unsigned index,
                                    longint expected, string label);
    longint delta;
    delta = longint'(now[index]) - longint'(base[index]);
    snz_tb_log::check(delta == expected, $sformatf("%s: die %s %s rose by %0d, expected %0d", label, die_name(d),
                                                   counter_names[index], delta, expected));
  endfunction

  static function longint delta_of(counters_t now, counters_t base, int unsigned index);
    return longint'(now[index]) - longint'(base[index]);
  endfunction

  static task write_both(snz_tb_env env, bit [11:0] addr, bit [31:0] value, string label);
    bit [31:0] readback;
    for (int d = 0; d < 2; d++) begin
      env.write_reg(d, addr, value);
      env.read_reg(d, addr, readback);
      snz_tb_log::check(readback == value, $sformatf("%s: die %s register 0x%03x reads %0d after writing %0d", label,
                                                     die_name(d), addr, readback, value));
    end
  endtask

  // Logical lane of symbol j in every codeword
  static function int unsigned symbol_lane(snz_tb_env env, int unsigned symbol);
    return env.cfg.is_small ? symbol % 16 : symbol;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence numbers and waits
  // ---------------------------------------------------------------------------
  static function int unsigned next_seq(snz_tb_env env, int unsigned d);
    return env.lmon[d].fec_next % SEQ_MOD;
  endfunction

  static function int unsigned seq_add(int unsigned seq, int unsigned step);
    return (seq + step) % SEQ_MOD;
  endfunction

  // Clocks with the watchdog told that the wait is intended
  static task idle_clocks(snz_tb_env env, longint count);
    repeat ((count + 15) / 16) begin
      env.clocks(16);
      env.model.last_progress = snz_tb_cycle;
    end
  endtask

  // Bad flits placed by the lane monitor of direction d
  static function longint bad_flits(snz_tb_env env, int unsigned d);
    return env.lmon[d].fec_bad_data + env.lmon[d].fec_bad_idle;
  endfunction

  static task wait_bad(snz_tb_env env, int unsigned d, longint target, longint timeout, string label);
    longint start_cycle;
    start_cycle = snz_tb_cycle;
    while (bad_flits(env, d) < target && snz_tb_cycle - start_cycle < timeout) env.clocks(4);
    snz_tb_log::check(bad_flits(env, d) >= target,
                      $sformatf("%s %s: %0d bad flits placed within %0d clocks, expected %0d", label,
                                env.lmon[d].name, bad_flits(env, d), timeout, target));
  endtask

  static task wait_corrected(snz_tb_env env, int unsigned d, longint target, longint timeout, string label);
    longint start_cycle;
    start_cycle = snz_tb_cycle;
    while (env.lmon[d].fec_corrected_inj < target && snz_tb_cycle - start_cycle < timeout) env.clocks(1);
    snz_tb_log::check(env.lmon[d].fec_corrected_inj >= target,
                      $sformatf("%s %s: %0d symbol errors placed within %0d clocks, expected %0d", label,
                                env.lmon[d].name, env.lmon[d].fec_corrected_inj, timeout, target));
  endtask

  // Waits until the transmitter of direction d reaches sequence numbers
  // low to high - 1
  static task wait_seq_range(snz_tb_env env, int unsigned d, int unsigned low, int unsigned high, longint timeout,
                             string label);
    longint start_cycle;
    bit     reached;
    start_cycle = snz_tb_cycle;
    reached      = 1'b0;
    while (!reached && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(1);
      reached = next_seq(env, d) >= low && next_seq(env, d) < high;
    end
    snz_tb_log::check(reached, $sformatf("%s %s: sequence %0d to %0d not reached within %0d clocks", label,
                                        env.lmon[d].name, low, high - 1, timeout));
  endtask

  static function void saturate(snz_tb_env env, bit both);
    env.traffic(64, 64, 1, 0, 0);
    for (int d = 0; d < (both ? 2 : 1); d++) begin
      for (int p = 0; p < env.cfg.ports; p++) env.drv[d][p].pkt_limit = 64'd1_000_000_000;
    end
    env.model.last_progress = snz_tb_cycle;
  endfunction

  static function void expect_fec_build(snz_tb_env env, string label);
    snz_tb_log::check(env.cfg.fec && env.cfg.fec_far, $sformatf("%s: needs FEC = 1 on both dies", label));
  endfunction

  static function void expect_no_retrain(snz_tb_env env, counters_t now [2], string label);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(now[d][RETRAINS] == 0 && now[d][LINK_DOWNS] == 0 && env.lmon[d].data_breaks == 0,
                        $sformatf("%s: die %s RETRAINS %0d, LINK_DOWNS %0d, %0d break(s) in data on %s, expected none",
                                  label, die_name(d), now[d][RETRAINS], now[d][LINK_DOWNS],
                                  env.lmon[d].data_breaks, env.lmon[d].name));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bring-up and reset values
  // ---------------------------------------------------------------------------
  // Registers are read with the PHY held not ready, then again after traffic
  // on every port of a clean link
  static task fec_bringup(snz_tb_env env);
    counters_t c [2];
    symbols_t  s [2];
    bit [31:0] value;
    bit [31:0] build_expected;
    string     label;
    label = "fec_bringup";
    expect_fec_build(env, label);
    build_expected = {8'(snz_tb_reg_tests::build_value(env) >> 24), env.cfg.is_small ? 24'h011023 : 24'h044042};

    // Reset values
    env.reset(1'b0);
    for (int d = 0; d < 2; d++) begin
      env.read_reg(d, BUILD, value);
      snz_tb_log::check(value == build_expected, $sformatf("%s: die %s BUILD reads %08x, expected %08x", label,
                                                           die_name(d), value, build_expected));
      env.read_reg(d, LANE_THRESHOLD, value);
      snz_tb_log::check(value == LANE_DEFAULT, $sformatf("%s: die %s LANE_CORRECTION_THRESHOLD reads %0d at reset",
                                                         label, die_name(d), value));
      env.read_reg(d, IRQ_STATUS, value);
      snz_tb_log::check(value == 0, $sformatf("%s: die %s IRQ_STATUS reads %08x at reset", label, die_name(d), value));
      read_counters(env, d, c[d]);
      read_symbols(env, d, s[d]);
      for (int i = 0; i < COUNTERS; i++) begin
        snz_tb_log::check(c[d][i] == 0, $sformatf("%s: die %s %s reads %0d at reset", label, die_name(d),
                                                  counter_names[i], c[d][i]));
      end
      for (int l = 0; l < LANES; l++) begin
        snz_tb_log::check(s[d][l] == 0, $sformatf("%s: die %s CORRECTED_SYMBOLS[%0d] reads %0d at reset", label,
                                                  die_name(d), l, s[d][l]));
      end
    end

    // Training and traffic on every port
    for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;
    env.wait_link(300000);
    for (int d = 0; d < 2; d++) snz_tb_tests::expect_map(env, d, '0, label);
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(env.cfg.is_small ? 150 : 250);
    env.drain(300000);

    // A clean link counts nothing
    for (int d = 0; d < 2; d++) begin
      read_counters(env, d, c[d]);
      read_symbols(env, d, s[d]);
      for (int i = 0; i < COUNTERS; i++) begin
        snz_tb_log::check(c[d][i] == 0, $sformatf("%s: die %s %s reads %0d on a clean link", label, die_name(d),
                                                  counter_names[i], c[d][i]));
      end
      for (int l = 0; l < LANES; l++) begin
        snz_tb_log::check(s[d][l] == 0, $sformatf("%s: die %s CORRECTED_SYMBOLS[%0d] reads %0d on a clean link",
                                                  label, die_name(d), l, s[d][l]));
      end
      env.read_reg(d, IRQ_STATUS, value);
      snz_tb_log::check(value == IRQ_LINK_UP, $sformatf("%s: die %s IRQ_STATUS reads %08x on a clean link, expected %08x",
                                                        label, die_name(d), value, IRQ_LINK_UP));
      snz_tb_log::check(env.lmon[d].data_new != 0 && env.lmon[d].replays == 0,
                        $sformatf("%s %s: %0d data flits, %0d replayed", label, env.lmon[d].name,
                                  env.lmon[d].data_new, env.lmon[d].replays));
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Corrections
  // ---------------------------------------------------------------------------
  // One symbol error at a time in each direction, every codeword and symbol
  // in a seed-shuffled order, on whatever flit comes next
  static task fec_symbol_sweep(snz_tb_env env);
    int unsigned order [$];
    longint      tally [2][LANES];
    longint      placed [2];
    counters_t   base [2];
    counters_t   c [2];
    symbols_t    s [2];
    bit [31:0]   flits_prev [2];
    bit [31:0]   lane_prev [2];
    string       label;
    label = "fec_symbol_sweep";
    expect_fec_build(env, label);
    env.bring_up();
    env.traffic(4, 512, 2, 30, 20);
    env.add_packets(64'd1_000_000_000);
    read_both(env, base);
    for (int d = 0; d < 2; d++) begin
      placed[d]     = env.lmon[d].fec_corrected_inj;
      flits_prev[d] = base[d][CORRECTED_FLITS];
      for (int l = 0; l < LANES; l++) tally[d][l] = 0;
    end
    for (int i = 0; i < 4 * 64; i++) order.push_back(i);
    order.shuffle();

    foreach (order[k]) begin
      int unsigned codeword;
      int unsigned symbol;
      int unsigned lane;
      codeword = order[k] / 64;
      symbol   = order[k] % 64;
      lane     = symbol_lane(env, symbol);
      for (int d = 0; d < 2; d++) begin
        env.read_reg(1 - d, 12'(SYMBOLS_BASE + 4 * lane), lane_prev[d]);
        env.lmon[d].symbol_error(codeword, symbol, 8'(env.rng.range(1, 255)), FLIT_ANY);
        placed[d]++;
      end
      for (int d = 0; d < 2; d++) wait_corrected(env, d, placed[d], 2000, label);
      idle_clocks(env, 2 * env.phy_delay + 64);
      for (int d = 0; d < 2; d++) begin
        bit [31:0] flits_now;
        bit [31:0] lane_now;
        tally[d][lane]++;
        env.read_reg(1 - d, counter_addr(CORRECTED_FLITS), flits_now);
        env.read_reg(1 - d, 12'(SYMBOLS_BASE + 4 * lane), lane_now);
        snz_tb_log::check(flits_now == flits_prev[d] + 1 && lane_now == lane_prev[d] + 1,
                          $sformatf("%s %s: codeword %0d symbol %0d, die %s CORRECTED_FLITS %0d -> %0d, CORRECTED_SYMBOLS[%0d] %0d -> %0d, expected each up by one",
                                    label, env.lmon[d].name, codeword, symbol, die_name(1 - d), flits_prev[d],
                                    flits_now, lane, lane_prev[d], lane_now));
        flits_prev[d] = flits_now;
      end
    end

    env.stop_traffic();
    env.drain(300000);
    read_both(env, c);
    for (int d = 0; d < 2; d++) begin
      int unsigned r;
      r = 1 - d;
      read_symbols(env, r, s[r]);
      expect_delta(c[r], base[r], r, CORRECTED_FLITS, 4 * 64, label);
      foreach (counter_names[i]) begin
        if (i != CORRECTED_FLITS) expect_delta(c[r], base[r], r, i, 0, label);
      end
      for (int l = 0; l < LANES; l++) begin
        snz_tb_log::check(s[r][l] == tally[d][l], $sformatf("%s: die %s CORRECTED_SYMBOLS[%0d] reads %0d, %0d placed",
                                                            label, die_name(r), l, s[r][l], tally[d][l]));
        snz_tb_log::check(env.lmon[d].fec_corrected_lane[l] == tally[d][l],
                          $sformatf("%s %s: monitor placed %0d corrections on lane %0d, the test %0d", label,
                                    env.lmon[d].name, env.lmon[d].fec_corrected_lane[l], l, tally[d][l]));
      end
      snz_tb_log::check(env.lmon[d].replays == 0 && bad_flits(env, d) == 0,
                        $sformatf("%s %s: %0d flits replayed, %0d made bad", label, env.lmon[d].name,
                                  env.lmon[d].replays, bad_flits(env, d)));
    end
    expect_no_retrain(env, c, label);
    env.final_checks();
  endtask

  // Two symbol errors in one codeword of chosen data flits, one round trip
  // and more apart
  static task fec_two_symbols(snz_tb_env env);
    int unsigned count;
    counters_t   base [2];
    counters_t   c [2];
    symbols_t    s;
    string       label;
    label = "fec_two_symbols";
    expect_fec_build(env, label);
    count = 12;
    env.bring_up();
    env.traffic(64, 512, 2, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(1000);
    read_both(env, base);
    for (int n = 0; n < int'(count); n++) begin
      for (int d = 0; d < 2; d++) begin
        int unsigned codeword;
        int unsigned first;
        int unsigned second;
        codeword = env.rng.range(0, 3);
        first    = env.rng.range(0, 63);
        second   = (first + env.rng.range(1, 63)) % 64;
        env.lmon[d].two_symbols(codeword, first, second, FLIT_DATA);
      end
      for (int d = 0; d < 2; d++) wait_bad(env, d, n + 1, 5000, label);
      env.clocks(1500);
    end
    env.stop_traffic();
    env.drain(300000);

    read_both(env, c);
    for (int d = 0; d < 2; d++) begin
      int unsigned r;
      r = 1 - d;
      read_symbols(env, r, s);
      $display("MEASURE %s %s: %0d bad data flits, %0d uncorrectable, %0d bad after correction, %0d flits replayed",
               label, env.lmon[d].name, env.lmon[d].fec_bad_data, delta_of(c[r], base[r], UNCORRECTABLE),
               delta_of(c[r], base[r], BAD_AFTER), delta_of(c[d], base[d], FLITS_REPLAYED));
      snz_tb_log::check(env.lmon[d].fec_bad_data == count && env.lmon[d].fec_bad_idle == 0,
                        $sformatf("%s %s: %0d data and %0d idle flits made bad, expected %0d data flits", label,
                                  env.lmon[d].name, env.lmon[d].fec_bad_data, env.lmon[d].fec_bad_idle, count));
      // The outcome of each bad flit and its wrongly corrected symbols follow
      // from the testbench's decoder
      expect_delta(c[r], base[r], r, UNCORRECTABLE, env.lmon[d].fec_bad_uncorrectable, label);
      expect_delta(c[r], base[r], r, BAD_AFTER, env.lmon[d].fec_bad_after_correction, label);
      for (int l = 0; l < LANES; l++) begin
        snz_tb_log::check(s[l] == env.lmon[d].fec_corrected_lane[l],
                          $sformatf("%s: die %s CORRECTED_SYMBOLS[%0d] reads %0d, the decoder model gives %0d", label,
                                    die_name(r), l, s[l], env.lmon[d].fec_corrected_lane[l]));
      end
      expect_delta(c[r], base[r], r, CRC_ERRORS, count, label);
      expect_delta(c[r], base[r], r, CORRECTED_FLITS, 0, label);
      expect_delta(c[r], base[r], r, SEQ_ERRORS, count, label);
      expect_delta(c[r], base[r], r, SEL_NAKS_SENT, count, label);
      expect_delta(c[r], base[r], r, DUPLICATES, 0, label);
      expect_delta(c[r], base[r], r, BAD_FLIT_RUNS, 0, label);
      expect_delta(c[d], base[d], d, SEL_NAKS_RECEIVED, count, label);
      expect_delta(c[d], base[d], d, REPLAYS, count, label);
      expect_delta(c[d], base[d], d, FLITS_REPLAYED, count, label);
      expect_delta(c[d], base[d], d, REPLAY_TIMEOUTS, 0, label);
      expect_delta(c[d], base[d], d, NAKS_DROPPED, 0, label);
      snz_tb_log::check(env.lmon[d].replays == count,
                        $sformatf("%s %s: %0d replay flits on the wire for %0d bad data flits", label, env.lmon[d].name,
                                  env.lmon[d].replays, count));
    end
    expect_no_retrain(env, c, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Losses
  // ---------------------------------------------------------------------------
  // Finding 16: three lost data flits reached one round trip, each direction,
  // five times. Only the first run starts at the oldest unacknowledged flit.
  static task fec_losses_one_trip(snz_tb_env env);
    counters_t base [2];
    counters_t c [2];
    longint    bad0 [2];
    string     label;
    label = "fec_losses_one_trip";
    expect_fec_build(env, label);
    env.bring_up();
    write_both(env, RETRAIN_THRESHOLD, 3, label);
    saturate(env, 1'b1);
    env.clocks(1500);
    for (int round = 0; round < 5; round++) begin
      for (int d = 0; d < 2; d++) begin
        int unsigned first;
        string       round_label;
        round_label = $sformatf("%s round %0d %s", label, round, env.lmon[d].name);
        read_both(env, base);
        bad0[d] = bad_flits(env, d);
        first   = seq_add(next_seq(env, d), 16);
        env.lmon[d].lose_data(first, 0);
        env.lmon[d].lose_data(seq_add(first, 6), 0);
        env.lmon[d].lose_data(seq_add(first, 13), 0);
        wait_bad(env, d, bad0[d] + 3, 5000, round_label);
        env.clocks(2000);
        read_both(env, c);
        expect_delta(c[1-d], base[1-d], 1 - d, CRC_ERRORS, 3, round_label);
        expect_delta(c[1-d], base[1-d], 1 - d, SEQ_ERRORS, 3, round_label);
        expect_delta(c[1-d], base[1-d], 1 - d, SEL_NAKS_SENT, 3, round_label);
        expect_delta(c[1-d], base[1-d], 1 - d, DUPLICATES, 0, round_label);
        expect_delta(c[d], base[d], d, SEL_NAKS_RECEIVED, 3, round_label);
        expect_delta(c[d], base[d], d, REPLAYS, 3, round_label);
        expect_delta(c[d], base[d], d, FLITS_REPLAYED, 3, round_label);
        expect_delta(c[d], base[d], d, REPLAY_TIMEOUTS, 0, round_label);
        expect_no_retrain(env, c, round_label);
      end
    end
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // One data flit lost A->B, and with it the flit that carries its NAK run
  // (kind 0) or its first replay (kind 1). Data runs A->B only, so B sends
  // idle flits unless it replays. Kind 2 loses only idle flits each way.
  static task fec_lost(snz_tb_env env, int unsigned kind);
    counters_t base [2];
    counters_t c [2];
    bit [31:0] value;
    longint    bad0 [2];
    string     label;
    label = kind == 0 ? "fec_lost_nak" : kind == 1 ? "fec_lost_replay" : "fec_lost_idle";
    expect_fec_build(env, label);
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      env.read_reg(d, RETRAIN_THRESHOLD, value);
      snz_tb_log::check(value == RETRAIN_DEFAULT, $sformatf("%s: die %s RETRAIN_THRESHOLD reads %0d", label,
                                                            die_name(d), value));
    end
    // Light traffic both ways leaves idle flits between data flits
    if (kind == 2) begin
      env.traffic(16, 128, 1, 100, 64);
      env.add_packets(64'd1_000_000_000);
    end else begin
      env.traffic(64, 512, 1, 20, 8);
      for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit = 64'd1_000_000_000;
      env.model.last_progress = snz_tb_cycle;
    end
    env.clocks(1500);

    for (int round = 0; round < 3; round++) begin
      string round_label;
      round_label = $sformatf("%s round %0d", label, round);
      read_both(env, base);
      for (int d = 0; d < 2; d++) bad0[d] = bad_flits(env, d);
      if (kind == 2) begin
        for (int d = 0; d < 2; d++) env.lmon[d].lose_next(FLIT_IDLE, 2);
        for (int d = 0; d < 2; d++) wait_bad(env, d, bad0[d] + 2, 5000, round_label);
      end else begin
        int unsigned seq;
        seq = seq_add(next_seq(env, 0), 8);
        if (kind == 0) env.lmon[1].lose_next(FLIT_NAK, 1);
        else env.lmon[0].lose_data(seq, 1);
        env.lmon[0].lose_data(seq, 0);
        wait_bad(env, 0, bad0[0] + (kind == 1 ? 2 : 1), 10000, round_label);
        if (kind == 0) wait_bad(env, 1, bad0[1] + 1, 10000, round_label);
      end
      idle_clocks(env, 4000);
      read_both(env, c);

      if (kind == 2) begin
        // No run, no NAK, no replay
        for (int d = 0; d < 2; d++) begin
          expect_delta(c[1-d], base[1-d], 1 - d, CRC_ERRORS, 2, round_label);
          expect_delta(c[1-d], base[1-d], 1 - d, SEQ_ERRORS, 0, round_label);
          expect_delta(c[1-d], base[1-d], 1 - d, SEL_NAKS_SENT, 0, round_label);
          expect_delta(c[d], base[d], d, REPLAYS, 0, round_label);
          expect_delta(c[d], base[d], d, FLITS_REPLAYED, 0, round_label);
          expect_delta(c[d], base[d], d, REPLAY_TIMEOUTS, 0, round_label);
          snz_tb_log::check(env.lmon[d].replays == 0, $sformatf("%s %s: %0d flits replayed", round_label,
                                                                env.lmon[d].name, env.lmon[d].replays));
        end
      end else begin
        longint replayed;
        longint lost_copies;
        lost_copies = kind == 1 ? 2 : 1;
        replayed    = delta_of(c[0], base[0], FLITS_REPLAYED);
        $display("MEASURE %s: %0d flits replayed, %0d replay timeouts, %0d NAK runs sent by B",
                 round_label, replayed, delta_of(c[0], base[0], REPLAY_TIMEOUTS),
                 delta_of(c[1], base[1], SEL_NAKS_SENT));
        expect_delta(c[1], base[1], 1, CRC_ERRORS, lost_copies, round_label);
        expect_delta(c[1], base[1], 1, SEQ_ERRORS, 1, round_label);
        expect_delta(c[0], base[0], 0, CRC_ERRORS, kind == 0 ? 1 : 0, round_label);
        expect_delta(c[0], base[0], 0, SEQ_ERRORS, 0, round_label);
        expect_delta(c[1], base[1], 1, FLITS_REPLAYED, 0, round_label);

        // The lost request or replay is recovered only by a timer
        snz_tb_log::check(delta_of(c[0], base[0], REPLAY_TIMEOUTS) >= 1 || delta_of(c[1], base[1], SEL_NAKS_SENT) >= 2,
                          $sformatf("%s: recovered with no replay timeout on A and %0d NAK run(s) from B",
                                    round_label, delta_of(c[1], base[1], SEL_NAKS_SENT)));
        snz_tb_log::check(delta_of(c[0], base[0], SEL_NAKS_RECEIVED)
                          == delta_of(c[1], base[1], SEL_NAKS_SENT) - (kind == 0 ? 1 : 0),
                          $sformatf("%s: die A received %0d NAK runs, die B sent %0d", round_label,
                                    delta_of(c[0], base[0], SEL_NAKS_RECEIVED), delta_of(c[1], base[1], SEL_NAKS_SENT)));

        // Every copy of the lost flit but the lost ones and the delivered one
        // is a duplicate
        snz_tb_log::check(replayed >= lost_copies, $sformatf("%s: %0d flits replayed", round_label, replayed));
        expect_delta(c[1], base[1], 1, DUPLICATES, replayed - lost_copies, round_label);
      end
      expect_no_retrain(env, c, round_label);
    end
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence wrap and window edge
  // ---------------------------------------------------------------------------
  // Runs across 511 in both directions, then a loss at e + RETRY_DEPTH - 1
  // A->B while e is held back by a lost flit and its lost replay
  static task fec_wrap(snz_tb_env env);
    int unsigned first [2];
    int unsigned count [2];
    int unsigned depth;
    int unsigned edge_seq;
    counters_t   base [2];
    counters_t   c [2];
    longint      bad0 [2];
    longint      replays0 [2];
    longint      full0;
    longint      replayed;
    string       label;
    label = "fec_wrap";
    expect_fec_build(env, label);
    depth    = env.cfg.retry_depth;
    first[0] = 509;
    count[0] = 5;
    first[1] = 511;
    count[1] = 2;
    env.bring_up();
    saturate(env, 1'b1);

    // Run 509 to 1 A->B, then 511 to 0 B->A, one direction at a time so that
    // no NAK run rides on a lost flit
    for (int d = 0; d < 2; d++) begin
      bit whole;
      read_both(env, base);
      bad0[d]     = bad_flits(env, d);
      replays0[d] = env.lmon[d].replays;
      wait_seq_range(env, d, 400, 500, 20000, label);
      for (int k = 0; k < int'(count[d]); k++) env.lmon[d].lose_data(seq_add(first[d], k), 0);
      wait_bad(env, d, bad0[d] + count[d], 20000, label);
      env.clocks(2000);
      read_both(env, c);
      whole = 1'b0;
      foreach (env.lmon[1-d].nak_run_first[i]) begin
        if (env.lmon[1-d].nak_run_first[i] == first[d] && env.lmon[1-d].nak_run_count[i] == count[d]) whole = 1'b1;
      end
      snz_tb_log::check(whole, $sformatf("%s %s: no NAK run from %0d of %0d numbers seen, runs from %p of %p", label,
                                         env.lmon[1-d].name, first[d], count[d], env.lmon[1-d].nak_run_first,
                                         env.lmon[1-d].nak_run_count));
      expect_delta(c[1-d], base[1-d], 1 - d, SEQ_ERRORS, 1, label);
      expect_delta(c[1-d], base[1-d], 1 - d, CRC_ERRORS, count[d], label);
      expect_delta(c[1-d], base[1-d], 1 - d, DUPLICATES, 0, label);
      expect_delta(c[d], base[d], d, REPLAYS, 1, label);
      expect_delta(c[d], base[d], d, FLITS_REPLAYED, count[d], label);
      snz_tb_log::check(env.lmon[d].replays - replays0[d] == count[d],
                        $sformatf("%s %s: %0d replay flits on the wire for a run of %0d", label, env.lmon[d].name,
                                  env.lmon[d].replays - replays0[d], count[d]));
    end

    // Window edge: timers long enough that the window fills first
    env.write_reg(0, REPLAY_TIMEOUT, 1500);
    env.write_reg(1, NAK_TIMEOUT, 1500);
    read_both(env, base);
    bad0[0]  = bad_flits(env, 0);
    full0    = env.lmon[0].window_full_idles;
    edge_seq = seq_add(next_seq(env, 0), 16);
    env.lmon[0].lose_data(edge_seq, 0);
    env.lmon[0].lose_data(edge_seq, 1);
    env.lmon[0].lose_data(seq_add(edge_seq, depth - 1), 0);
    wait_bad(env, 0, bad0[0] + 3, 20000, label);
    idle_clocks(env, 4000);
    read_both(env, c);
    replayed = delta_of(c[0], base[0], FLITS_REPLAYED);
    $display("MEASURE %s: window edge at %0d, %0d idle flits at a full window, %0d flits replayed",
             label, seq_add(edge_seq, depth - 1), env.lmon[0].window_full_idles - full0, replayed);
    snz_tb_log::check(env.lmon[0].window_full_idles > full0,
                      $sformatf("%s: the window never filled before flit %0d", label, seq_add(edge_seq, depth - 1)));
    expect_delta(c[1], base[1], 1, SEQ_ERRORS, 2, label);
    expect_delta(c[1], base[1], 1, CRC_ERRORS, 3, label);
    snz_tb_log::check(replayed >= 3, $sformatf("%s: %0d flits replayed at the window edge", label, replayed));
    expect_delta(c[1], base[1], 1, DUPLICATES, replayed - 3, label);
    expect_no_retrain(env, c, label);
    env.write_reg(0, REPLAY_TIMEOUT, TIMEOUT_DEFAULT);
    env.write_reg(1, NAK_TIMEOUT, TIMEOUT_DEFAULT);

    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // Finding 14, large build: B->A flits lost until A's window is full and its
  // replay timer expires, so A replays the oldest flit a whole window behind
  // the far expected number, across the wrap
  static task fec_timer_behind(snz_tb_env env);
    counters_t base [2];
    counters_t c [2];
    longint    outage;
    longint    replays0;
    longint    replays_now;
    longint    behind_max;
    longint    start_cycle;
    bit        crossed;
    string     label;
    label  = "fec_timer_behind";
    outage = 400;
    expect_fec_build(env, label);
    snz_tb_log::check(!env.cfg.is_small, $sformatf("%s: large build only", label));
    env.bring_up();
    env.write_reg(0, REPLAY_TIMEOUT, 200);
    env.write_reg(0, BAD_THRESHOLD, 0);
    write_both(env, RETRAIN_THRESHOLD, 16, label);
    saturate(env, 1'b0);
    read_both(env, base);
    replays0 = env.lmon[0].replays;

    // Outage of B->A from about sequence 420 of A->B, so the window from the
    // oldest unacknowledged flit crosses 511
    wait_seq_range(env, 0, 420, 440, 20000, label);
    env.lmon[1].lose_next(FLIT_ANY, outage);
    behind_max  = 0;
    crossed     = 1'b0;
    replays_now = replays0;
    start_cycle = snz_tb_cycle;
    while (bad_flits(env, 1) < outage && snz_tb_cycle - start_cycle < 4 * outage) begin
      env.clocks(1);
      env.model.last_progress = snz_tb_cycle;

      // With no A->B flit lost, B has taken every flit sent before a replay,
      // so its expected number is A's next number, and a timer replay sends
      // the oldest flit that A has not seen acknowledged
      if (env.lmon[0].replays != replays_now) begin
        int unsigned expected;
        int unsigned oldest;
        int unsigned behind;
        replays_now = env.lmon[0].replays;
        expected    = next_seq(env, 0);
        oldest      = seq_add(env.lmon[1].fec_ack_good, 1);
        behind      = (expected + SEQ_MOD - oldest) % SEQ_MOD;
        snz_tb_log::info($sformatf("%s: replay of %0d with B expecting %0d, %0d behind", label, oldest, expected,
                                   behind));
        if (behind > behind_max) behind_max = behind;
        if (behind > 128 && oldest > expected) crossed = 1'b1;
      end
    end
    idle_clocks(env, 3000);
    read_both(env, c);
    $display("MEASURE %s: %0d replay timeouts, %0d flits replayed, at most %0d behind the far expected number",
             label, delta_of(c[0], base[0], REPLAY_TIMEOUTS), delta_of(c[0], base[0], FLITS_REPLAYED), behind_max);
    snz_tb_log::check(delta_of(c[0], base[0], REPLAY_TIMEOUTS) >= 1, $sformatf("%s: the replay timer never expired",
                                                                              label));
    snz_tb_log::check(behind_max > 128 && crossed,
                      $sformatf("%s: timer replays at most %0d behind e, across the wrap %0d", label, behind_max,
                                crossed));
    snz_tb_log::check(env.lmon[0].replays - replays0 == delta_of(c[0], base[0], FLITS_REPLAYED),
                      $sformatf("%s: %0d replay flits on the wire, FLITS_REPLAYED rose by %0d", label,
                                env.lmon[0].replays - replays0, delta_of(c[0], base[0], FLITS_REPLAYED)));
    expect_delta(c[1], base[1], 1, DUPLICATES, delta_of(c[0], base[0], FLITS_REPLAYED), label);
    expect_delta(c[1], base[1], 1, SEQ_ERRORS, 0, label);
    expect_delta(c[1], base[1], 1, CRC_ERRORS, 0, label);
    expect_delta(c[0], base[0], 0, CRC_ERRORS, outage, label);
    expect_no_retrain(env, c, label);
    env.write_reg(0, REPLAY_TIMEOUT, TIMEOUT_DEFAULT);
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Every bit of one logical lane inverted in one data flit, eight lanes each
  // way. A large flit has one symbol per codeword on the lane, a small flit
  // four, which leave S0 at zero and make every codeword uncorrectable.
  static task fec_lane_flit(snz_tb_env env);
    counters_t base [2];
    counters_t c [2];
    counters_t prev [2];
    symbols_t  s_base [2];
    symbols_t  s [2];
    longint    tally [2][LANES];
    int unsigned flits;
    string     label;
    label = "fec_lane_flit";
    flits = 8;
    expect_fec_build(env, label);
    env.bring_up();
    env.traffic(64, 512, 2, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(1000);
    read_both(env, base);
    for (int d = 0; d < 2; d++) begin
      read_symbols(env, d, s_base[d]);
      for (int l = 0; l < LANES; l++) tally[d][l] = 0;
    end
    prev = base;

    for (int n = 0; n < int'(flits); n++) begin
      int unsigned lane [2];
      for (int d = 0; d < 2; d++) begin
        lane[d] = env.rng.range(0, env.cfg.data_lanes - 1);
        tally[d][lane[d]]++;
        env.lmon[d].lane_flit(lane[d], FLIT_DATA);
      end
      for (int d = 0; d < 2; d++) begin
        if (env.cfg.is_small) wait_bad(env, d, n + 1, 5000, label);
        else wait_corrected(env, d, 4 * (n + 1), 5000, label);
      end
      env.clocks(1500);
      read_both(env, c);
      for (int d = 0; d < 2; d++) begin
        string step;
        step = $sformatf("%s %s lane %0d", label, env.lmon[d].name, lane[d]);
        if (env.cfg.is_small) begin
          expect_delta(c[1-d], prev[1-d], 1 - d, UNCORRECTABLE, 1, step);
          expect_delta(c[1-d], prev[1-d], 1 - d, CRC_ERRORS, 1, step);
          expect_delta(c[1-d], prev[1-d], 1 - d, CORRECTED_FLITS, 0, step);
          expect_delta(c[d], prev[d], d, FLITS_REPLAYED, 1, step);
        end else begin
          expect_delta(c[1-d], prev[1-d], 1 - d, CORRECTED_FLITS, 1, step);
          expect_delta(c[1-d], prev[1-d], 1 - d, CRC_ERRORS, 0, step);
          expect_delta(c[d], prev[d], d, FLITS_REPLAYED, 0, step);
        end
      end
      prev = c;
    end

    env.stop_traffic();
    env.drain(300000);
    read_both(env, c);
    for (int d = 0; d < 2; d++) begin
      int unsigned r;
      r = 1 - d;
      read_symbols(env, r, s[r]);
      for (int l = 0; l < LANES; l++) begin
        longint expected;
        expected = env.cfg.is_small ? 0 : 4 * tally[d][l];
        snz_tb_log::check(s[r][l] - s_base[r][l] == expected,
                          $sformatf("%s: die %s CORRECTED_SYMBOLS[%0d] rose by %0d, expected %0d", label, die_name(r),
                                    l, s[r][l] - s_base[r][l], expected));
      end
      expect_delta(c[r], base[r], r, BAD_AFTER, 0, label);
      expect_delta(c[r], base[r], r, DUPLICATES, 0, label);
      expect_delta(c[r], base[r], r, LANE_RUNS, 0, label);
      snz_tb_log::check(env.lmon[d].replays == (env.cfg.is_small ? flits : 0),
                        $sformatf("%s %s: %0d replay flits on the wire", label, env.lmon[d].name, env.lmon[d].replays));
    end
    expect_no_retrain(env, c, label);
    env.final_checks();
  endtask

  // Small build: logical lane 5 (bytes 20 to 23 of each beat, in payload
  // slots 0, 4, 8 and 12) stuck at 0 under saturating traffic of full data
  // flits. The lane carries four symbols of each codeword, so data flits turn
  // bad. At the reset thresholds the head replays without progress reach
  // retrain_threshold long before 512 bad flits in a row, and the retrain
  // maps a spare.
  static task fec_stuck_lane_small(snz_tb_env env);
    counters_t   base [2];
    counters_t   c [2];
    bit [67:0]   failing [2];
    int unsigned lane;
    longint      start_cycle;
    bit          done;
    string       label;
    label = "fec_stuck_lane_small";
    expect_fec_build(env, label);
    snz_tb_log::check(env.cfg.is_small, $sformatf("%s: small build only", label));
    env.bring_up();
    for (int d = 0; d < 2; d++) failing[d] = '0;

    env.traffic(208, 208, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);
    read_both(env, base);
    lane             = env.lmon[0].used[5];
    failing[0][lane] = 1'b1;
    env.pif[0].stuck[lane]       = 1'b1;
    env.pif[0].stuck_value[lane] = 1'b0;
    snz_tb_log::info($sformatf("%s: physical lane %0d (logical 5) A->B stuck at 0", label, lane));

    start_cycle = snz_tb_cycle;
    done        = 1'b0;
    while (!done && snz_tb_cycle - start_cycle < 60000) begin
      env.clocks(16);
      done = env.lmon[0].data_breaks >= 1 && env.lmon[0].in_data && env.lmon[1].in_data;
    end
    snz_tb_log::check(done, $sformatf("%s: no retrain within 60000 clocks of the stuck lane", label));
    env.clocks(3000);
    env.stop_traffic();
    env.drain(300000);

    read_both(env, c);
    for (int d = 0; d < 2; d++) begin
      expect_delta(c[d], base[d], d, RETRAINS, 1, label);
      expect_delta(c[d], base[d], d, LINK_DOWNS, 0, label);
      expect_delta(c[d], base[d], d, BAD_FLIT_RUNS, 0, label);
      expect_delta(c[d], base[d], d, LANE_RUNS, 0, label);
      snz_tb_log::check(env.lmon[d].data_breaks == 1, $sformatf("%s %s: %0d break(s) in data, expected one", label,
                                                                env.lmon[d].name, env.lmon[d].data_breaks));
      snz_tb_tests::expect_map(env, d, failing[d], label);
    end
    snz_tb_log::check(c[1][UNCORRECTABLE] > base[1][UNCORRECTABLE],
                      $sformatf("%s: die B UNCORRECTABLE_FLITS did not rise", label));
    snz_tb_log::check(c[0][REPLAYS] - base[0][REPLAYS] > RETRAIN_DEFAULT,
                      $sformatf("%s: die A REPLAYS rose by %0d, the retrain needs more than %0d", label,
                                c[0][REPLAYS] - base[0][REPLAYS], RETRAIN_DEFAULT));
    snz_tb_tests::expect_map_regs(env, failing, label);
    env.final_checks();
  endtask

  // Findings 15 and 20, large build: logical lane 40 (bytes 160 to 163, in
  // payload slot 9) stuck at 0 under traffic of full data flits with idle
  // flits between them. The lane correction rule retrains and maps a spare.
  static task fec_stuck_lane(snz_tb_env env);
    counters_t   base [2];
    counters_t   c [2];
    bit [67:0]   failing [2];
    bit [31:0]   value;
    int unsigned lane;
    longint      idles0;
    longint      data0;
    longint      slots0;
    longint      start_cycle;
    bit          done;
    string       label;
    label = "fec_stuck_lane";
    expect_fec_build(env, label);
    snz_tb_log::check(!env.cfg.is_small, $sformatf("%s: large build only", label));
    env.bring_up();
    for (int d = 0; d < 2; d++) failing[d] = '0;

    // 208-byte packets fill the 13 payload slots of a flit, and the gaps
    // leave idle flits between data flits
    env.traffic(208, 208, 1, 50, 6);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);
    read_both(env, base);
    lane       = env.lmon[0].used[40];
    failing[0][lane] = 1'b1;
    idles0 = env.lmon[0].idles;
    data0  = env.lmon[0].data_new;
    slots0 = env.lmon[0].slots_new;
    env.pif[0].stuck[lane]       = 1'b1;
    env.pif[0].stuck_value[lane] = 1'b0;
    snz_tb_log::info($sformatf("%s: physical lane %0d (logical 40) A->B stuck at 0", label, lane));

    start_cycle = snz_tb_cycle;
    done        = 1'b0;
    while (!done && snz_tb_cycle - start_cycle < 60000) begin
      env.clocks(16);
      done = env.lmon[0].data_breaks >= 1 && env.lmon[0].in_data && env.lmon[1].in_data;
    end
    $display("MEASURE %s: retrain after %0d data flits (%0d slots) and %0d idle flits with the lane stuck",
             label, env.lmon[0].data_new - data0, env.lmon[0].slots_new - slots0, env.lmon[0].idles - idles0);
    snz_tb_log::check(done, $sformatf("%s: no retrain within 60000 clocks of the stuck lane", label));
    snz_tb_log::check(env.lmon[0].idles > idles0 && env.lmon[0].slots_new - slots0 >= 13,
                      $sformatf("%s: %0d idle flits and %0d slots before the retrain", label,
                                env.lmon[0].idles - idles0, env.lmon[0].slots_new - slots0));
    env.clocks(3000);
    env.stop_traffic();
    env.drain(300000);

    read_both(env, c);
    for (int d = 0; d < 2; d++) begin
      expect_delta(c[d], base[d], d, RETRAINS, 1, label);
      expect_delta(c[d], base[d], d, LINK_DOWNS, 0, label);
      expect_delta(c[d], base[d], d, BAD_FLIT_RUNS, 0, label);
      expect_delta(c[d], base[d], d, LANE_RUNS, d == 1 ? 1 : 0, label);
      snz_tb_log::check(env.lmon[d].data_breaks == 1, $sformatf("%s %s: %0d break(s) in data, expected one", label,
                                                                env.lmon[d].name, env.lmon[d].data_breaks));
      snz_tb_tests::expect_map(env, d, failing[d], label);
    end
    snz_tb_tests::expect_map_regs(env, failing, label);
    snz_tb_log::check(c[1][CORRECTED_FLITS] - base[1][CORRECTED_FLITS] >= 32,
                      $sformatf("%s: die B CORRECTED_FLITS rose by %0d, a run needs 32 or more", label,
                                c[1][CORRECTED_FLITS] - base[1][CORRECTED_FLITS]));
    env.read_reg(1, 12'(SYMBOLS_BASE + 4 * 40), value);
    snz_tb_log::check(value >= 32, $sformatf("%s: die B CORRECTED_SYMBOLS[40] reads %0d", label, value));
    env.read_reg(1, IRQ_STATUS, value);
    snz_tb_log::check((value & IRQ_LANE_RUN) != 0, $sformatf("%s: die B IRQ_STATUS %08x without lane_correction_run",
                                                              label, value));
    env.read_reg(0, IRQ_STATUS, value);
    snz_tb_log::check((value & IRQ_LANE_RUN) == 0, $sformatf("%s: die A IRQ_STATUS %08x with lane_correction_run",
                                                              label, value));
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Replay timer at its largest value
  // ---------------------------------------------------------------------------
  // REPLAY_TIMEOUT of die A and NAK_TIMEOUT of die B at 65535. One data flit
  // is lost A->B, and so are the two flits of B that carry its found run and
  // its NAK timer run, so only the replay timer of A recovers it, 65535 clocks
  // after the last acknowledge progress, with the timer at its top value.
  static task cov_fec_timer_max(snz_tb_env env);
    counters_t   base [2];
    counters_t   c [2];
    longint      bad0 [2];
    longint      replays0;
    longint      lost_cycle;
    longint      elapsed;
    int unsigned seq;
    string       label;
    label = "cov_fec_timer_max";
    expect_fec_build(env, label);
    env.bring_up();
    env.write_reg(0, REPLAY_TIMEOUT, 32'd65535);
    env.write_reg(1, NAK_TIMEOUT, 32'd65535);
    env.traffic(64, 512, 1, 20, 8);
    for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit = 64'd1_000_000_000;
    env.model.last_progress = snz_tb_cycle;
    env.clocks(1500);

    read_both(env, base);
    for (int d = 0; d < 2; d++) bad0[d] = bad_flits(env, d);
    replays0 = env.lmon[0].replays;
    seq      = seq_add(next_seq(env, 0), 8);
    env.lmon[1].lose_next(FLIT_NAK, 2);
    env.lmon[0].lose_data(seq, 0);
    wait_bad(env, 0, bad0[0] + 1, 10000, label);
    lost_cycle = snz_tb_cycle;

    // The first replay flit A->B
    while (env.lmon[0].replays == replays0 && snz_tb_cycle - lost_cycle < 80000) idle_clocks(env, 16);
    elapsed = snz_tb_cycle - lost_cycle;
    $display("MEASURE %s: first replay %0d clocks after the loss", label, elapsed);
    snz_tb_log::check(env.lmon[0].replays > replays0 && elapsed >= 65535 && elapsed <= 65535 + 1000,
                      $sformatf("%s: first replay %0d clocks after the loss, expected 65535 to 66535", label,
                                elapsed));
    wait_bad(env, 1, bad0[1] + 2, 10000, label);
    idle_clocks(env, 4000);
    read_both(env, c);

    expect_delta(c[0], base[0], 0, REPLAY_TIMEOUTS, 1, label);
    expect_delta(c[0], base[0], 0, REPLAYS, 1, label);
    expect_delta(c[0], base[0], 0, FLITS_REPLAYED, 1, label);
    expect_delta(c[0], base[0], 0, SEL_NAKS_RECEIVED, 0, label);
    expect_delta(c[0], base[0], 0, CRC_ERRORS, 2, label);
    expect_delta(c[1], base[1], 1, SEL_NAKS_SENT, 2, label);
    expect_delta(c[1], base[1], 1, CRC_ERRORS, 1, label);
    expect_delta(c[1], base[1], 1, SEQ_ERRORS, 1, label);
    expect_delta(c[1], base[1], 1, DUPLICATES, 0, label);
    expect_no_retrain(env, c, label);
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
      "fec_bringup":         fec_bringup(env);
      "fec_symbol_sweep":    fec_symbol_sweep(env);
      "fec_two_symbols":     fec_two_symbols(env);
      "fec_losses_one_trip": fec_losses_one_trip(env);
      "fec_lost_nak":        fec_lost(env, 0);
      "fec_lost_replay":     fec_lost(env, 1);
      "fec_lost_idle":       fec_lost(env, 2);
      "fec_wrap":            fec_wrap(env);
      "fec_timer_behind":    fec_timer_behind(env);
      "fec_lane_flit":       fec_lane_flit(env);
      "fec_stuck_lane":      fec_stuck_lane(env);
      "fec_stuck_lane_small": fec_stuck_lane_small(env);
      "cov_fec_timer_max":   cov_fec_timer_max(env);
      default:               found = 1'b0;
    endcase
  endtask
endclass
