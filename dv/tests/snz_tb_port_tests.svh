// =============================================================================
// snz_tb_port_tests.svh
// CXS port, parity, containment and reset tests
// =============================================================================

class snz_tb_port_tests;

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
