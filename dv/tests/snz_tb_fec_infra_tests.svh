// =============================================================================
// snz_tb_fec_infra_tests.svh
// Fault placement of the FEC lane monitor against the far counters
// =============================================================================

class snz_tb_fec_infra_tests;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam bit [11:0] CRC_ERRORS           = 12'h100;
  localparam bit [11:0] CORRECTED_FLITS      = 12'h128;
  localparam bit [11:0] UNCORRECTABLE_FLITS  = 12'h12C;
  localparam bit [11:0] BAD_AFTER_CORRECTION = 12'h130;
  localparam bit [11:0] CORRECTED_SYMBOLS    = 12'h500;

  static task expect_count(snz_tb_env env, int unsigned d, bit [11:0] addr, longint expected, string label);
    bit [31:0] value;
    env.read_reg(d, addr, value);
    snz_tb_log::check(longint'(value) == expected,
                      $sformatf("fec_fault_smoke: die %s %s reads %0d, the lane monitor placed %0d",
                                d == 0 ? "A" : "B", label, value, expected));
  endtask

  // ---------------------------------------------------------------------------
  // One fault of every request kind in each direction under traffic
  // ---------------------------------------------------------------------------
  // Each far die counts what the testbench's decoder predicts for the faults
  // placed on its receive lanes, and every packet arrives once.
  static task fec_fault_smoke(snz_tb_env env);
    longint start_cycle;
    env.bring_up();
    env.traffic(4, 256, 2, 30, 8);
    env.add_packets(env.cfg.is_small ? 150 : 300);
    env.clocks(2000);
    for (int d = 0; d < 2; d++) begin
      env.lmon[d].symbol_error(2, 19, 8'h5A, FLIT_DATA);
      env.lmon[d].symbol_error(1, 58, 8'h01, FLIT_IDLE);
      env.lmon[d].symbol_error(3, 63, 8'h80, FLIT_ANY);
      env.lmon[d].lane_flit(5, FLIT_ANY);
      env.lmon[d].two_symbols(0, 3, 9, FLIT_DATA);
      env.lmon[d].lose_next(FLIT_IDLE, 1);
      env.lmon[d].lose_data(9'(env.lmon[d].fec_next + 20), 0);
    end
    start_cycle = snz_tb_cycle;
    while ((env.lmon[0].faults_pending() != 0 || env.lmon[1].faults_pending() != 0)
           && snz_tb_cycle - start_cycle < 100000) begin
      env.clocks(64);
      if (!env.drivers_busy()) env.add_packets(8);
    end
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      snz_tb_lane_monitor m;
      int unsigned        far;
      m   = env.lmon[d];
      far = 1 - d;
      $display("MEASURE fec_fault_smoke %s: %0d corrected flits, %0d uncorrectable, %0d bad after correction, %0d replay flits",
               m.name, m.fec_corrected_flits, m.fec_bad_uncorrectable, m.fec_bad_after_correction, m.replays);
      expect_count(env, far, CORRECTED_FLITS, m.fec_corrected_flits, "CORRECTED_FLITS");
      expect_count(env, far, UNCORRECTABLE_FLITS, m.fec_bad_uncorrectable, "UNCORRECTABLE_FLITS");
      expect_count(env, far, BAD_AFTER_CORRECTION, m.fec_bad_after_correction, "BAD_AFTER_CORRECTION");
      expect_count(env, far, CRC_ERRORS, m.fec_bad_uncorrectable + m.fec_bad_after_correction, "CRC_ERRORS");
      for (int l = 0; l < 64; l++) begin
        expect_count(env, far, 12'(CORRECTED_SYMBOLS + 4 * l), l < int'(env.cfg.data_lanes) ? m.fec_corrected_lane[l] : 0,
                     $sformatf("CORRECTED_SYMBOLS[%0d]", l));
      end
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "fec_fault_smoke": fec_fault_smoke(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
