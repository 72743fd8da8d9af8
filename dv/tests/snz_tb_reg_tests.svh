// =============================================================================
// snz_tb_reg_tests.svh
// Register, counter and interrupt tests
// =============================================================================

class snz_tb_reg_tests;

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
