// =============================================================================
// snz_tb_health_tests.svh
// Link health tests on an active link
// =============================================================================

class snz_tb_health_tests;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
endclass
