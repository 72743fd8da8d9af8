// =============================================================================
// snz_tb_pkg.sv
// Top-level testbench classes for Snezka-D2D
// =============================================================================

package snz_tb_pkg;

  // ---------------------------------------------------------------------------
  // Shared time and CRC
  // ---------------------------------------------------------------------------
  // Counted in tb_top with a nonblocking update, so every process that wakes
  // on the same rising edge reads the same value.
  longint snz_tb_cycle = 0;

  import "DPI-C" function int unsigned snz_tb_crc32(input bit [2015:0] bits);
  import "DPI-C" function int unsigned snz_tb_crc32_str(input string text);

  // ---------------------------------------------------------------------------
  // FEC code
  // ---------------------------------------------------------------------------
  // Codeword c has its status in bits 2c+1:2c and its corrected position in
  // bits 6c+5:6c. Syndromes hold S0 of codeword c in byte 2c, S1 in byte 2c+1.
  localparam bit [1:0] FEC_CLEAN         = 2'd0;
  localparam bit [1:0] FEC_CORRECTED     = 2'd1;
  localparam bit [1:0] FEC_UNCORRECTABLE = 2'd2;

  import "DPI-C" function void snz_tb_fec_encode(input bit [2047:0] data, output bit [2047:0] flit);
  import "DPI-C" function void snz_tb_fec_syndromes(input bit [2047:0] flit, output bit [63:0] syndromes);
  import "DPI-C" function void snz_tb_fec_decode(input bit [2047:0] flit, output bit [2047:0] corrected,
                                                 output bit [7:0] status, output bit [23:0] positions);

  // Flits the lane monitor can corrupt on their way through the PHY. A data
  // flit is new or a replay, and any flit can carry a NAK run.
  typedef enum int unsigned {
    FLIT_ANY,
    FLIT_DATA,
    FLIT_REPLAY,
    FLIT_IDLE,
    FLIT_NAK
  } snz_tb_flit_kind_e;

  localparam bit [31:0] ALIGN_MARKER = 32'hB4E1_7C2D;
  localparam int unsigned MAX_PORTS  = 4;
  localparam int unsigned MAX_LANES  = 68;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // Own xorshift generator: fixed seeds give the same run on every host, and
  // it is far faster than randomize() under Verilator.
  class snz_tb_rng;
    bit [63:0] state;

    function new(int unsigned seed, int unsigned salt);
      state = {seed, salt} ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + (next() % (high - low + 1));
    endfunction

    function bit percent(int unsigned pct);
      return (next() % 100) < pct;
    endfunction

    function bit ppm(int unsigned rate);
      return (next() % 1000000) < rate;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Check counting
  // ---------------------------------------------------------------------------
  class snz_tb_log;
    static int unsigned passed;
    static int unsigned failed;
    static int unsigned shown;
    static int unsigned per_kind [string];
    static string       key;
    static int unsigned expect_depth;
    static int unsigned caught;

    static function void check(bit ok, string what);
      if (ok) passed++;
      else fail(what);
    endfunction

    static function void fail(string what);
      if (expect_depth != 0) begin
        caught++;
        if (caught <= 3) $display("[%0d] expected failure seen: %s", snz_tb_cycle, what);
        return;
      end
      failed++;
      key = kind(what);
      if (!per_kind.exists(key)) per_kind[key] = 0;
      per_kind[key]++;
      if (per_kind[key] <= 5) $display("[%0d] FAIL %s", snz_tb_cycle, what);
      if (per_kind[key] == 5) $display("[%0d] further failures of this kind counted, not shown", snz_tb_cycle);
    endfunction

    // Failures of one kind differ only in their numbers
    static function string kind(string what);
      string key;
      key = "";
      for (int i = 0; i < what.len(); i++) begin
        if (what[i] < "0" || what[i] > "9") key = {key, what.substr(i, i)};
      end
      return key;
    endfunction

    static function void kinds();
      foreach (per_kind[key]) $display("failures: %0d x %s", per_kind[key], key);
    endfunction

    static function void info(string what);
      $display("[%0d] %s", snz_tb_cycle, what);
    endfunction

    // Self-test of a checker: failures inside the bracket are expected
    static function void expect_begin();
      expect_depth++;
      caught = 0;
    endfunction

    static function int unsigned expect_end();
      expect_depth--;
      return caught;
    endfunction

    static function void summary();
      kinds();
      $display("%0d passed, %0d failed", passed, failed);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------
  class snz_tb_cfg;
    bit          is_small;
    int unsigned ports;
    int unsigned cxs_bytes;
    int unsigned cntl_w;
    int unsigned pkts_per_flit;
    int unsigned cxs_slots;
    int unsigned start_ptr_w;
    int unsigned end_ptr_w;
    int unsigned data_lanes;
    int unsigned spare_lanes;
    int unsigned phys_lanes;
    int unsigned beats;
    int unsigned retry_depth;
    int unsigned pool_slots;
    int unsigned seed;
    bit          cxs_check;

    // FEC mode of die A (and die B unless fec_far differs), and its limits
    bit          fec;
    bit          fec_far;
    int unsigned slot_limit;
    int unsigned seq_modulo;

    function new(bit is_small, int unsigned run_seed, bit fec_mode = 1'b0, bit fec_far_mode = 1'b0);
      this.is_small = is_small;
      ports         = is_small ? 2 : 4;
      cxs_bytes     = is_small ? 32 : 64;
      cntl_w        = is_small ? 14 : 36;
      pkts_per_flit = is_small ? 2 : 4;
      cxs_slots     = cxs_bytes / 16;
      start_ptr_w   = is_small ? 1 : 2;
      end_ptr_w     = is_small ? 3 : 4;
      data_lanes    = is_small ? 16 : 64;
      spare_lanes   = is_small ? 1 : 4;
      phys_lanes    = data_lanes + spare_lanes;
      beats         = is_small ? 4 : 1;
      retry_depth   = is_small ? 32 : 128;
      pool_slots    = is_small ? 512 : 1024;
      seed          = run_seed;
      cxs_check     = 1'b1;
      fec           = fec_mode;
      fec_far       = fec_far_mode;
      slot_limit    = 14;
      seq_modulo    = 256;
      if (fec) begin
        retry_depth = is_small ? 64 : 256;
        slot_limit  = 13;
        seq_modulo  = 512;
      end
    endfunction

    // FEC mode of the adapter that transmits on die d's lanes
    function bit die_fec(int unsigned d);
      return d == 0 ? fec : fec_far;
    endfunction

    function string build_name();
      string name;
      name = is_small ? "small" : "large";
      if (fec && fec_far) name = {name, "_fec"};
      else if (fec || fec_far) name = {name, "_mix"};
      return name;
    endfunction

    // CXSCNTL field positions
    function int unsigned start_pos(int unsigned n);
      return n;
    endfunction

    function int unsigned start_ptr_pos(int unsigned n);
      return pkts_per_flit + start_ptr_w * n;
    endfunction

    function int unsigned end_pos(int unsigned n);
      return pkts_per_flit + pkts_per_flit * start_ptr_w + n;
    endfunction

    function int unsigned end_error_pos(int unsigned n);
      return 2 * pkts_per_flit + pkts_per_flit * start_ptr_w + n;
    endfunction

    function int unsigned end_ptr_pos(int unsigned n);
      return 3 * pkts_per_flit + pkts_per_flit * start_ptr_w + end_ptr_w * n;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Odd byte parity
  // ---------------------------------------------------------------------------
  function automatic bit [63:0] odd_parity(bit [511:0] value, int unsigned width);
    bit [63:0] chk;
    chk = '0;
    for (int unsigned b = 0; b * 8 < width; b++) begin
      bit acc;
      acc = 1'b1;
      for (int unsigned k = 8 * b; k < 8 * b + 8 && k < width; k++) begin
        acc ^= value[k];
      end
      chk[b] = acc;
    end
    return chk;
  endfunction

  // ---------------------------------------------------------------------------
  // Packet
  // ---------------------------------------------------------------------------
  class snz_tb_pkt;
    byte unsigned data[$];
    bit [2:0]     prcltype;
    bit           end_error;
    bit           group_end;
    int unsigned  dir;
    int unsigned  port;
    int unsigned  id;

    // Bus and link times, in clocks
    longint       t_first;
    longint       t_last;
    longint       t_wire;
    longint       t_rx;
    bit           wired;

    // Group end forced inside the packet at the far ingress, as its slot
    // number counted from 1 (0 for none), and the group end of its end slot
    int unsigned  mid_slot;
    bit           wire_group_end;

    // In flight at a link down or core reset, so it may be lost
    bit           at_risk;

    // Upstream driver only
    bit           group_last;
    bit           last_early;
    bit           last_done;

    function int unsigned slots();
      return (data.size() + 15) / 16;
    endfunction

    function string describe();
      return $sformatf("len %0d prcltype %0d end_error %0d group_end %0d tag %0d",
                       data.size(), prcltype, end_error, group_end, tag_id());
    endfunction

    function int unsigned tag_id();
      if (data.size() < 2) return 0;
      return {data[1], data[0]};
    endfunction
  endclass

  // Receiver of completed packets
  virtual class snz_tb_sink;
    pure virtual function void put(int unsigned die, int unsigned port, snz_tb_pkt pkt);
  endclass

  typedef class snz_tb_model;
  typedef class snz_tb_turn_check;

  `include "snz_tb_cxs.svh"
  `include "snz_tb_flit.svh"
  `include "snz_tb_turns.svh"
  `include "snz_tb_model.svh"
  `include "snz_tb_cov.svh"
  `include "snz_tb_env.svh"
  `include "snz_tb_port_tests.svh"
  `include "snz_tb_reg_tests.svh"
  `include "snz_tb_health_tests.svh"
  `include "snz_tb_review_tests.svh"
  `include "snz_tb_cov_tests.svh"
  `include "snz_tb_fec_tests.svh"
  `include "snz_tb_fec2_tests.svh"
  `include "snz_tb_fec_infra_tests.svh"
  `include "snz_tb_reset_tests.svh"
  `include "snz_tb_tests.svh"

endpackage
