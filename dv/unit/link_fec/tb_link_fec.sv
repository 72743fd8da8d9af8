// =============================================================================
// tb_link_fec.sv
// Selective replay testbench of two FEC link layer pairs
// =============================================================================

module tb_link_fec;
  import snz_pkg::*;
  import snz_fec_pkg::*;

  parameter bit SMALL = 1'b0;

  // ---------------------------------------------------------------------------
  // Build and bench constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int          DEPTH       = int'(cfg_fec_retry_depth(SMALL));
  localparam int          BEATS       = int'(cfg_beats(SMALL));
  localparam int          DELAY       = 55;
  localparam int          SEQ_MOD     = 512;
  localparam int          MAX_SLOTS   = int'(FEC_PAYLOAD_SLOTS);
  localparam int          TX_LATENCY  = 4;
  localparam int          COVER_AHEAD = 3;
  localparam int          RX_LATENCY  = 5;
  localparam int          HIST        = 64;
  localparam int          MILLION     = 1000000;
  localparam longint      WAIT_LIMIT  = 400000;
  // verilog_format: on

  import "DPI-C" function int unsigned snz_tb_crc32(input bit [2015:0] bits);
  import "DPI-C" function void snz_tb_fec_encode(input bit [2047:0] data, output bit [2047:0] flit);
  import "DPI-C" function void snz_tb_fec_decode(input bit [2047:0] flit, output bit [2047:0] corrected,
                                                 output bit [7:0] status, output bit [23:0] positions);

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // Own xorshift generator, so a seed gives the same run on every host
  bit [63:0] rng_state;

  function automatic bit [31:0] rand32();
    bit [63:0] product;
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    product = rng_state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (rand32() % (high - low + 1));
  endfunction

  function automatic bit rand_ppm(int unsigned rate);
    return rate != 0 && (rand32() % MILLION) < rate;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and link state
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n;
  logic        link_up;
  logic        link_active;
  logic        rx_retrain     [2];
  logic        tx_retrain     [2];
  logic        tick           [2];
  logic [1:0]  tick_count;
  logic [15:0] replay_timeout;
  logic [15:0] nak_timeout;
  logic [15:0] bad_threshold;
  longint      cycle = 0;
  longint      up_cycle;

  always #1 clk = ~clk;

  // Link state as the units saw it in the clock before
  // Outputs are watched from the first clock after reset
  logic link_up_q = 1'b0;
  logic out_of_reset = 1'b0;

  always @(posedge clk) begin
    cycle        <= cycle + 1;
    link_up_q    <= link_up;
    out_of_reset <= rst_n;
  end

  // The two dies count their beats apart in the small build
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
    end else begin
      tick_count <= (32'(tick_count) == BEATS - 1) ? '0 : tick_count + 1'b1;
    end
  end

  assign tick[0] = rst_n && (tick_count == '0);
  assign tick[1] = rst_n && (32'(tick_count) == (SMALL ? 2 : 0));

  // ---------------------------------------------------------------------------
  // Two sides. Side s transmits direction s and receives direction 1 - s.
  // ---------------------------------------------------------------------------
  logic                                 pay_valid   [2];
  payload_t                             pay         [2];
  logic                                 pay_ready   [2];
  logic [FEC_SEQ_W-1:0]                 local_ack   [2];
  logic                                 nak_valid   [2];
  nak_run_t                             nak         [2];
  logic                                 nak_take    [2];
  logic [MAX_STREAMS-1:0][FREED_W-1:0]  freed       [2];
  logic                                 far_valid   [2];
  fec_far_info_t                        far         [2];
  logic                                 cover_valid [2];
  logic [CRC_COVER_W-1:0]               covered     [2];
  logic                                 tx_valid    [2];
  logic [FLIT_W-1:0]                    tx_flit     [2];
  logic                                 enc_valid   [2];
  logic [FLIT_W-1:0]                    enc_flit    [2];
  logic                                 dec_in_valid[2];
  logic [FLIT_W-1:0]                    dec_in_flit [2];
  logic                                 dec_valid   [2];
  logic [FLIT_W-1:0]                    dec_flit    [2];
  logic [CODEWORDS-1:0]                 dec_corr    [2];
  logic [CODEWORDS-1:0]                 dec_unc     [2];
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]   dec_symbol  [2];
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]   dec_lane    [2];
  logic                                 acc_valid   [2];
  payload_t                             acc         [2];
  tx_event_t                            tx_event    [2];
  fec_tx_event_t                        tx_fec_event[2];
  rx_event_t                            rx_event    [2];
  fec_rx_event_t                        rx_fec_event[2];
  logic                                 synced      [2];
  logic                                 bad_run     [2];

  for (genvar s = 0; s < 2; s++) begin : g_side
    snz_link_tx_fec #(
      .RETRY_DEPTH (DEPTH)
    ) u_tx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_link_up        (link_up),
      .i_retrain        (tx_retrain[s]),
      .i_replay_timeout (replay_timeout),
      .i_pay_valid      (pay_valid[s]),
      .i_pay            (pay[s]),
      .o_pay_ready      (pay_ready[s]),
      .i_local_ack      (local_ack[s]),
      .i_nak_valid      (nak_valid[s]),
      .i_nak            (nak[s]),
      .o_nak_take       (nak_take[s]),
      .i_local_freed    (freed[s]),
      .i_far_valid      (far_valid[s]),
      .i_far            (far[s]),
      .i_tick           (tick[s]),
      .o_cover_valid    (cover_valid[s]),
      .o_cover          (covered[s]),
      .o_flit_valid     (tx_valid[s]),
      .o_flit           (tx_flit[s]),
      .o_event          (tx_event[s]),
      .o_fec_event      (tx_fec_event[s])
    );

    snz_fec_enc u_enc (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cover_valid (cover_valid[s]),
      .i_cover       (covered[s]),
      .i_flit_valid  (tx_valid[s]),
      .i_flit        (tx_flit[s]),
      .o_flit_valid  (enc_valid[s]),
      .o_flit        (enc_flit[s])
    );

    snz_fec_dec #(
      .SMALL (SMALL)
    ) u_dec (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (dec_in_valid[s]),
      .i_flit          (dec_in_flit[s]),
      .o_valid         (dec_valid[s]),
      .o_flit          (dec_flit[s]),
      .o_corrected     (dec_corr[s]),
      .o_uncorrectable (dec_unc[s]),
      .o_symbol        (dec_symbol[s]),
      .o_lane          (dec_lane[s])
    );

    snz_link_rx_fec #(
      .RETRY_DEPTH (DEPTH)
    ) u_rx (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_link_up       (link_up),
      .i_link_active   (link_active),
      .i_retrain       (rx_retrain[s]),
      .i_nak_timeout   (nak_timeout),
      .i_bad_threshold (bad_threshold),
      .i_flit_valid    (dec_valid[s]),
      .i_flit          (dec_flit[s]),
      .i_corrected     (dec_corr[s]),
      .i_uncorrectable (dec_unc[s]),
      .i_lane          (dec_lane[s]),
      .o_acc_valid     (acc_valid[s]),
      .o_acc           (acc[s]),
      .o_local_ack     (local_ack[s]),
      .o_nak_valid     (nak_valid[s]),
      .o_nak           (nak[s]),
      .i_nak_take      (nak_take[s]),
      .o_far_valid     (far_valid[s]),
      .o_far           (far[s]),
      .o_event         (rx_event[s]),
      .o_fec_event     (rx_fec_event[s]),
      .o_synced        (synced[s]),
      .o_bad_run       (bad_run[s])
    );

    // Freed counts only need to change
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        freed[s] <= '0;
      end else begin
        for (int t = 0; t < MAX_STREAMS; t++) begin
          freed[s][t] <= freed[s][t] + FREED_W'($urandom_range(0, 3));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int    passed;
  int    failed;
  int    mon_errors;
  int    mon_total;
  string test_name;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endfunction

  // Errors of the monitors, counted per test and shown up to a limit
  function automatic void mon_fail(string what);
    mon_errors++;
    mon_total++;
    if (mon_errors <= 10) begin
      $display("MONITOR %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endfunction

  // Every monitor comparison that held, to report how many checks a run made
  longint mon_checks;

  function automatic void mon_check(bit ok, string what);
    if (ok) mon_checks++;
    else mon_fail(what);
  endfunction

  // ---------------------------------------------------------------------------
  // Payloads, a function of direction, link epoch and data flit number
  // ---------------------------------------------------------------------------
  int unsigned seed;
  bit          full_flits;
  int unsigned epoch [2];

  function automatic int unsigned mix(int unsigned x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic payload_t payload_of(int dir, longint n);
    payload_t    p;
    int unsigned h;
    int unsigned count;
    p     = '0;
    h     = mix(seed ^ mix(32'(dir) * 32'd7919 + 32'(n) + epoch[dir] * 32'd104729));
    count = full_flits ? MAX_SLOTS : 1 + (h % MAX_SLOTS);
    p.slot_count = SLOT_CNT_W'(count);
    for (int k = 0; k < int'(MAX_SLOTS); k++) begin
      if (k < int'(count)) begin
        p.slots[k]    = {mix(h + 4 * k), mix(h + 4 * k + 1), mix(h + 4 * k + 2), mix(h + 4 * k + 3)};
        p.slot_map[k] = slot_map_t'(mix(h ^ (32'(k) * 31)) & 32'h7ff);
      end
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Flit fields by the specification's bit positions
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned slot_count;
    int unsigned seq;
    int unsigned ack;
    bit          nak_bit;
    bit          nak_valid;
    int unsigned nak_first;
    int unsigned nak_count;
    logic [MAX_STREAMS-1:0][FREED_W-1:0] freed;
    bit          reserved_ok;
    payload_t    payload;
  } fields_t;

  function automatic fields_t flit_fields(logic [FLIT_W-1:0] f);
    fields_t          x;
    logic [HDR_W-1:0] h;
    logic [EXT_W-1:0] e;
    h = {f[2015:1920], f[127:0]};
    e = f[EXT_LSB+:EXT_W];
    x.slot_count  = h[3:0];
    x.seq         = {e[0], h[11:4]};
    x.ack         = {e[1], h[19:12]};
    x.nak_bit     = h[20];
    x.nak_valid   = e[2];
    x.nak_first   = e[11:3];
    x.nak_count   = e[20:12];
    for (int t = 0; t < MAX_STREAMS; t++) x.freed[t] = h[21+11*t+:11];
    x.reserved_ok = h[223:219] == '0 && e[63:21] == '0 && h[218:208] == '0;
    x.payload            = '0;
    x.payload.slot_count = h[3:0];
    for (int k = 0; k < int'(MAX_SLOTS); k++) begin
      x.payload.slot_map[k] = slot_map_t'(h[65+11*k+:11]);
      x.payload.slots[k]    = f[128*(k+1)+:128];
    end
    return x;
  endfunction

  // CRC of section 13.3.3, with the parity bytes taken as zero
  function automatic bit crc_good(logic [FLIT_W-1:0] f);
    logic [FLIT_W-1:0] z;
    z = f;
    z[PARITY_LSB+:PARITY_W] = '0;
    return snz_tb_crc32(z[2015:0]) == z[2047:2016];
  endfunction

  // Outcome of a received flit by the testbench's own code (section 13.5)
  typedef struct {
    bit                                 good;
    bit                                 any_unc;
    bit                                 crc_after;
    logic [CODEWORDS-1:0]               corrected;
    logic [CODEWORDS-1:0][SYMBOL_W-1:0] lane;
  } verdict_t;

  function automatic verdict_t judge(logic [FLIT_W-1:0] f);
    verdict_t   v;
    bit [2047:0] fixed;
    bit [7:0]   status;
    bit [23:0]  positions;
    int unsigned j;
    snz_tb_fec_decode(f, fixed, status, positions);
    v.any_unc   = 1'b0;
    v.corrected = '0;
    v.lane      = '0;
    for (int c = 0; c < int'(CODEWORDS); c++) begin
      if (status[2*c+:2] == 2'd2) v.any_unc = 1'b1;
      if (status[2*c+:2] == 2'd1) begin
        j              = positions[6*c+:6];
        v.corrected[c] = 1'b1;
        v.lane[c]      = SYMBOL_W'(SMALL ? j % SMALL_LANES : j);
      end
    end
    v.crc_after = crc_good(fixed);
    v.good      = !v.any_unc && v.crc_after;
    return v;
  endfunction

  // Symbol j of codeword c is byte 4j + c
  function automatic logic [FLIT_W-1:0] add_symbol(logic [FLIT_W-1:0] f, int unsigned c,
                                                   int unsigned j, logic [7:0] value);
    f[8*(4*j+c)+:8] ^= value;
    return f;
  endfunction

  // Two symbol errors in one codeword, redrawn until the flit is bad
  function automatic logic [FLIT_W-1:0] make_bad(logic [FLIT_W-1:0] f);
    logic [FLIT_W-1:0] g;
    int unsigned       c;
    int unsigned       a;
    int unsigned       b;
    for (int tries = 0; tries < 20; tries++) begin
      c = rand_range(0, CODEWORDS - 1);
      a = rand_range(0, SYMBOLS - 1);
      b = (a + rand_range(1, SYMBOLS - 1)) % SYMBOLS;
      g = add_symbol(f, c, a, 8'(rand_range(1, 255)));
      g = add_symbol(g, c, b, 8'(rand_range(1, 255)));
      if (!judge(g).good) return g;
    end
    mon_fail("no bad two-symbol error found in 20 draws");
    return g;
  endfunction

  // Every bit of one logical lane inverted, in every beat
  function automatic logic [FLIT_W-1:0] invert_lane(logic [FLIT_W-1:0] f, int unsigned lane);
    for (int k = 0; k < int'(BEATS); k++) begin
      f[512*k+LANE_W*lane+:LANE_W] = ~f[512*k+LANE_W*lane+:LANE_W];
    end
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic generators and scoreboard
  // ---------------------------------------------------------------------------
  bit          gen_on    [2];
  longint      gen_limit [2];
  longint      gen_count [2];
  longint      delivered [2];
  int unsigned gap_pct   [2];
  int unsigned gap_max   [2];
  int unsigned gap_left  [2];
  longint      lost      [2];
  longint      take_cycle[longint];
  longint      last_acc  [2];
  longint      acc_latency;
  longint      first_take [2];
  bit          fatal_window;

  for (genvar s = 0; s < 2; s++) begin : g_gen
    assign pay_valid[s] = link_active && gen_on[s] && gen_count[s] < gen_limit[s]
                          && gap_left[s] == 0;
    always @(negedge clk) pay[s] = payload_of(s, gen_count[s]);
  end

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (gap_left[s] != 0) gap_left[s]--;
      if (pay_valid[s] && pay_ready[s]) begin
        if (s == 0) take_cycle[gen_count[0]] = cycle;
        if (gen_count[s] == 0) first_take[s] = cycle;
        gen_count[s]++;
        if (gap_pct[s] != 0 && rand_range(0, 99) < gap_pct[s]) begin
          gap_left[s] = rand_range(1, gap_max[s]);
        end
      end
    end
  end

  // Side r delivers direction 1 - r
  always @(posedge clk) begin
    for (int r = 0; r < 2 && out_of_reset; r++) begin
      if (acc_valid[r] && fatal_window) begin
        delivered[1-r]++;
      end else if (acc_valid[r]) begin
        if (!link_up_q) mon_fail($sformatf("side %0d delivered while the link is down", r));
        if (r == 1 && exit_cycle.exists(delivered[0])) begin
          acc_latency = cycle - exit_cycle[delivered[0]];
        end
        mon_check(acc[r] === payload_of(1 - r, delivered[1-r]),
                  $sformatf("direction %0d flit %0d delivered wrong or out of order", 1 - r,
                            delivered[1-r]));
        mon_check(delivered[1-r] < gen_count[1-r],
                  $sformatf("direction %0d delivered flit %0d never taken", 1 - r, delivered[1-r]));
        if (SMALL) begin
          mon_check(cycle - last_acc[r] >= BEATS,
                    $sformatf("side %0d delivered twice in one flit cycle", r));
        end
        last_acc[r] = cycle;
        delivered[1-r]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel faults, per direction
  // ---------------------------------------------------------------------------
  typedef enum int {
    FLIT_DATA   = 0,
    FLIT_REPLAY = 1,
    FLIT_IDLE   = 2,
    FLIT_NAK    = 3,
    FLIT_ANY    = 4
  } kind_e;

  typedef struct {
    kind_e       kind;
    int          lane;      // lane inverted, or -1 for a symbol error
    int unsigned codeword;
    int unsigned symbol;
    logic [7:0]  value;
  } symbol_req_t;

  int unsigned lose_ppm      [2];
  bit          lose_data_only[2];
  int unsigned symbol_ppm    [2];
  bit          blackout      [2];
  int unsigned lose_kind     [2][5];
  int          lose_nak_first[2];   // next NAK run with this first number, or -1
  bit [31:0]   lose_send     [2][longint];   // data flit number to the sends made bad
  symbol_req_t symbol_reqs   [2][$];
  bit          faults_quiet;
  bit          debug;
  bit          fatal_next    [2];
  longint      fatal_cycle;
  int          lose_always   [2];   // every send of this data flit until a retrain, or -1

  // What the channel did
  longint made_bad        [2][5];
  longint made_bad_total  [2];
  longint symbols_placed  [2];
  longint lanes_placed    [2];
  longint lane_corrections[2][64];

  // ---------------------------------------------------------------------------
  // Lane monitor state, per direction
  // ---------------------------------------------------------------------------
  longint   wire_next     [2];   // number of the next new data flit
  longint   ack_abs       [2];   // far acknowledge of the transmitter of direction d
  longint   u_hist        [2][HIST];
  payload_t first_content [2][longint];
  int       sends         [2][longint];
  longint   wire_flits    [2];
  longint   wire_data     [2];
  longint   wire_replays  [2];
  longint   wire_idle     [2];
  longint   wire_naks     [2];
  longint   wire_replays_of[2][longint];
  int       max_nak_count [2];
  bit       logging       [2];

  typedef struct {
    longint      cycle;
    kind_e       kind;
    longint      n;
    bit          nak_valid;
    int unsigned nak_first;
    int unsigned nak_count;
    bit          bad;
  } wire_log_t;
  wire_log_t wire_log [2][$];

  // Runs handed to the transmitter through o_nak_take, per side
  typedef struct {
    longint   cycle;
    nak_run_t run;
    bit       excused;
  } taken_t;
  taken_t taken_q [2][$];

  // Replays that the transmitter of direction d may send
  int     replay_credit [2][longint];
  longint timer_due     [2];   // clock of a timer expiry not yet replayed, or -1

  // Flit in the channel
  typedef struct {
    longint            arrive;
    logic [FLIT_W-1:0] flit;
    logic [FLIT_W-1:0] sent;
    bit                fatal;
    kind_e             kind;
    longint            n;        // data flit number, or the next number of an idle flit
    bit                bad;
  } hop_t;
  hop_t channel [2][$];

  // Transmitter side history for the timing checks
  logic                   tick_hist   [2][HIST];
  logic                   run_hist    [2][HIST];
  logic                   cover_v_hist[2][HIST];
  logic [CRC_COVER_W-1:0] cover_hist  [2][HIST];
  logic [MAX_STREAMS-1:0][FREED_W-1:0] freed_hist [2][HIST];
  longint                 local_ack_hist [2][HIST];

  function automatic int hist_at(longint c);
    return int'(c % HIST);
  endfunction

  // Absolute number closest below a reference, from 9 bits
  function automatic longint abs_below(longint reference, int unsigned value);
    return reference - longint'((reference - longint'(value)) & (SEQ_MOD - 1));
  endfunction

  // Flit as it enters the channel: lane monitor checks, then the faults
  function automatic hop_t enter_channel(int d, logic [FLIT_W-1:0] f);
    hop_t        hop;
    fields_t     x;
    verdict_t    v;
    kind_e       kind;
    longint      n;
    longint      back;
    longint      u_now;
    longint      u_read;
    bit          hit;
    logic [FLIT_W-1:0] g;

    x = flit_fields(f);
    v = judge(f);
    wire_flits[d]++;
    mon_check(v.good && v.corrected == '0,
              $sformatf("direction %0d parity or CRC wrong on the lanes", d));
    mon_check(x.reserved_ok, $sformatf("direction %0d reserved bits or map entry 13 set", d));
    mon_check(!x.nak_bit, $sformatf("direction %0d header NAK bit set", d));
    mon_check(x.slot_count <= MAX_SLOTS, $sformatf("direction %0d slot count %0d", d,
              x.slot_count));
    if (x.nak_valid) begin
      mon_check(x.nak_count >= 1 && x.nak_count <= DEPTH,
                $sformatf("direction %0d NAK count %0d", d, x.nak_count));
    end else begin
      mon_check(x.nak_first == 0 && x.nak_count == 0,
                $sformatf("direction %0d NAK fields set without NAK valid", d));
    end

    // Acknowledge of the local receiver and freed counts, both written afresh
    begin
      bit ack_ok;
      bit freed_ok;
      ack_ok   = 1'b0;
      freed_ok = 1'b0;
      for (int k = 3; k < 16; k++) begin
        if ((local_ack_hist[d][hist_at(cycle - k)] & (SEQ_MOD - 1)) == x.ack) ack_ok = 1'b1;
        if (freed_hist[d][hist_at(cycle - k)] == x.freed) freed_ok = 1'b1;
      end
      mon_check(ack_ok, $sformatf("direction %0d acknowledge %0d is no recent e - 1", d, x.ack));
      mon_check(freed_ok, $sformatf("direction %0d freed counts are no recent local value", d));
    end

    // Data flits in order, replays of sent and unacknowledged flits
    u_now  = ack_abs[d] + 1;
    u_read = u_hist[d][hist_at(cycle - 2)];
    if (x.slot_count == 0) begin
      kind = FLIT_IDLE;
      n    = wire_next[d];
      wire_idle[d]++;
      mon_check(x.seq == n % SEQ_MOD, $sformatf("direction %0d idle flit carries %0d, next %0d",
                d, x.seq, n));
      mon_check(x.payload == '0, $sformatf("direction %0d idle flit with payload", d));
    end else if (x.seq == wire_next[d] % SEQ_MOD) begin
      kind = FLIT_DATA;
      n    = wire_next[d];
      wire_data[d]++;
      wire_next[d]++;
      first_content[d][n] = x.payload;
      mon_check(n - u_now < DEPTH, $sformatf("direction %0d flit %0d beyond the window (u %0d)",
                d, n, u_now));
      mon_check(x.payload === payload_of(d, n),
                $sformatf("direction %0d new flit %0d differs from the payload taken", d, n));
    end else begin
      kind = FLIT_REPLAY;
      back = longint'((wire_next[d] - longint'(x.seq)) & (SEQ_MOD - 1));
      n    = wire_next[d] - back;
      wire_replays[d]++;
      if (!wire_replays_of[d].exists(n)) wire_replays_of[d][n] = 0;
      wire_replays_of[d][n]++;
      if (back > DEPTH || n < 0 || !first_content[d].exists(n)) begin
        mon_fail($sformatf("direction %0d replay of %0d never sent", d, n));
      end else begin
        mon_check(x.payload === first_content[d][n],
                  $sformatf("direction %0d replay of %0d differs from its first send", d, n));
        // The read is issued in the clock before the flit cycle (the tick 5
        // clocks before this one). An acknowledge on i_far 3 clocks before
        // that tick or earlier has been taken by then.
        if (n < u_read) begin
          longint acked;
          acked = ack_cycle_of(d, n);
          mon_check(acked > cycle - 1 - TX_LATENCY - 3,
                    $sformatf("direction %0d replay of %0d in the flit cycle of clock %0d, acknowledged on i_far in clock %0d",
                              d, n, cycle - 1 - TX_LATENCY, acked));
        end
      end

      // Requested by a run, a timer expiry or the replay after a retrain
      if (replay_credit[d].exists(n) && replay_credit[d][n] > 0) begin
        replay_credit[d][n]--;
      end else if (timer_due[d] >= 0 && cycle - timer_due[d] <= 4 * BEATS + 12 && n <= u_now) begin
        timer_due[d] = -1;
      end else begin
        mon_fail($sformatf("direction %0d replay of %0d not requested (u %0d, next %0d, taken %0d)",
                           d, n, u_now, wire_next[d], gen_count[d]));
      end
    end
    if (kind == FLIT_DATA || kind == FLIT_REPLAY) begin
      if (!sends[d].exists(n)) sends[d][n] = 0;
    end

    // NAK run against the run taken from the local receiver
    if (x.nak_valid) begin
      wire_naks[d]++;
      if (int'(x.nak_count) > max_nak_count[d]) max_nak_count[d] = x.nak_count;
      if (taken_q[d].size() == 0) begin
        mon_fail($sformatf("direction %0d NAK run (%0d, %0d) never taken", d, x.nak_first,
                           x.nak_count));
      end else begin
        mon_check(taken_q[d][0].run.first == x.nak_first && taken_q[d][0].run.count == x.nak_count,
                  $sformatf("direction %0d NAK run (%0d, %0d) is not the run taken (%0d, %0d)", d,
                            x.nak_first, x.nak_count, taken_q[d][0].run.first,
                            taken_q[d][0].run.count));
        void'(taken_q[d].pop_front());
      end
      wire_nak_seen(d, x.nak_first, x.nak_count);
    end

    // Faults
    hit = 1'b0;
    g   = f;
    if (kind == FLIT_DATA || kind == FLIT_REPLAY) begin
      if (lose_send[d].exists(n) && lose_send[d][n][sends[d][n]]) hit = 1'b1;
      if (lose_always[d] == n) hit = 1'b1;
      sends[d][n]++;
    end
    for (int k = 0; k < 5; k++) begin
      if (lose_kind[d][k] != 0 && kind_matches(kind_e'(k), kind, x.nak_valid)) begin
        lose_kind[d][k]--;
        hit = 1'b1;
      end
    end
    if (x.nak_valid && lose_nak_first[d] == int'(x.nak_first)) begin
      lose_nak_first[d] = -1;
      hit               = 1'b1;
    end
    if (blackout[d]) hit = 1'b1;
    if (!faults_quiet && (!lose_data_only[d] || kind != FLIT_IDLE) && rand_ppm(lose_ppm[d])) begin
      hit = 1'b1;
    end
    if (hit) begin
      g = make_bad(g);
      made_bad[d][kind]++;
      if (x.nak_valid) made_bad[d][FLIT_NAK]++;
      made_bad_total[d]++;
    end else begin
      // Single symbol errors and lanes, each to be corrected or reported
      foreach (symbol_reqs[d][i]) begin
        if (kind_matches(symbol_reqs[d][i].kind, kind, x.nak_valid)) begin
          if (symbol_reqs[d][i].lane >= 0) begin
            g = invert_lane(g, symbol_reqs[d][i].lane);
            lanes_placed[d]++;
          end else begin
            g = add_symbol(g, symbol_reqs[d][i].codeword, symbol_reqs[d][i].symbol,
                           symbol_reqs[d][i].value);
            symbols_placed[d]++;
          end
          symbol_reqs[d].delete(i);
          break;
        end
      end
      if (!faults_quiet && rand_ppm(symbol_ppm[d])) begin
        g = add_symbol(g, rand_range(0, CODEWORDS - 1), rand_range(0, SYMBOLS - 1),
                       8'(rand_range(1, 255)));
        symbols_placed[d]++;
      end
      if (!judge(g).good) begin
        made_bad[d][kind]++;
        made_bad_total[d]++;
      end
    end

    if (debug && kind != FLIT_IDLE) begin
      $display("DEBUG %0d dir %0d %s %0d u %0d taken %0d nak %0d", cycle, d, kind.name(), n, u_now,
               gen_count[d], x.nak_valid);
    end
    if (logging[d]) begin
      wire_log[d].push_back('{cycle, kind, n, x.nak_valid, x.nak_first, x.nak_count, hit});
    end
    hop.arrive = cycle + DELAY;
    hop.flit   = g;
    hop.sent   = f;
    hop.kind   = kind;
    hop.n      = n;
    hop.bad    = hit;
    hop.fatal  = 1'b0;
    if (fatal_next[d] && kind == FLIT_IDLE && !hit) begin
      // Slot count 14 on a good flit, CRC and parity made anew
      logic [FLIT_W-1:0] raw;
      raw        = f;
      raw[3:0]   = 4'd14;
      snz_tb_fec_encode(raw, hop.flit);
      hop.fatal     = 1'b1;
      fatal_next[d] = 1'b0;
      fatal_cycle   = cycle;
    end
    return hop;
  endfunction

  function automatic bit kind_matches(kind_e want, kind_e kind, bit nak_valid);
    case (want)
      FLIT_ANY: return 1'b1;
      FLIT_NAK: return nak_valid;
      default:  return want == kind;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Receiver mirror, per receiving side r (direction 1 - r)
  // ---------------------------------------------------------------------------
  // Timing-free parts of section 13.6.2: which numbers were received, the
  // highest next number seen, the runs found, duplicates, and the outcome of
  // every flit by section 13.5.
  typedef struct {
    longint first;
    longint count;
    longint cycle;
    bit     optional;
  } found_t;

  typedef struct {
    longint               cycle;
    logic [FEC_SEQ_W-1:0] ack;
    bit                   nak_valid;
    int unsigned          nak_first;
    int unsigned          nak_count;
    logic [MAX_STREAMS-1:0][FREED_W-1:0] freed;
  } far_exp_t;

  typedef struct {
    longint                             cycle;
    bit                                 optional;
    bit                                 corrected_flit;
    bit                                 uncorrectable;
    bit                                 bad_after;
    logic [CODEWORDS-1:0]               symbol_valid;
    logic [CODEWORDS-1:0][SYMBOL_W-1:0] lane;
  } counted_exp_t;

  longint       received   [2][longint];   // cycle of the first good copy
  longint       max_behind [2];
  longint       exit_cycle [longint];
  longint       h_abs      [2];
  bit           ref_synced [2];
  longint       ref_bad_row[2];
  bit           ref_run_on [2];
  found_t       found_q    [2][$];
  far_exp_t     far_q      [2][$];
  counted_exp_t counted_q  [2][$];
  longint       retrain_edge[2];
  bit           nak_storm;

  // Expected counts
  longint exp_dups      [2];
  longint exp_seq_err   [2];
  longint exp_bad       [2];
  longint exp_unc       [2];
  longint exp_bad_after [2];
  longint exp_corr_flits[2];
  longint exp_symbols   [2][64];
  longint exp_bad_runs  [2];
  longint exp_far       [2];
  longint exp_far_naks  [2];
  longint found_runs    [2];
  longint found_requested[2];
  longint timer_runs    [2];
  longint first_timer_run [2];   // clocks from the last delivery to the first timer run
  longint first_expiry    [2];   // clocks from the last acknowledge progress to the first expiry

  function automatic void arrive(int r, hop_t hop);
    verdict_t v;
    fields_t  x;
    longint   next_shown;
    bit       counted;
    v = judge(hop.flit);
    x = flit_fields(hop.sent);
    if (hop.bad) mon_check(!v.good, "bench: a flit made bad decodes good");
    if (hop.fatal) begin
      ref_synced[r] = 1'b1;
      return;
    end

    // Section 13.5 counting
    if (rx_retrain[r]) ref_synced[r] = 1'b0;
    if (v.good) ref_synced[r] = 1'b1;
    counted = ref_synced[r] && !rx_retrain[r];
    if (counted) begin
      if (v.good) begin
        ref_bad_row[r] = 0;
        ref_run_on[r]  = 1'b0;
      end else begin
        exp_bad[r]++;
        ref_bad_row[r]++;
        if (bad_threshold != 0 && ref_bad_row[r] >= bad_threshold && !ref_run_on[r]) begin
          ref_run_on[r] = 1'b1;
          exp_bad_runs[r]++;
        end
      end
      if (v.any_unc) exp_unc[r]++;
      if (!v.any_unc && !v.crc_after) exp_bad_after[r]++;
      if (v.good && v.corrected != '0) exp_corr_flits[r]++;
      for (int c = 0; c < int'(CODEWORDS); c++) begin
        if (v.corrected[c]) exp_symbols[r][v.lane[c]]++;
      end
      if (!v.good || v.corrected != '0) begin
        counted_q[r].push_back('{cycle, cycle - retrain_edge[r] < 12, v.good && v.corrected != '0, v.any_unc,
                                 !v.any_unc && !v.crc_after, v.corrected, v.lane});
      end
    end
    if (!v.good) return;

    // Header fields towards the local transmitter
    exp_far[r]++;
    if (x.nak_valid) exp_far_naks[r]++;
    far_q[r].push_back('{cycle, x.ack, x.nak_valid, x.nak_first, x.nak_count, x.freed});

    // Next number shown and the run it finds
    next_shown = hop.kind == FLIT_IDLE ? hop.n : hop.n + 1;
    if (next_shown > h_abs[r]) begin
      longint last_missing;
      last_missing = hop.kind == FLIT_IDLE ? next_shown - 1 : next_shown - 2;
      if (last_missing >= h_abs[r]) begin
        exp_seq_err[r]++;
        found_runs[r]++;
        if (!rx_retrain[r] || cycle - retrain_edge[r] < 12) begin
          found_q[r].push_back('{h_abs[r], last_missing - h_abs[r] + 1, cycle,
                                 nak_storm || rx_retrain[r] || cycle - retrain_edge[r] < 12});
        end
      end
      h_abs[r] = next_shown;
    end
    mon_check(h_abs[r] - delivered[1-r] <= DEPTH + 2 * RX_LATENCY,
              $sformatf("bench: side %0d sees %0d beyond e %0d", r, h_abs[r], delivered[1-r]));

    // Duplicate or first good copy
    if (hop.kind != FLIT_IDLE) begin
      if (received[r].exists(hop.n)) begin
        exp_dups[r]++;
        if (delivered[1-r] - hop.n > max_behind[r]) max_behind[r] = delivered[1-r] - hop.n;
      end else begin
        received[r][hop.n] = cycle;
        if (hop.kind == FLIT_DATA) exit_cycle[hop.n] = cycle;
      end
    end
  endfunction

  // A NAK run on the lanes of direction d comes from the receiver of side d
  function automatic void wire_nak_seen(int d, int unsigned first, int unsigned count);
    longint f_abs;
    bit     matched;
    f_abs   = abs_below(h_abs[d] - 1, first);
    matched = 1'b0;
    while (found_q[d].size() != 0) begin
      if (found_q[d][0].first == f_abs && found_q[d][0].count == longint'(count)) begin
        matched = 1'b1;
        found_requested[d]++;
        void'(found_q[d].pop_front());
        break;
      end else if (found_q[d][0].optional) begin
        void'(found_q[d].pop_front());
      end else begin
        break;
      end
    end
    if (matched) return;

    // Otherwise a NAK timer run from e, missing, and ending at the first held
    // number or at h - 1
    timer_runs[d]++;
    if (first_timer_run[d] < 0) first_timer_run[d] = cycle - last_acc[d];
    mon_check(f_abs >= delivered[1-d] - 64 && f_abs <= delivered[1-d],
              $sformatf("side %0d run (%0d, %0d) neither found nor from e (%0d)", d, f_abs, count,
                        delivered[1-d]));
    mon_check(f_abs + longint'(count) <= h_abs[d], $sformatf("side %0d timer run (%0d, %0d) beyond h %0d", d,
              f_abs, count, h_abs[d]));
    for (longint k = f_abs; k < f_abs + longint'(count); k++) begin
      if (received[d].exists(k) && cycle - received[d][k] > 30) begin
        mon_fail($sformatf("side %0d timer run (%0d, %0d) covers %0d held since %0d", d, f_abs,
                           count, k, received[d][k]));
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channel with a fixed delay, and the per-clock monitors
  // ---------------------------------------------------------------------------
  bit     channel_open [2];
  longint tx_retrain_cycle [2];

  always @(posedge clk) begin
    for (int d = 0; d < 2 && out_of_reset; d++) begin
      hop_t hop;
      int   r;
      r = 1 - d;

      // History for the checks that look back
      tick_hist[d][hist_at(cycle)]      = tick[d];
      run_hist[d][hist_at(cycle)]       = link_up && !tx_retrain[d] && cycle - up_cycle > 8;
      cover_v_hist[d][hist_at(cycle)]   = cover_valid[d];
      cover_hist[d][hist_at(cycle)]     = covered[d];
      freed_hist[d][hist_at(cycle)]     = freed[d];
      local_ack_hist[d][hist_at(cycle)] = local_ack[d];
      u_hist[d][hist_at(cycle)]         = ack_abs[d] + 1;

      // Transmitter timing: a flit exactly 4 clocks after each tick, its
      // covered bits 3 clocks ahead, bytes 232 to 239 zero and the CRC
      if (tx_valid[d] && link_up) begin
        mon_check(tick_hist[d][hist_at(cycle - TX_LATENCY)],
                  $sformatf("side %0d flit not %0d clocks after a tick", d, TX_LATENCY));
        mon_check(cover_v_hist[d][hist_at(cycle - COVER_AHEAD)]
                  && cover_hist[d][hist_at(cycle - COVER_AHEAD)] == tx_flit[d][CRC_COVER_W-1:0],
                  $sformatf("side %0d covered bits not 3 clocks ahead of the flit", d));
        mon_check(tx_flit[d][PARITY_LSB+:PARITY_W] == '0 && crc_good(tx_flit[d]),
                  $sformatf("side %0d flit CRC or bytes 232 to 239", d));
      end else if (tick_hist[d][hist_at(cycle - TX_LATENCY)]) begin
        bit running;
        running = 1'b1;
        for (int k = 0; k <= int'(TX_LATENCY); k++) begin
          running &= run_hist[d][hist_at(cycle - k)];
        end
        if (running) mon_fail($sformatf("side %0d tick without a flit", d));
      end

      // Runs taken from the local receiver
      if (nak_take[d]) begin
        mon_check(nak_valid[d], $sformatf("side %0d takes a run from an empty queue", d));
        taken_q[d].push_back('{cycle, nak[d], 1'b0});
      end
      if (tx_retrain[d] || !link_up) begin
        foreach (taken_q[d][i]) taken_q[d][i].excused = 1'b1;
      end
      while (taken_q[d].size() != 0 && cycle - taken_q[d][0].cycle > 12) begin
        if (!taken_q[d][0].excused) begin
          mon_fail($sformatf("side %0d run (%0d, %0d) taken but not sent", d,
                             taken_q[d][0].run.first, taken_q[d][0].run.count));
        end
        void'(taken_q[d].pop_front());
      end

      // Channel entry and exit. Flits that meet closed lanes are lost.
      if (enc_valid[d] && link_up) begin
        hop = enter_channel(d, enc_flit[d]);
        if (channel_open[d]) channel[d].push_back(hop);
      end
      dec_in_valid[r] <= 1'b0;
      if (!link_up) channel[d].delete();
      if (channel[d].size() != 0 && channel[d][0].arrive <= cycle) begin
        hop = channel[d].pop_front();
        arrive(r, hop);
        dec_in_valid[r] <= 1'b1;
        dec_in_flit[r]  <= hop.flit;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receiver ports against the mirror
  // ---------------------------------------------------------------------------
  longint acc_steps   [2];
  longint quiet_since [2];
  longint nak_wait    [2];
  longint synced_for  [2];

  always @(posedge clk) begin
    for (int s = 0; s < 2 && out_of_reset; s++) begin
      // Acknowledge e - 1, one step per delivery
      if (!link_up) begin
        acc_steps[s] = -1;
      end else begin
        longint now_abs;
        now_abs = acc_steps[s];
        if (local_ack[s] != FEC_SEQ_W'(now_abs)) begin
          mon_check(local_ack[s] == FEC_SEQ_W'(now_abs + 1),
                    $sformatf("side %0d acknowledge jumps to %0d from %0d", s, local_ack[s],
                              now_abs % SEQ_MOD));
          acc_steps[s]++;
        end
        if (acc_valid[s]) quiet_since[s] = cycle;
        if (cycle - quiet_since[s] > 3) begin
          mon_check(acc_steps[s] == delivered[1-s] - 1,
                    $sformatf("side %0d acknowledge %0d after %0d deliveries", s, local_ack[s],
                              delivered[1-s]));
        end
      end

      // Header fields of every good flit, in order
      if (far_valid[s] && fatal_window) begin
        if (far_q[s].size() != 0) void'(far_q[s].pop_front());
      end else if (far_valid[s]) begin
        if (far_q[s].size() == 0) begin
          mon_fail($sformatf("side %0d far fields of no good flit", s));
        end else begin
          far_exp_t e;
          e = far_q[s].pop_front();
          mon_check(far[s].ack == e.ack && far[s].nak_valid == e.nak_valid
                    && far[s].freed == e.freed
                    && (!e.nak_valid || (far[s].nak.first == FEC_SEQ_W'(e.nak_first)
                                         && far[s].nak.count == FEC_SEQ_W'(e.nak_count))),
                    $sformatf("side %0d far fields differ from the good flit", s));
        end
        take_far(s);
      end

      // Flits counted by section 13.5, in order where they corrected or failed
      if (rx_fec_event[s].counted) begin
        if (rx_fec_event[s].corrected_flit || rx_fec_event[s].uncorrectable_flit
            || rx_fec_event[s].bad_after_correction || rx_fec_event[s].symbol_valid != '0) begin
          if (counted_q[s].size() == 0) begin
            mon_fail($sformatf("side %0d correction or bad flit reported for a clean flit", s));
          end else begin
            counted_exp_t e;
            bit           lanes_ok;
            e = counted_q[s].pop_front();
            while (e.optional && counted_q[s].size() != 0 && e.uncorrectable
                   != rx_fec_event[s].uncorrectable_flit) begin
              e = counted_q[s].pop_front();
            end
            lanes_ok = rx_fec_event[s].symbol_valid == e.symbol_valid;
            for (int c = 0; c < int'(CODEWORDS); c++) begin
              if (e.symbol_valid[c] && rx_fec_event[s].symbol_lane[c] != e.lane[c]) lanes_ok = 0;
            end
            mon_check(rx_fec_event[s].corrected_flit == e.corrected_flit
                      && rx_fec_event[s].uncorrectable_flit == e.uncorrectable
                      && rx_fec_event[s].bad_after_correction == e.bad_after && lanes_ok,
                      $sformatf("side %0d counted flit outcome %b%b%b/%b/%h differs from %b%b%b/%b/%h", s,
                                rx_fec_event[s].corrected_flit,
                                rx_fec_event[s].uncorrectable_flit,
                                rx_fec_event[s].bad_after_correction,
                                rx_fec_event[s].symbol_valid, rx_fec_event[s].symbol_lane,
                                e.corrected_flit, e.uncorrectable, e.bad_after, e.symbol_valid,
                                e.lane));
          end
        end
      end

      // Synchronized from the first good flit since link-up or retrain
      if (!link_up_q || (rx_retrain[s] && cycle - retrain_edge[s] > 2)) begin
        mon_check(!synced[s], $sformatf("side %0d synchronized while down or in a retrain", s));
      end
      if (ref_synced[s] && link_up_q) begin
        synced_for[s]++;
      end else begin
        synced_for[s] = 0;
      end
      if (synced_for[s] > 2 * RX_LATENCY && !rx_retrain[s]) begin
        mon_check(synced[s], $sformatf("side %0d not synchronized after a good flit", s));
      end

      // The head run leaves with the next flit, and none waits through a retrain
      if (nak_valid[s] && !nak_take[s] && link_up && !tx_retrain[s] && !rx_retrain[s]) begin
        nak_wait[s]++;
        mon_check(nak_wait[s] <= BEATS + 3,
                  $sformatf("side %0d NAK run waits while flits are sent", s));
      end else begin
        nak_wait[s] = 0;
      end
      if (rx_retrain[s] && cycle - retrain_edge[s] > 2) begin
        mon_check(!nak_valid[s], $sformatf("side %0d NAK run queued during a retrain", s));
      end

      // Every good flit gives its far fields, and every counted flit that
      // corrected or failed is reported, within the receive latency
      if (!link_up) begin
        far_q[s].delete();
        counted_q[s].delete();
      end
      while (far_q[s].size() != 0 && cycle - far_q[s][0].cycle > 4 + RX_LATENCY) begin
        mon_fail($sformatf("side %0d good flit of cycle %0d gave no far fields", s,
                           far_q[s][0].cycle));
        void'(far_q[s].pop_front());
      end
      while (counted_q[s].size() != 0 && cycle - counted_q[s][0].cycle > 4 + RX_LATENCY) begin
        if (!counted_q[s][0].optional) begin
          mon_fail($sformatf("side %0d corrected or bad flit of cycle %0d not reported", s,
                             counted_q[s][0].cycle));
        end
        void'(counted_q[s].pop_front());
      end

      // Found runs must leave within the depth of the NAK send queue
      while (found_q[s].size() != 0
             && cycle - found_q[s][0].cycle > 40 + 2 * NAK_RUNS * BEATS) begin
        if (!found_q[s][0].optional) begin
          mon_fail($sformatf("side %0d found run (%0d, %0d) not requested", s,
                             found_q[s][0].first, found_q[s][0].count));
        end
        void'(found_q[s].pop_front());
      end
    end
  end

  longint retrain_end [2];
  longint credited_to [2];

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (cycle - retrain_end[s] <= 2 * BEATS + 2) begin
        for (longint k = credited_to[s]; k < gen_count[s]; k++) begin
          if (!replay_credit[s].exists(k)) replay_credit[s][k] = 0;
          replay_credit[s][k]++;
        end
        if (gen_count[s] > credited_to[s]) credited_to[s] = gen_count[s];
      end
    end
  end

  // Clock in which a far acknowledge first covered number n
  typedef struct {
    longint ack;
    longint cycle;
  } ack_step_t;
  ack_step_t ack_steps [2][$];

  function automatic longint ack_cycle_of(int s, longint n);
    foreach (ack_steps[s][i]) begin
      if (ack_steps[s][i].ack >= n) return ack_steps[s][i].cycle;
    end
    return cycle;
  endfunction

  // Far acknowledge and NAK run as the transmitter of side s takes them
  function automatic void take_far(int s);
    longint adv;
    longint u;
    longint n;
    adv = longint'((longint'(far[s].ack) - ack_abs[s]) & (SEQ_MOD - 1));
    if (ack_abs[s] + adv <= gen_count[s] - 1) begin
      mon_check(ack_abs[s] + adv <= delivered[s] - 1,
                $sformatf("direction %0d acknowledge %0d ahead of delivery", s, far[s].ack));
      ack_abs[s] += adv;
      if (adv != 0) begin
        ack_steps[s].push_back('{ack_abs[s], cycle});
        if (ack_steps[s].size() > 64) void'(ack_steps[s].pop_front());
      end
    end
    if (far[s].nak_valid && !tx_retrain[s]) begin
      u = ack_abs[s] + 1;
      n = abs_below(gen_count[s] - 1, far[s].nak.first);
      for (longint k = n; k < n + longint'(far[s].nak.count); k++) begin
        if (k >= u && k < gen_count[s]) begin
          if (!replay_credit[s].exists(k)) replay_credit[s][k] = 0;
          replay_credit[s][k]++;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Event counters and the link manager's retrain rules
  // ---------------------------------------------------------------------------
  longint ev_data      [2];
  longint ev_replay_st [2];
  longint ev_timer     [2];
  longint ev_no_prog   [2];
  longint ev_replays   [2];
  longint ev_nak_rcv   [2];
  longint ev_nak_drop  [2];
  longint ev_nak_sent  [2];
  longint ev_replayed  [2];
  longint ev_crc       [2];
  longint ev_seq       [2];
  longint ev_dup       [2];
  longint ev_fatal     [2];
  longint ev_corr      [2];
  longint ev_unc       [2];
  longint ev_bad_after [2];
  longint ev_counted   [2];
  longint ev_symbols   [2][64];
  longint ev_bad_runs  [2];
  int     np_count     [2];
  int     retrain_threshold;
  bit     auto_retrain;
  int     retrains;
  int     link_downs;
  int     retrain_req;   // side asking, or -1
  bit     expect_fatal;

  // Clock of the last head replay reported before this one
  longint last_head [2];

  always @(posedge clk) begin
    for (int s = 0; s < 2 && out_of_reset; s++) begin
      if (tx_event[s].replay_start && !tx_event[s].timer_expiry) last_head[s] = cycle;
      if (tx_event[s].replay_start) begin
        ev_replay_st[s]++;
        if (!rx_retrain[s]) begin
          np_count[s] = tx_event[s].no_progress ? np_count[s] + 1 : 1;
          if (auto_retrain && retrain_threshold != 0 && np_count[s] >= retrain_threshold
              && retrain_req < 0) begin
            retrain_req = s;
          end
        end
      end
      if (tx_event[s].no_progress && !tx_event[s].replay_start) begin
        mon_fail($sformatf("side %0d no_progress without replay_start", s));
      end
      mon_check(!tx_event[s].nak_received, $sformatf("side %0d CRC-mode nak_received", s));
      mon_check(!rx_event[s].nak_sent, $sformatf("side %0d CRC-mode nak_sent", s));
      if (tx_event[s].timer_expiry) begin
        if (ev_timer[s] == 0) begin
          longint cleared;
          cleared = ack_steps[s].size() == 0 ? first_take[s] : ack_steps[s][$].cycle;
          if (last_head[s] > cleared) cleared = last_head[s];
          first_expiry[s] = cycle - cleared;
        end
        ev_timer[s]++;
        timer_due[s] = cycle;
      end
      ev_data[s]      += longint'(tx_event[s].data_flit);
      ev_no_prog[s]   += longint'(tx_event[s].no_progress);
      ev_replays[s]   += longint'(tx_fec_event[s].replays);
      ev_nak_rcv[s]   += longint'(tx_fec_event[s].nak_received);
      ev_nak_drop[s]  += longint'(tx_fec_event[s].nak_dropped);
      ev_nak_sent[s]  += longint'(tx_fec_event[s].nak_sent);
      ev_replayed[s]  += longint'(tx_fec_event[s].flit_replayed);
      ev_crc[s]       += longint'(rx_event[s].crc_error);
      ev_seq[s]       += longint'(rx_event[s].seq_error);
      ev_dup[s]       += longint'(rx_event[s].duplicate);
      ev_fatal[s]     += longint'(rx_event[s].fatal);
      ev_corr[s]      += longint'(rx_fec_event[s].corrected_flit);
      ev_unc[s]       += longint'(rx_fec_event[s].uncorrectable_flit);
      ev_bad_after[s] += longint'(rx_fec_event[s].bad_after_correction);
      ev_counted[s]   += longint'(rx_fec_event[s].counted);
      ev_bad_runs[s]  += longint'(bad_run[s]);
      for (int c = 0; c < int'(CODEWORDS); c++) begin
        if (rx_fec_event[s].symbol_valid[c]) ev_symbols[s][rx_fec_event[s].symbol_lane[c]]++;
      end
      if (rx_event[s].fatal && !expect_fatal) mon_fail($sformatf("side %0d fatal event", s));
      if (bad_run[s] && auto_retrain && retrain_req < 0 && !rx_retrain[s]) retrain_req = s;
    end
  end

  // ---------------------------------------------------------------------------
  // Retrain and link down
  // ---------------------------------------------------------------------------
  // The asker enters RETRAIN at once and keeps sending. The far side enters on
  // the asker's message and stops its flits, the asker stops two clocks after
  // the far message, and the lanes leave DATA 16 clocks later, which loses
  // every flit in flight.
  int unsigned retrain_clocks;
  int unsigned message_clocks;

  task automatic do_retrain(int asker);
    int far_side;
    far_side = 1 - asker;
    retrains++;
    @(negedge clk);
    lose_always[0] = -1;
    lose_always[1] = -1;
    rx_retrain[asker] = 1'b1;
    retrain_edge[asker] = cycle;
    foreach (found_q[asker][i]) found_q[asker][i].optional = 1'b1;
    foreach (counted_q[asker][i]) counted_q[asker][i].optional = 1'b1;
    repeat (message_clocks) @(negedge clk);
    rx_retrain[far_side] = 1'b1;
    tx_retrain[far_side] = 1'b1;
    retrain_edge[far_side] = cycle;
    foreach (found_q[far_side][i]) found_q[far_side][i].optional = 1'b1;
    foreach (counted_q[far_side][i]) counted_q[far_side][i].optional = 1'b1;
    repeat (message_clocks + 2) @(negedge clk);
    tx_retrain[asker] = 1'b1;
    repeat (16) @(negedge clk);
    for (int d = 0; d < 2; d++) begin
      channel_open[d] = 1'b0;
      channel[d].delete();
      taken_q[d].delete();
    end
    repeat (retrain_clocks) @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      // The replay after the retrain sends every unacknowledged flit, up to
      // the flits taken while the transmitter resumes
      retrain_end[s]  = cycle;
      credited_to[s]  = ack_abs[s] + 1;
      np_count[s]     = 0;
      channel_open[s] = 1'b1;
      retrain_edge[s] = cycle;
      ref_synced[s]   = 1'b0;
      rx_retrain[s]   = 1'b0;
      tx_retrain[s]   = 1'b0;
    end
  endtask

  initial begin
    retrain_req = -1;
    forever begin
      @(posedge clk);
      if (retrain_req >= 0) begin
        do_retrain(retrain_req);
        retrain_req = -1;
      end
    end
  end

  // Link down and up again: both sides restart from 0 and what was in
  // flight is lost
  task automatic link_down(int unsigned clocks_down);
    link_downs++;
    for (int d = 0; d < 2; d++) begin
      foreach (found_q[d][i]) found_q[d][i].optional = 1'b1;
    end
    @(negedge clk);
    link_up     = 1'b0;
    link_active = 1'b0;
    repeat (clocks_down) @(negedge clk);
    for (int d = 0; d < 2; d++) begin
      lost[d] += gen_count[d] - delivered[d];
      epoch[d]++;
      reset_direction(d);
    end
    link_up  = 1'b1;
    up_cycle = cycle;
    repeat (8) @(negedge clk);
    link_active = 1'b1;
  endtask

  // Per-direction state of one link epoch
  function automatic void reset_direction(int d);
    gen_count[d] = 0;
    delivered[d] = 0;
    gap_left[d]  = 0;
    channel[d].delete();
    channel_open[d] = 1'b1;
    wire_next[d] = 0;
    ack_abs[d]   = -1;
    ack_steps[d].delete();
    for (int i = 0; i < int'(HIST); i++) u_hist[d][i] = 0;
    first_content[d].delete();
    sends[d].delete();
    lose_send[d].delete();
    taken_q[d].delete();
    replay_credit[d].delete();
    timer_due[d] = -1;
    retrain_end[d] = -1000;
    received[d].delete();
    h_abs[d]      = 0;
    ref_synced[d] = 1'b0;
    ref_bad_row[d] = 0;
    ref_run_on[d] = 1'b0;
    found_q[d].delete();
    far_q[d].delete();
    counted_q[d].delete();
    acc_steps[d] = -1;
    quiet_since[d] = cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  task automatic start_test(string name);
    test_name = name;
    $display("INFO start %s at cycle %0d", name, cycle);
    @(negedge clk);
    link_up     = 1'b0;
    link_active = 1'b0;
    repeat (8) @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      epoch[s]++;
      reset_direction(s);
      gen_on[s] = 1'b0;          gen_limit[s] = 0;         gap_pct[s] = 0;
      gap_max[s] = 0;            lost[s] = 0;              last_acc[s] = 0;
      lose_ppm[s] = 0;           lose_data_only[s] = 1'b0; symbol_ppm[s] = 0;
      blackout[s] = 1'b0;        lose_nak_first[s] = -1;   symbol_reqs[s].delete();
      fatal_next[s] = 1'b0;      lose_always[s] = -1;      max_behind[s] = 0;
      for (int k = 0; k < 5; k++) begin
        lose_kind[s][k] = 0;
        made_bad[s][k]  = 0;
      end
      made_bad_total[s] = 0;     symbols_placed[s] = 0;    lanes_placed[s] = 0;
      wire_flits[s] = 0;         wire_data[s] = 0;         wire_replays[s] = 0;
      wire_idle[s] = 0;          wire_naks[s] = 0;         max_nak_count[s] = 0;
      wire_replays_of[s].delete(); wire_log[s].delete();   logging[s] = 1'b0;
      exp_dups[s] = 0;           exp_seq_err[s] = 0;       exp_bad[s] = 0;
      exp_unc[s] = 0;            exp_bad_after[s] = 0;     exp_corr_flits[s] = 0;
      exp_bad_runs[s] = 0;       exp_far[s] = 0;           exp_far_naks[s] = 0;
      found_runs[s] = 0;         found_requested[s] = 0;   timer_runs[s] = 0;
      first_timer_run[s] = -1;   first_expiry[s] = -1;      last_head[s] = -1;
      ev_data[s] = 0;            ev_replay_st[s] = 0;      ev_timer[s] = 0;
      ev_no_prog[s] = 0;         ev_replays[s] = 0;        ev_nak_rcv[s] = 0;
      ev_nak_drop[s] = 0;        ev_nak_sent[s] = 0;       ev_replayed[s] = 0;
      ev_crc[s] = 0;             ev_seq[s] = 0;            ev_dup[s] = 0;
      ev_fatal[s] = 0;           ev_corr[s] = 0;           ev_unc[s] = 0;
      ev_bad_after[s] = 0;       ev_counted[s] = 0;        ev_bad_runs[s] = 0;
      np_count[s] = 0;           nak_wait[s] = 0;          retrain_edge[s] = -1000;
      for (int l = 0; l < 64; l++) begin
        exp_symbols[s][l] = 0;
        ev_symbols[s][l]  = 0;
      end
    end
    take_cycle.delete();
    exit_cycle.delete();
    acc_latency       = -1;
    fatal_window      = 1'b0;
    retrains          = 0;
    link_downs        = 0;
    auto_retrain      = 1'b1;
    retrain_threshold = 4;
    retrain_clocks    = 300;
    message_clocks    = 30;
    full_flits        = 1'b0;
    faults_quiet      = 1'b0;
    nak_storm         = 1'b0;
    expect_fatal      = 1'b0;
    mon_errors        = 0;
    replay_timeout    = 16'd512;
    nak_timeout       = 16'd512;
    bad_threshold     = 16'd512;
    seed              = mix(seed + 1);
    @(negedge clk);
    link_up  = 1'b1;
    up_cycle = cycle;
    repeat (8) @(negedge clk);
    link_active = 1'b1;
  endtask

  task automatic clocks(longint n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit settled();
    for (int s = 0; s < 2; s++) begin
      if (gen_on[s] && gen_count[s] < gen_limit[s]) return 1'b0;
      if (delivered[s] != gen_count[s] || ack_abs[s] + 1 != gen_count[s]) return 1'b0;
    end
    return retrain_req < 0 && !rx_retrain[0] && !rx_retrain[1];
  endfunction

  // Run until both directions have delivered and acknowledged what they took,
  // then let the event pipelines empty
  task automatic finish(string what, longint max_clocks);
    longint waited;
    waited = 0;
    while (!settled() && waited <= max_clocks) begin
      @(negedge clk);
      waited++;
    end
    faults_quiet = 1'b1;
    clocks(2 * DELAY + 40);
    check(settled(), $sformatf("%s: delivery finished (%0d/%0d, %0d/%0d)", what, delivered[0],
          gen_count[0], delivered[1], gen_count[1]));
    for (int d = 0; d < 2; d++) begin
      check(delivered[d] == gen_count[d] && (gen_count[d] == gen_limit[d] || !gen_on[d]),
            $sformatf("%s: direction %0d every flit delivered exactly once (%0d of %0d)", what, d,
                      delivered[d], gen_count[d]));
    end
    check_counts(what);
    check(mon_errors == 0, $sformatf("%s: lane monitor and scoreboard (%0d errors)", what,
          mon_errors));
  endtask

  // Event totals against the mirror. Counts that a retrain makes uncertain
  // are bounded instead.
  task automatic check_counts(string what);
    for (int s = 0; s < 2; s++) begin
      int d;
      d = 1 - s;
      check(ev_dup[s] == exp_dups[s], $sformatf("%s: side %0d duplicates %0d, expected %0d", what,
            s, ev_dup[s], exp_dups[s]));
      check(ev_seq[s] == exp_seq_err[s], $sformatf("%s: side %0d seq_error %0d, runs found %0d",
            what, s, ev_seq[s], exp_seq_err[s]));
      check(ev_nak_rcv[s] == exp_far_naks[s],
            $sformatf("%s: side %0d SELECTIVE_NAKS_RECEIVED %0d, good flits with a run %0d", what,
                      s, ev_nak_rcv[s], exp_far_naks[s]));
      check(ev_replays[s] >= ev_timer[s], $sformatf("%s: side %0d REPLAYS below the expiries", what,
            s));
      check(ev_replays[s] <= ev_timer[s] + ev_nak_rcv[s] + retrains,
            $sformatf("%s: side %0d REPLAYS %0d above expiries, runs and retrains", what, s,
                      ev_replays[s]));
      check(ev_replay_st[s] <= ev_replays[s], $sformatf("%s: side %0d head replays above REPLAYS",
            what, s));
      if (retrains == 0) begin
        check(ev_crc[s] == exp_bad[s] && ev_unc[s] == exp_unc[s]
              && ev_bad_after[s] == exp_bad_after[s] && ev_corr[s] == exp_corr_flits[s],
              $sformatf("%s: side %0d crc %0d/%0d unc %0d/%0d after %0d/%0d corrected %0d/%0d", what,
                        s, ev_crc[s], exp_bad[s], ev_unc[s], exp_unc[s], ev_bad_after[s],
                        exp_bad_after[s], ev_corr[s], exp_corr_flits[s]));
        check(ev_crc[s] == ev_unc[s] + ev_bad_after[s], $sformatf("%s: side %0d CRC_ERRORS is not the sum",
              what, s));
        begin
          bit same;
          same = 1'b1;
          for (int l = 0; l < 64; l++) same &= ev_symbols[s][l] == exp_symbols[s][l];
          check(same, $sformatf("%s: side %0d corrected symbols per lane", what, s));
        end
        check(ev_data[s] == wire_data[s] || link_downs != 0, $sformatf("%s: side %0d data_flit %0d, on the lanes %0d",
              what, s, ev_data[s], wire_data[s]));
        check(ev_replayed[s] == wire_replays[s],
              $sformatf("%s: side %0d FLITS_REPLAYED %0d, on the lanes %0d", what, s,
                        ev_replayed[s], wire_replays[s]));
        check(ev_nak_sent[s] == wire_naks[s] || (link_downs != 0 && ev_nak_sent[s] >= wire_naks[s]),
              $sformatf("%s: side %0d SELECTIVE_NAKS_SENT %0d, on the lanes %0d", what, s,
                        ev_nak_sent[s], wire_naks[s]));
        check(ev_bad_runs[s] == exp_bad_runs[s], $sformatf("%s: side %0d bad-flit runs %0d, expected %0d",
              what, s, ev_bad_runs[s], exp_bad_runs[s]));
      end else begin
        check(ev_crc[s] <= exp_bad[s] && ev_crc[s] == ev_unc[s] + ev_bad_after[s],
              $sformatf("%s: side %0d CRC_ERRORS %0d of %0d bad", what, s, ev_crc[s], exp_bad[s]));
        check(ev_data[s] >= wire_data[s] && ev_replayed[s] >= wire_replays[s]
              && ev_nak_sent[s] >= wire_naks[s],
              $sformatf("%s: side %0d sent counts below the lanes", what, s));
      end
      check(ev_fatal[s] == 0 || expect_fatal, $sformatf("%s: side %0d fatal", what, s));
    end
  endtask

  task automatic report(string what);
    $display("INFO %s: taken %0d/%0d, bad %0d/%0d, symbols %0d/%0d, replayed %0d/%0d, runs found %0d/%0d, timer runs %0d/%0d, expiries %0d/%0d, head %0d/%0d, dropped %0d/%0d, duplicates %0d/%0d, retrains %0d",
             what, gen_count[0], gen_count[1], made_bad_total[0], made_bad_total[1],
             symbols_placed[0], symbols_placed[1], wire_replays[0], wire_replays[1], found_runs[1],
             found_runs[0], timer_runs[1], timer_runs[0], ev_timer[0], ev_timer[1],
             ev_replay_st[0], ev_replay_st[1], ev_nak_drop[0], ev_nak_drop[1], ev_dup[1], ev_dup[0],
             retrains);
  endtask

  // Waits give up after WAIT_LIMIT clocks, so a missing event fails the test
  task automatic wait_flits(int d, longint n);
    longint waited;
    waited = 0;
    while (wire_next[d] < n && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(wire_next[d] >= n, $sformatf("direction %0d sent %0d new data flits (%0d)", d, n,
          wire_next[d]));
  endtask

  task automatic wait_delivered(int d, longint n);
    longint waited;
    waited = 0;
    while (delivered[d] < n && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(delivered[d] >= n, $sformatf("direction %0d delivered %0d flits (%0d)", d, n,
          delivered[d]));
  endtask

  function automatic void traffic(int d, longint limit, int unsigned pct, int unsigned max_gap);
    gen_on[d]    = 1'b1;
    gen_limit[d] = limit;
    gap_pct[d]   = pct;
    gap_max[d]   = max_gap;
  endfunction

  function automatic void lose_data(int d, longint n, int send);
    if (!lose_send[d].exists(n)) lose_send[d][n] = '0;
    lose_send[d][n][send] = 1'b1;
  endfunction

  // Replay flits of direction 0 in the log: numbers in order of appearance
  function automatic string replay_list(int d);
    string text;
    text = "";
    foreach (wire_log[d][i]) begin
      if (wire_log[d][i].kind == FLIT_REPLAY) text = {text, $sformatf(" %0d", wire_log[d][i].n)};
    end
    return text;
  endfunction

  `include "tb_link_fec_tests.svh"

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    debug = $test$plusargs("DEBUG");
    rng_state = {seed, 32'h5EED_F00D} ^ 64'h9E37_79B9_7F4A_7C15;
    void'($urandom(seed));
    passed      = 0;
    failed      = 0;
    mon_total   = 0;
    mon_checks  = 0;
    rst_n       = 1'b0;
    link_up     = 1'b0;
    link_active = 1'b0;
    for (int s = 0; s < 2; s++) begin
      rx_retrain[s] = 1'b0;
      tx_retrain[s] = 1'b0;
      epoch[s]      = 0;
      gen_on[s]     = 1'b0;
      gen_count[s]  = 0;
      gen_limit[s]  = 0;
      gap_left[s]   = 0;
      reset_direction(s);
    end
    replay_timeout = 16'd512;
    nak_timeout    = 16'd512;
    bad_threshold  = 16'd512;
    test_name = "reference code";
    check_reference_code();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    run_tests();

    $display("INFO %0d monitor comparisons held, %0d failed", mon_checks, mon_total);
    $display("%0d passed, %0d failed", passed, failed + mon_total);
    if (failed + mon_total != 0) $fatal(1, "tb_link_fec failed");
    $finish;
  end

endmodule
