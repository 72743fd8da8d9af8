// =============================================================================
// tb_link.sv
// Go-back-N testbench of two link layer pairs
// =============================================================================

module tb_link;
  import snz_pkg::*;

  parameter bit SMALL = 1'b0;

  // ---------------------------------------------------------------------------
  // Build and bench constants
  // ---------------------------------------------------------------------------
  localparam int unsigned DEPTH      = cfg_retry_depth(SMALL);
  localparam int unsigned BEATS      = cfg_beats(SMALL);
  localparam int unsigned DELAY      = 55;
  localparam int unsigned RETRAIN_CK = 300;
  localparam int unsigned THRESHOLD  = 4;
  localparam int unsigned MILLION    = 1000000;
  localparam longint      WAIT_LIMIT = 400000;

  import "DPI-C" function int unsigned tb_link_crc32(input bit [2015:0] bits);
  import "DPI-C" function int unsigned tb_link_crc32_check();

  // ---------------------------------------------------------------------------
  // Clock, reset and link control
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n;
  logic        link_up;
  logic        retrain;
  logic        tick;
  logic [1:0]  tick_count;
  logic [15:0] replay_timeout;
  logic [15:0] nak_timeout;
  longint      cycle = 0;

  always #1 clk = ~clk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
    end else begin
      tick_count <= (32'(tick_count) == BEATS - 1) ? '0 : tick_count + 1'b1;
    end
  end

  assign tick = rst_n && (tick_count == '0);

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Two sides. Side s transmits direction s and receives direction 1 - s.
  // ---------------------------------------------------------------------------
  logic                                 pay_valid   [2];
  payload_t                             pay         [2];
  logic                                 pay_ready   [2];
  logic [SEQ_W-1:0]                     local_ack   [2];
  logic                                 local_nak   [2];
  logic                                 nak_sent    [2];
  logic [MAX_STREAMS-1:0][FREED_W-1:0]  freed       [2];
  logic                                 far_valid   [2];
  far_info_t                            far         [2];
  logic                                 tx_valid    [2];
  logic [FLIT_W-1:0]                    tx_flit     [2];
  logic                                 rx_valid    [2];
  logic [FLIT_W-1:0]                    rx_flit     [2];
  logic                                 acc_valid   [2];
  payload_t                             acc         [2];
  tx_event_t                            tx_event    [2];
  rx_event_t                            rx_event    [2];

  for (genvar s = 0; s < 2; s++) begin : g_side
    snz_link_tx #(
      .RETRY_DEPTH (DEPTH)
    ) u_tx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_link_up        (link_up),
      .i_retrain        (retrain),
      .i_replay_timeout (replay_timeout),
      .i_pay_valid      (pay_valid[s]),
      .i_pay            (pay[s]),
      .o_pay_ready      (pay_ready[s]),
      .i_local_ack      (local_ack[s]),
      .i_local_nak      (local_nak[s]),
      .o_local_nak_sent (nak_sent[s]),
      .i_local_freed    (freed[s]),
      .i_far_valid      (far_valid[s]),
      .i_far            (far[s]),
      .i_tick           (tick),
      .o_flit_valid     (tx_valid[s]),
      .o_flit           (tx_flit[s]),
      .o_event          (tx_event[s])
    );

    snz_link_rx #(
      .RETRY_DEPTH (DEPTH)
    ) u_rx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_link_up        (link_up),
      .i_retrain        (retrain),
      .i_nak_timeout    (nak_timeout),
      .i_flit_valid     (rx_valid[s]),
      .i_flit           (rx_flit[s]),
      .o_acc_valid      (acc_valid[s]),
      .o_acc            (acc[s]),
      .o_local_ack      (local_ack[s]),
      .o_local_nak      (local_nak[s]),
      .i_local_nak_sent (nak_sent[s]),
      .o_far_valid      (far_valid[s]),
      .o_far            (far[s]),
      .o_event          (rx_event[s])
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
  int passed;
  int failed;
  string test_name;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endfunction

  // Errors found by the monitors, reported by each test
  int mon_errors;

  function automatic void mon_fail(string what);
    mon_errors++;
    if (mon_errors <= 10) begin
      $display("MONITOR %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Payloads, a function of direction and data flit number only
  // ---------------------------------------------------------------------------
  int unsigned seed;
  bit          full_flits;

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
    h     = mix(seed ^ mix(32'(dir) * 32'd7919 + 32'(n)));
    count = full_flits ? PAYLOAD_SLOTS : 1 + (h % PAYLOAD_SLOTS);
    p.slot_count = SLOT_CNT_W'(count);
    for (int k = 0; k < PAYLOAD_SLOTS; k++) begin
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
  function automatic logic [HDR_W-1:0] spec_header(logic [FLIT_W-1:0] f);
    return {f[2015:1920], f[127:0]};
  endfunction

  function automatic payload_t spec_payload(logic [FLIT_W-1:0] f);
    payload_t         p;
    logic [HDR_W-1:0] h;
    h            = spec_header(f);
    p.slot_count = h[3:0];
    for (int k = 0; k < PAYLOAD_SLOTS; k++) begin
      p.slot_map[k] = slot_map_t'(h[65+11*k+:11]);
      p.slots[k]    = f[128*(k+1)+:128];
    end
    return p;
  endfunction

  function automatic logic [FLIT_W-1:0] spec_flit(payload_t p, logic [7:0] seq, logic [7:0] ack,
                                                  bit bad_crc);
    logic [HDR_W-1:0]  h;
    logic [FLIT_W-1:0] f;
    h          = '0;
    h[3:0]     = p.slot_count;
    h[11:4]    = seq;
    h[19:12]   = ack;
    for (int k = 0; k < PAYLOAD_SLOTS; k++) begin
      h[65+11*k+:11] = p.slot_map[k];
    end
    f              = '0;
    f[127:0]       = h[127:0];
    f[2015:1920]   = h[223:128];
    for (int k = 0; k < PAYLOAD_SLOTS; k++) begin
      f[128*(k+1)+:128] = p.slots[k];
    end
    f[2047:2016] = tb_link_crc32(f[2015:0]) ^ (bad_crc ? 32'h1 : 32'h0);
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic generators and scoreboard
  // ---------------------------------------------------------------------------
  bit     gen_on    [2];
  longint gen_limit [2];
  longint gen_count [2];
  longint delivered [2];
  longint take_cycle[longint];

  for (genvar s = 0; s < 2; s++) begin : g_gen
    assign pay_valid[s] = gen_on[s] && (gen_count[s] < gen_limit[s]);
    always @(negedge clk) pay[s] = payload_of(s, gen_count[s]);
  end

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (link_up && pay_valid[s] && pay_ready[s]) begin
        if (s == 0) take_cycle[gen_count[0]] = cycle;
        gen_count[s]++;
      end
    end
  end

  // Side r receives direction 1 - r
  always @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      if (link_up && acc_valid[r]) begin
        if (acc[r] !== payload_of(1 - r, delivered[1-r])) begin
          mon_fail($sformatf("direction %0d flit %0d delivered wrong or out of order", 1 - r,
                             delivered[1-r]));
        end
        if (delivered[1-r] >= gen_count[1-r]) begin
          mon_fail($sformatf("direction %0d delivered a flit never sent", 1 - r));
        end
        delivered[1-r]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel controls
  // ---------------------------------------------------------------------------
  int unsigned err_ppm        [2];   // flit corruption, per million flits
  int unsigned drop_ppm       [2];   // flit loss, per million flits
  bit          idle_only      [2];   // corrupt idle flits only
  bit          corrupt_all    [2];   // stuck lane or held-back acknowledges
  bit          corrupt_nak    [2];   // corrupt the next flit that carries a NAK
  longint      target_n       [2];   // corrupt data flit target_n ...
  int          target_copy    [2];   // ... on this transmission (1 = first)
  bit          target_drop    [2];   // lose the target flit instead
  longint      target2_n      [2];
  int          target2_copy   [2];
  bit          direct         [2];   // side r input driven by the bench
  logic        direct_valid   [2];
  logic [FLIT_W-1:0] direct_flit [2];
  int unsigned corrupted      [2];

  // ---------------------------------------------------------------------------
  // Wire monitor state, per direction
  // ---------------------------------------------------------------------------
  longint wire_next   [2];   // number of the next new data flit
  longint ack_abs     [2];   // last acknowledge seen by the transmitter
  bit     in_replay   [2];   // last data flit was a replay short of the newest
  int     copies      [2][longint];
  longint flit_index  [2];
  longint nak_window  [2];
  int     nak_meets_data [2];
  int     idle_when_full [2];
  int     nak_bits    [2];   // headers that carry the NAK bit
  int     repeats     [2];   // data flits sent more than once
  longint last_data_n [2];
  int     rewinds     [2];   // data flits that go back in sequence
  longint rewind_cycle  [2];
  longint rewind_n      [2];
  longint rewind_oldest [2];
  longint rewind_newest [2];
  longint rewind_quiet  [2];   // clocks since the last acknowledge progress
  longint ack_cycle     [2];

  // Flit log of direction 0, for the consecutive replay checks
  typedef struct {
    longint index;
    bit     data;
    longint n;
    int     copy;
  } log_t;
  log_t   wire_log[$];
  bit     log_on;

  // Returns the flit as it enters the channel
  function automatic logic [FLIT_W-1:0] monitor(int d, logic [FLIT_W-1:0] f, output bit drop);
    logic [HDR_W-1:0] h;
    logic [7:0]       seq;
    longint           back;
    longint           n;
    bit               is_data;
    bit               hit;
    payload_t         p;

    h       = spec_header(f);
    seq     = h[11:4];
    is_data = h[3:0] != 4'd0;
    drop    = 1'b0;
    hit     = 1'b0;
    n       = -1;
    flit_index[d]++;

    if (tb_link_crc32(f[2015:0]) != f[2047:2016]) begin
      mon_fail($sformatf("direction %0d CRC differs from zlib", d));
    end
    if (h[223:219] != 5'd0) mon_fail("reserved header bits set");
    nak_bits[d] += int'(h[20]);

    if (is_data) begin
      back = longint'((wire_next[d] - longint'(seq)) & 255);
      if (back == 0) begin
        n = wire_next[d];
        if (n - (ack_abs[d] + 1) >= DEPTH) begin
          mon_fail($sformatf("direction %0d flit %0d beyond the window (ack %0d)", d, n,
                             ack_abs[d]));
        end
        if (in_replay[d]) mon_fail($sformatf("direction %0d new flit inside a replay", d));
        if (cycle <= nak_window[d]) nak_meets_data[d]++;
        wire_next[d]++;
        in_replay[d] = 1'b0;
      end else begin
        n = wire_next[d] - back;
        if (back > DEPTH || n < 0) begin
          mon_fail($sformatf("direction %0d replay of %0d outside the buffer", d, n));
        end
        in_replay[d] = n < wire_next[d] - 1;
      end
      p = spec_payload(f);
      if (p !== payload_of(d, n)) begin
        mon_fail($sformatf("direction %0d flit %0d content differs on the wire", d, n));
      end
      copies[d][n]++;
      if (copies[d][n] > 1) repeats[d]++;

      // First step back in sequence, with the window as the transmitter sees it
      if (last_data_n[d] >= 0 && n <= last_data_n[d]) begin
        rewinds[d]++;
        if (rewinds[d] == 1) begin
          rewind_cycle[d]  = cycle;
          rewind_n[d]      = n;
          rewind_oldest[d] = ack_abs[d] + 1;
          rewind_newest[d] = wire_next[d] - 1;
          rewind_quiet[d]  = cycle - ack_cycle[d];
        end
      end
      last_data_n[d] = n;

      if ((n == target_n[d] && copies[d][n] == target_copy[d])
          || (n == target2_n[d] && copies[d][n] == target2_copy[d])) begin
        hit = 1'b1;
      end
    end else begin
      if (seq != wire_next[d][7:0]) mon_fail($sformatf("direction %0d idle sequence", d));
      if (in_replay[d]) mon_fail($sformatf("direction %0d idle flit inside a replay", d));
      if (wire_next[d] - (ack_abs[d] + 1) == DEPTH && gen_count[d] < gen_limit[d] && gen_on[d]) begin
        idle_when_full[d]++;
      end
    end

    if (log_on && d == 0) begin
      wire_log.push_back('{flit_index[d], is_data, n, is_data ? copies[d][n] : 0});
    end

    // Channel faults
    if (corrupt_all[d]) hit = 1'b1;
    if (corrupt_nak[d] && h[20]) begin
      hit            = 1'b1;
      corrupt_nak[d] = 1'b0;
    end
    if (err_ppm[d] != 0 && (!idle_only[d] || !is_data) && $urandom_range(MILLION - 1) < err_ppm[d]) begin
      hit = 1'b1;
    end
    if (drop_ppm[d] != 0 && $urandom_range(MILLION - 1) < drop_ppm[d]) drop = 1'b1;
    if (hit && target_drop[d] && !corrupt_all[d]) begin
      drop = 1'b1;
      hit  = 1'b0;
    end
    if (hit) begin
      f[$urandom_range(FLIT_W - 1)] ^= 1'b1;
      corrupted[d]++;
    end
    return f;
  endfunction

  // Acknowledges reaching each transmitter
  longint last_rtt;

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (link_up && far_valid[s] && !direct[1-s]) begin
        longint adv;
        adv = longint'((longint'(far[s].ack) - ack_abs[s]) & 255);
        if (ack_abs[s] + adv > delivered[s] - 1 || ack_abs[s] + adv >= wire_next[s]) begin
          mon_fail($sformatf("direction %0d acknowledge %0d ahead of delivery", s, far[s].ack));
        end else begin
          ack_abs[s] += adv;
          if (adv != 0) ack_cycle[s] = cycle;
          if (s == 0 && adv != 0 && take_cycle.exists(ack_abs[0])) begin
            last_rtt = cycle - take_cycle[ack_abs[0]];
          end
        end
      end
    end
  end

  // Channel with a fixed delay. Retrain and link down empty it.
  logic [FLIT_W:0] ring [2][DELAY];
  int              ring_ptr;

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      logic [FLIT_W-1:0] f;
      bit                drop;
      logic [FLIT_W:0]   out;
      f    = tx_flit[d];
      drop = 1'b0;
      if (link_up && tx_valid[d]) begin
        f = monitor(d, tx_flit[d], drop);
      end
      out               = ring[d][ring_ptr];
      ring[d][ring_ptr] = {tx_valid[d] && link_up && !retrain && !drop, f};
      if (retrain || !link_up) begin
        in_replay[d] = 1'b0;
        for (int i = 0; i < DELAY; i++) ring[d][i][FLIT_W] = 1'b0;
        out[FLIT_W] = 1'b0;
      end
      rx_valid[1-d] <= direct[1-d] ? direct_valid[1-d] : out[FLIT_W];
      rx_flit[1-d]  <= direct[1-d] ? direct_flit[1-d] : out[FLIT_W-1:0];
    end
    ring_ptr = (ring_ptr + 1) % DELAY;
  end

  // ---------------------------------------------------------------------------
  // Event counters and the link manager's no-progress count
  // ---------------------------------------------------------------------------
  int replay_starts [2];
  int timer_exp     [2];
  int nak_rcv       [2];
  int no_prog       [2];
  int crc_err       [2];
  int seq_err       [2];
  int dups          [2];
  int naks_sent     [2];
  int np_count      [2];
  int retrains;
  bit auto_retrain;
  int threshold;
  bit retrain_req;
  int count_after_retrain [2];
  bit watch_retrain;
  int cover_wrap_restart;
  int cover_full_window_dup;

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (link_up) begin
        if (tx_event[s].replay_start) begin
          replay_starts[s]++;
          np_count[s] = tx_event[s].no_progress ? np_count[s] + 1 : 1;
          if (np_count[s] > threshold) np_count[s] = threshold;
          if (auto_retrain && np_count[s] >= threshold) retrain_req = 1'b1;
          if (watch_retrain && count_after_retrain[s] < 0) count_after_retrain[s] = np_count[s];
          nak_window[s] = cycle + 3;
        end
        if (tx_event[s].no_progress && !tx_event[s].replay_start) begin
          mon_fail("no_progress without replay_start");
        end
        timer_exp[s] += int'(tx_event[s].timer_expiry);
        nak_rcv[s]   += int'(tx_event[s].nak_received);
        no_prog[s]   += int'(tx_event[s].no_progress);
        crc_err[s]   += int'(rx_event[s].crc_error);
        seq_err[s]   += int'(rx_event[s].seq_error);
        dups[s]      += int'(rx_event[s].duplicate);
        naks_sent[s] += int'(rx_event[s].nak_sent);
        if (rx_event[s].fatal) mon_fail("fatal receive event");
      end
    end

    // Cover points, read from inside the units
    if (g_side[0].u_tx.nak_replay && g_side[0].u_tx.replaying_r
        && (g_side[0].u_tx.next_seq_r < g_side[0].u_tx.oldest_now)) begin
      cover_wrap_restart++;
    end
    if (g_side[1].u_rx.duplicate && (32'(g_side[1].u_rx.seq_distance) == 256 - DEPTH)) begin
      cover_full_window_dup++;
    end
  end

  // Retrain of both sides, from the bench or from the no-progress count
  task automatic do_retrain(int clocks);
    retrains++;
    np_count[0] = 0;
    np_count[1] = 0;
    @(negedge clk);
    retrain = 1'b1;
    repeat (clocks) @(negedge clk);
    corrupt_all[0] = 1'b0;
    corrupt_all[1] = 1'b0;
    watch_retrain  = 1'b1;
    retrain        = 1'b0;
  endtask

  initial begin
    retrain_req = 1'b0;
    forever begin
      @(posedge clk);
      if (retrain_req) begin
        do_retrain(RETRAIN_CK);
        retrain_req = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  task automatic start_test(string name);
    test_name = name;
    $display("INFO start %s at cycle %0d", name, cycle);
    @(negedge clk);
    link_up = 1'b0;
    repeat (8) @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      gen_on[s] = 1'b0;        gen_limit[s] = 0;      gen_count[s] = 0;
      delivered[s] = 0;        err_ppm[s] = 0;        drop_ppm[s] = 0;
      idle_only[s] = 1'b0;     corrupt_all[s] = 1'b0; corrupt_nak[s] = 1'b0;
      target_n[s] = -1;        target_copy[s] = 0;    target_drop[s] = 1'b0;
      target2_n[s] = -1;       target2_copy[s] = 0;
      direct[s] = 1'b0;        direct_valid[s] = 1'b0;
      corrupted[s] = 0;        wire_next[s] = 0;      ack_abs[s] = -1;
      in_replay[s] = 1'b0;     copies[s].delete();    flit_index[s] = 0;
      nak_window[s] = -1;      nak_meets_data[s] = 0; idle_when_full[s] = 0;
      replay_starts[s] = 0;    timer_exp[s] = 0;      nak_rcv[s] = 0;
      no_prog[s] = 0;          crc_err[s] = 0;        seq_err[s] = 0;
      dups[s] = 0;             naks_sent[s] = 0;      np_count[s] = 0;
      count_after_retrain[s] = -1;
      nak_bits[s] = 0;         repeats[s] = 0;        last_data_n[s] = -1;
      rewinds[s] = 0;          rewind_cycle[s] = -1;  rewind_n[s] = -1;
      rewind_oldest[s] = -1;   rewind_newest[s] = -1; rewind_quiet[s] = -1;
      ack_cycle[s] = cycle;
    end
    take_cycle.delete();
    wire_log.delete();
    log_on         = 1'b0;
    retrains       = 0;
    auto_retrain   = 1'b1;
    threshold      = THRESHOLD;
    watch_retrain  = 1'b0;
    full_flits     = 1'b0;
    mon_errors     = 0;
    replay_timeout = 16'd512;
    nak_timeout    = 16'd512;
    cover_wrap_restart    = 0;
    cover_full_window_dup = 0;
    seed           = mix(seed + 1);
    @(negedge clk);
    link_up = 1'b1;
  endtask

  // Run until both directions have delivered what they generated
  task automatic finish(string what, longint max_clocks);
    longint waited;
    waited = 0;
    while ((gen_count[0] < gen_limit[0] && gen_on[0]) || (gen_count[1] < gen_limit[1] && gen_on[1])
           || delivered[0] != gen_count[0] || delivered[1] != gen_count[1]
           || retrain || retrain_req) begin
      @(negedge clk);
      waited++;
      if (waited > max_clocks) break;
    end
    check(waited <= max_clocks, $sformatf("%s: delivery finished (%0d/%0d, %0d/%0d)", what,
          delivered[0], gen_limit[0], delivered[1], gen_limit[1]));
    check(delivered[0] == gen_count[0] && delivered[1] == gen_count[1],
          $sformatf("%s: every flit delivered exactly once", what));
    check(mon_errors == 0, $sformatf("%s: wire and scoreboard checks (%0d errors)", what,
          mon_errors));
  endtask

  task automatic clocks(longint n);
    repeat (n) @(negedge clk);
  endtask

  // Waits give up after WAIT_LIMIT clocks, so a missing event fails the
  // test instead of hanging the run.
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

  task automatic wait_replay_start(int s);
    longint waited;
    waited = 0;
    while (replay_starts[s] == 0 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(replay_starts[s] > 0, $sformatf("side %0d started a replay", s));
  endtask

  task automatic wait_timer_expiry(int s);
    longint waited;
    waited = 0;
    while (timer_exp[s] == 0 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(timer_exp[s] > 0, $sformatf("side %0d replay timer expired", s));
  endtask

  // Replay flits of the log must sit on consecutive flit cycles
  function automatic bit log_replay_consecutive(int copy, longint first, longint last);
    longint start_index;
    longint expect_n;
    bit     found;
    found = 1'b0;
    foreach (wire_log[i]) begin
      if (wire_log[i].data && wire_log[i].copy == copy && wire_log[i].n == first && !found) begin
        found       = 1'b1;
        start_index = wire_log[i].index;
        for (longint k = 0; k <= last - first; k++) begin
          if (i + k >= wire_log.size()) return 1'b0;
          if (!wire_log[i+k].data || wire_log[i+k].n != first + k
              || wire_log[i+k].index != start_index + k) begin
            return 1'b0;
          end
        end
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  real goodput_clean;
  real goodput_error;

  task automatic measure_goodput(int unsigned ppm, output real goodput);
    longint d0;
    longint d1;
    longint window;
    start_test($sformatf("goodput at %0d ppm", ppm));
    full_flits   = 1'b1;
    auto_retrain = 1'b1;
    gen_on[0] = 1'b1;  gen_limit[0] = 64'h7fff_ffff;
    gen_on[1] = 1'b1;  gen_limit[1] = 64'h7fff_ffff;
    err_ppm[0] = ppm;  err_ppm[1] = ppm;
    window = SMALL ? 20000 : 50000;
    clocks(2000 * BEATS);
    d0 = delivered[0];
    d1 = delivered[1];
    clocks(window * BEATS);
    goodput = real'((delivered[0] - d0) + (delivered[1] - d1)) / real'(2 * window);
    gen_limit[0] = gen_count[0] + 1;
    gen_limit[1] = gen_count[1] + 1;
    finish("goodput run", 20000 * BEATS);
    $display("INFO %s: goodput %0.4f flits per flit cycle per direction, corrupted %0d/%0d, retrains %0d",
             test_name, goodput, corrupted[0], corrupted[1], retrains);
  endtask

  // Round trip from the take of a flit to the acknowledge that frees it
  task automatic measure_round_trip(output longint rtt);
    start_test("round trip");
    last_rtt  = -1;
    gen_on[0] = 1'b1;  gen_limit[0] = 1;
    finish("round trip", 2000);
    clocks(400);
    rtt = last_rtt;
  endtask

  task automatic test_random(string name, int unsigned ppm, int unsigned drop, longint flits);
    start_test(name);
    gen_on[0] = 1'b1;  gen_limit[0] = flits;
    gen_on[1] = 1'b1;  gen_limit[1] = flits;
    err_ppm[0] = ppm;  err_ppm[1] = ppm;
    drop_ppm[0] = drop; drop_ppm[1] = drop;
    finish(name, flits * BEATS * 20 + 200000);
    check(corrupted[0] + corrupted[1] > 0 || ppm == 0, "errors were injected");
    $display("INFO %s: corrupted %0d/%0d, replays %0d/%0d, timer %0d/%0d, NAKs %0d/%0d, retrains %0d, NAK meets data %0d",
             name, corrupted[0], corrupted[1], replay_starts[0], replay_starts[1], timer_exp[0],
             timer_exp[1], naks_sent[1], naks_sent[0], retrains, nak_meets_data[0] + nak_meets_data[1]);
  endtask

  // Section 6.1: idle flit a whole window ahead
  task automatic test_idle_window_ahead();
    payload_t idle;
    start_test("idle flit a whole window ahead");
    nak_timeout = 16'hffff;
    idle        = '0;
    direct[1]   = 1'b1;
    gen_limit[0] = DEPTH;
    gen_count[0] = DEPTH;
    // One good idle, DEPTH bad data flits, the idle with sequence DEPTH, the replay
    for (int i = 0; i < 2 * DEPTH + 2; i++) begin
      if (i == DEPTH + 2) begin
        @(negedge clk);
        direct_valid[1] = 1'b0;
        clocks(12);
        check(naks_sent[1] == 1, $sformatf("one NAK before the replay (%0d)", naks_sent[1]));
        check(delivered[0] == 0, "idle flit at DEPTH accepted nothing");
        check(seq_err[1] == 0, "idle flit in discard state started no new episode");
      end
      @(negedge clk);
      direct_valid[1] = 1'b1;
      if (i == 0) begin
        direct_flit[1] = spec_flit(idle, 8'd0, 8'd255, 1'b0);
      end else if (i <= DEPTH) begin
        direct_flit[1] = spec_flit(payload_of(0, i - 1), 8'(i - 1), 8'd255, 1'b1);
      end else if (i == DEPTH + 1) begin
        direct_flit[1] = spec_flit(idle, 8'(DEPTH), 8'd255, 1'b0);
      end else begin
        direct_flit[1] = spec_flit(payload_of(0, i - DEPTH - 2), 8'(i - DEPTH - 2), 8'd255, 1'b0);
      end
      if (BEATS > 1) begin
        @(negedge clk);
        direct_valid[1] = 1'b0;
        clocks(BEATS - 2);
      end
    end
    @(negedge clk);
    direct_valid[1] = 1'b0;
    clocks(20);
    check(delivered[0] == DEPTH, $sformatf("replay accepted in order (%0d)", delivered[0]));
    check(local_ack[1] == 8'(DEPTH - 1), "local acknowledge reaches DEPTH - 1");
    check(naks_sent[1] == 1, "no NAK after the replay");
    check(crc_err[1] == DEPTH, "every bad flit counted");
    check(mon_errors == 0, "scoreboard");
  endtask

  // One flit into receiver 1 from the bench
  task automatic drive_flit(logic [FLIT_W-1:0] f);
    @(negedge clk);
    direct_valid[1] = 1'b1;
    direct_flit[1]  = f;
    @(negedge clk);
    direct_valid[1] = 1'b0;
    clocks(BEATS - 1);
  endtask

  // Duplicates at a receiver outside discard state. Flits 0 to N - 1 arrive
  // in order, then copies from one flit to a whole window behind, which must
  // be dropped without a NAK. An ahead flit then shows that a NAK is seen.
  task automatic test_duplicates_direct();
    longint total;
    longint behind [4];
    longint ahead_n;
    start_test("duplicates outside discard state");
    nak_timeout  = 16'hffff;
    direct[1]    = 1'b1;
    total        = DEPTH + 8;
    behind       = '{1, 2, DEPTH / 2, DEPTH};
    gen_limit[0] = total + 2;
    gen_count[0] = total + 2;

    // In order
    for (longint n = 0; n < total; n++) begin
      drive_flit(spec_flit(payload_of(0, n), 8'(n), 8'd255, 1'b0));
    end
    clocks(20);
    check(delivered[0] == total, $sformatf("in-order flits accepted (%0d)", delivered[0]));

    // Copies of accepted flits
    foreach (behind[i]) begin
      drive_flit(spec_flit(payload_of(0, total - behind[i]), 8'(total - behind[i]), 8'd255,
                           1'b0));
    end
    clocks(8 * BEATS + 20);
    check(delivered[0] == total, "duplicates not accepted");
    check(local_ack[1] == 8'(total - 1), "acknowledge unchanged by duplicates");
    check(dups[1] == $size(behind), $sformatf("duplicate events (%0d)", dups[1]));
    check(naks_sent[1] == 0 && seq_err[1] == 0, $sformatf("duplicates requested no NAK (%0d)",
          naks_sent[1]));
    check(nak_bits[1] == 0, $sformatf("no NAK bit on the reverse wire (%0d)", nak_bits[1]));

    // Next flit in order, then one a window ahead less one
    drive_flit(spec_flit(payload_of(0, total), 8'(total), 8'd255, 1'b0));
    ahead_n = total + DEPTH;
    drive_flit(spec_flit(payload_of(0, ahead_n), 8'(ahead_n), 8'd255, 1'b0));
    drive_flit(spec_flit(payload_of(0, total - 1), 8'(total - 1), 8'd255, 1'b0));
    clocks(8 * BEATS + 20);
    check(delivered[0] == total + 1, "ahead flit not accepted");
    check(seq_err[1] == 1 && naks_sent[1] == 1, $sformatf("ahead flit requested one NAK (%0d)",
          naks_sent[1]));
    check(nak_bits[1] == 1, $sformatf("one NAK bit on the reverse wire (%0d)", nak_bits[1]));
    check(dups[1] == $size(behind) + 1, "duplicate in discard state dropped");

    // The expected flit ends discard state
    drive_flit(spec_flit(payload_of(0, total + 1), 8'(total + 1), 8'd255, 1'b0));
    clocks(8 * BEATS + 20);
    check(delivered[0] == total + 2, "expected flit accepted after the NAK");
    check(local_ack[1] == 8'(total + 1), "acknowledge follows the accepted flit");
    check(naks_sent[1] == 1 && nak_bits[1] == 1, "no further NAK");
    check(crc_err[1] == 0, "no CRC errors");
    check(mon_errors == 0, "scoreboard");
  endtask

  // A NAK withdrawn by the expected flit in the clock its header is built, and
  // a bad flit in the next clock, in which the registered sent flag of the
  // first NAK reaches the receiver. The new NAK must stay pending and go out,
  // and every NAK counted must be on the wire. In the large build both NAKs
  // go out, in the small build the first one only if a tick meets it.
  task automatic test_nak_at_sent_flag();
    payload_t idle;
    start_test("NAK requested in the clock of the sent flag");
    nak_timeout  = 16'hffff;
    idle         = '0;
    direct[1]    = 1'b1;
    gen_limit[0] = 2;
    gen_count[0] = 2;
    drive_flit(spec_flit(idle, 8'd0, 8'd255, 1'b0));
    clocks(10);

    // Bad idle flit, expected data flit 0 and bad data flit 1 on consecutive clocks
    @(negedge clk);
    direct_valid[1] = 1'b1;
    direct_flit[1]  = spec_flit(idle, 8'd0, 8'd255, 1'b1);
    @(negedge clk);
    direct_flit[1]  = spec_flit(payload_of(0, 0), 8'd0, 8'd255, 1'b0);
    @(negedge clk);
    direct_flit[1]  = spec_flit(payload_of(0, 1), 8'd1, 8'd255, 1'b1);
    @(negedge clk);
    direct_valid[1] = 1'b0;
    clocks(8 * BEATS + 20);
    check(crc_err[1] == 2 && seq_err[1] == 0, $sformatf("two bad flits counted (%0d)", crc_err[1]));
    check(delivered[0] == 1, "expected flit accepted between the bad flits");
    check(naks_sent[1] == nak_bits[1], $sformatf("NAKs counted %0d, on the wire %0d", naks_sent[1],
          nak_bits[1]));
    if (BEATS == 1) begin
      check(naks_sent[1] == 2, $sformatf("both NAKs sent (%0d)", naks_sent[1]));
    end else begin
      check(naks_sent[1] >= 1, $sformatf("the new NAK sent (%0d)", naks_sent[1]));
    end
    check(!local_nak[1], "no NAK left pending after the sent flag");

    // The expected flit ends the second episode
    drive_flit(spec_flit(payload_of(0, 1), 8'd1, 8'd255, 1'b0));
    clocks(8 * BEATS + 20);
    check(delivered[0] == 2, "flit 1 accepted");
    check(naks_sent[1] == nak_bits[1], "no further NAK");
    check(!g_side[1].u_rx.discard_r, "discard state ended");
    check(mon_errors == 0, "scoreboard");
  endtask

  // Reverse direction blacked out for longer than the replay timeout while
  // data flits are outstanding. Only the replay timer can recover, and the
  // far receiver must drop the replayed flits silently.
  task automatic test_timeout_replay();
    longint slack;
    longint release_at;
    slack = 4 + BEATS + 4;

    start_test("replay timer after a reverse blackout");
    replay_timeout = 16'd400;
    nak_timeout    = 16'hffff;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 6 * DEPTH;
    wait_flits(0, 2 * DEPTH);
    check(ack_abs[0] >= 0, "acknowledges flowing before the blackout");
    corrupt_all[1] = 1'b1;
    release_at     = cycle + replay_timeout + DELAY + 100;
    while (cycle < release_at) @(negedge clk);
    corrupt_all[1] = 1'b0;
    finish("blackout", 400000);
    check(corrupted[1] > 0, "reverse flits corrupted");
    check(timer_exp[0] == 1 && replay_starts[0] == 1, $sformatf("one timer replay (%0d, %0d)",
          timer_exp[0], replay_starts[0]));
    check(rewinds[0] == 1, $sformatf("sequence went back once on the wire (%0d)", rewinds[0]));
    check(rewind_n[0] == rewind_oldest[0],
          $sformatf("replay from the oldest unacknowledged (%0d, %0d)", rewind_n[0],
                    rewind_oldest[0]));
    check(rewind_quiet[0] >= replay_timeout && rewind_quiet[0] <= replay_timeout + slack,
          $sformatf("replay after the timeout (%0d clocks without progress)", rewind_quiet[0]));
    check(repeats[0] == rewind_newest[0] - rewind_oldest[0] + 1,
          $sformatf("every unacknowledged flit sent again (%0d of %0d)", repeats[0],
                    rewind_newest[0] - rewind_oldest[0] + 1));
    check(dups[1] == repeats[0], $sformatf("every replayed flit a duplicate (%0d)", dups[1]));
    check(naks_sent[1] == 0 && seq_err[1] == 0 && nak_bits[1] == 0,
          "far receiver sent no NAK for the duplicates");
    check(nak_rcv[0] == 0, "no NAK reached the transmitter");
    check(naks_sent[0] == 1 && nak_bits[0] == 1 && replay_starts[1] == 0,
          "blackout NAK with nothing to replay ignored");
    $display("INFO %s: replay of %0d to %0d after %0d quiet clocks, duplicates %0d",
             test_name, rewind_oldest[0], rewind_newest[0], rewind_quiet[0], dups[1]);

    start_test("replay timer with no acknowledge since link-up");
    replay_timeout = 16'd400;
    corrupt_all[1] = 1'b1;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 5;
    wait_flits(0, 5);
    release_at     = take_cycle[0] + replay_timeout + 200;
    while (cycle < release_at) @(negedge clk);
    corrupt_all[1] = 1'b0;
    finish("silent start", 400000);
    check(timer_exp[0] == 1 && replay_starts[0] == 1, $sformatf("one timer replay (%0d, %0d)",
          timer_exp[0], replay_starts[0]));
    check(rewinds[0] == 1 && rewind_n[0] == 0, "replay from flit 0");
    check(rewind_cycle[0] - take_cycle[0] >= replay_timeout
          && rewind_cycle[0] - take_cycle[0] <= replay_timeout + slack,
          $sformatf("replay after the timeout (%0d clocks after the first take)",
                    rewind_cycle[0] - take_cycle[0]));
    check(repeats[0] == 5 && dups[1] == 5, $sformatf("five flits replayed and dropped (%0d, %0d)",
          repeats[0], dups[1]));
    check(naks_sent[1] == 0 && nak_bits[1] == 0, "far receiver sent no NAK");
    check(naks_sent[0] == 0 && crc_err[0] == 0, "bad flits before the first good one ignored");
    $display("INFO %s: replay %0d clocks after the first take, duplicates %0d", test_name,
             rewind_cycle[0] - take_cycle[0], dups[1]);
  endtask

  // Section 6.2: replay on consecutive flit cycles, after a NAK and after retrain
  task automatic test_replay_consecutive();
    start_test("replay after NAK on consecutive cycles");
    log_on       = 1'b1;
    gen_on[0]    = 1'b1;
    gen_limit[0] = 10;
    target_n[0]  = 0;
    target_copy[0] = 1;
    wait_flits(0, 10);
    clocks(600 * BEATS);
    finish("NAK replay", 5000 * BEATS);
    check(log_replay_consecutive(2, 0, 9), "replayed 0 to 9 on consecutive flit cycles");
    check(naks_sent[1] == 1, $sformatf("exactly one NAK (%0d)", naks_sent[1]));
    check(replay_starts[0] == 1, $sformatf("one replay (%0d)", replay_starts[0]));
    check(np_count[0] == 1, "no-progress count 1");

    start_test("replay after retrain on consecutive cycles");
    log_on         = 1'b1;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 10;
    corrupt_all[1] = 1'b1;
    wait_flits(0, 10);
    clocks(40 * BEATS);
    do_retrain(RETRAIN_CK);
    clocks(200 * BEATS);
    finish("retrain replay", 5000 * BEATS);
    check(log_replay_consecutive(2, 0, 9), "replayed 0 to 9 on consecutive flit cycles");
    check(naks_sent[1] == 0, "no NAK from the far receiver");
    check(replay_starts[0] == 1 && no_prog[0] == 0, "one replay, first of a new count");
    check(count_after_retrain[0] == 1, "no-progress count 1 after retrain");
  endtask

  // Last data flit lost: only the idle flits that follow show it
  task automatic test_lost_last_flit();
    start_test("last data flit lost");
    replay_timeout = 16'hffff;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 10;
    target_n[0]    = 9;
    target_copy[0] = 1;
    target_drop[0] = 1'b1;
    finish("lost last flit", 2000 * BEATS);
    check(naks_sent[1] == 1 && seq_err[1] == 1, "idle flit ahead requested one NAK");
    check(replay_starts[0] == 1 && timer_exp[0] == 0, "NAK replay, no timer");
  endtask

  // G1: bit errors on an idle link
  task automatic test_idle_errors();
    longint flits;
    start_test("errors on an idle link");
    flits = SMALL ? 50000 : 200000;
    err_ppm[0] = 1000;  err_ppm[1] = 1000;
    clocks(flits * BEATS);
    err_ppm[0] = 0;     err_ppm[1] = 0;
    clocks(200);
    check(corrupted[0] > 10 && corrupted[1] > 10, "errors were injected");
    check(replay_starts[0] == 0 && replay_starts[1] == 0, "nothing replayed");
    check(no_prog[0] == 0 && no_prog[1] == 0 && retrains == 0, "no replay counted, no retrain");
    check(naks_sent[0] > 0 && naks_sent[0] <= crc_err[0] && naks_sent[1] <= crc_err[1],
          $sformatf("one NAK per episode (%0d/%0d NAKs, %0d/%0d CRC errors)", naks_sent[0],
                    naks_sent[1], crc_err[0], crc_err[1]));
    check(nak_rcv[0] > 0 && nak_rcv[0] <= naks_sent[1] && nak_rcv[1] <= naks_sent[0],
          "NAKs received, none invented");
    check(!g_side[0].u_rx.discard_r && !g_side[1].u_rx.discard_r && !local_nak[0] && !local_nak[1],
          "discard state ended by good idle flits");
    check(mon_errors == 0, "wire checks");
  endtask

  // G2: lane stuck in mid-replay, the no-progress count retrains once
  task automatic test_stuck_in_replay();
    start_test("lane stuck in mid-replay");
    nak_timeout    = 16'd300;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 2000;
    target_n[0]    = 300;
    target_copy[0] = 1;
    wait_replay_start(0);
    clocks(10 * BEATS);
    corrupt_all[0] = 1'b1;
    finish("stuck lane", 400000);
    check(retrains == 1, $sformatf("one retrain (%0d)", retrains));
    check(count_after_retrain[0] == 1, "replay after retrain is the first of a new count");
  endtask

  // Retrain requested in the middle of a replay
  task automatic test_retrain_in_replay();
    start_test("retrain in mid-replay");
    threshold      = 2;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 2000;
    gen_on[1]      = 1'b1;
    gen_limit[1]   = 2000;
    target_n[0]    = 500;
    target_copy[0] = 1;
    wait_replay_start(0);
    clocks(20 * BEATS);
    do_retrain(RETRAIN_CK);
    finish("retrain in replay", 400000);
    check(retrains == 1, $sformatf("no second retrain (%0d)", retrains));
    check(count_after_retrain[0] == 1, "replay after retrain is the first of a new count");
  endtask

  // G7: retrain under traffic with flits in the pipeline
  task automatic test_retrain_traffic();
    start_test("retrain with flits outstanding");
    gen_on[0]    = 1'b1;
    gen_limit[0] = 3000;
    gen_on[1]    = 1'b1;
    gen_limit[1] = 3000;
    wait_flits(0, 700);
    do_retrain(RETRAIN_CK);
    finish("retrain under traffic", 400000);
    check(replay_starts[0] == 1 && replay_starts[1] == 1 && no_prog[0] == 0 && no_prog[1] == 0,
          "one replay per side, first of a new count");
    check(count_after_retrain[0] == 1 && count_after_retrain[1] == 1, "count restarted at 1");
  endtask

  // G5: NAK during a replay whose range crosses 255 to 0. Acknowledges are
  // held back until the replay timer starts a replay of a full window, and
  // the NAK of an earlier error then restarts it.
  task automatic test_wrap_restart();
    longint block;
    start_test("NAK during a replay across the wrap");
    block          = SMALL ? 244 : 200;
    nak_timeout    = 16'd50;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 1500;
    target_n[0]    = block + (SMALL ? 4 : 10);
    target_copy[0] = 1;
    wait_flits(0, block);
    corrupt_all[1] = 1'b1;
    wait_timer_expiry(0);
    corrupt_all[1] = 1'b0;
    finish("wrap restart", 400000);
    check(replay_starts[0] >= 2, $sformatf("timer replay and NAK restart (%0d)", replay_starts[0]));
    check(cover_wrap_restart > 0, "NAK restarted a replay whose range wraps");
  endtask

  // Corrupted NAK, recovered by the NAK timer
  task automatic test_corrupt_nak();
    start_test("corrupted NAK");
    nak_timeout    = 16'd200;
    replay_timeout = 16'd4000;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 1500;
    target_n[0]    = 100;
    target_copy[0] = 1;
    corrupt_nak[1] = 1'b1;
    finish("corrupted NAK", 400000);
    check(!corrupt_nak[1], "a NAK was corrupted");
    check(naks_sent[1] >= 2, $sformatf("NAK timer sent the NAK again (%0d)", naks_sent[1]));
    check(timer_exp[0] == 0, "replay timer not needed");
  endtask

  // Acknowledges held back: replay timer, window full, empty NAKs ignored
  task automatic test_held_acks();
    start_test("acknowledges held back");
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 1500;
    wait_flits(0, 200);
    corrupt_all[1] = 1'b1;
    clocks(1200 * BEATS);
    corrupt_all[1] = 1'b0;
    finish("held acknowledges", 400000);
    check(timer_exp[0] > 0, "replay timer expired");
    check(nak_rcv[1] > 0 && replay_starts[1] == 0, "NAK with nothing to replay ignored");
    check(cover_full_window_dup > 0, "a duplicate a whole window behind");

    start_test("window full");
    replay_timeout = 16'hffff;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 1500;
    wait_flits(0, 100);
    corrupt_all[1] = 1'b1;
    clocks(1000 * BEATS);
    check(wire_next[0] - (ack_abs[0] + 1) == DEPTH, "window filled");
    check(idle_when_full[0] > 0, "idle flits while the window is full");
    corrupt_all[1] = 1'b0;
    finish("window full", 400000);
  endtask

  // G4: replay timer below the round trip. The timer is shortened when the
  // acknowledges are held back, so that the far receiver holds the whole
  // window when the replay starts.
  task automatic test_short_timer();
    start_test("replay timer below the round trip");
    replay_timeout = 16'hffff;
    gen_on[0]      = 1'b1;
    gen_limit[0]   = 3000;
    wait_flits(0, 500);
    corrupt_all[1] = 1'b1;
    replay_timeout = 16'd100;
    clocks(300 * BEATS);
    corrupt_all[1] = 1'b0;
    finish("short timer", 800000);
    check(dups[1] > 0, "duplicates arrived");
    check(naks_sent[1] == 0 && seq_err[1] == 0, "duplicates caused no NAK");
    check(cover_full_window_dup > 0, "a duplicate a whole window behind");
  endtask

  initial begin
    longint rtt;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed  = 0;
    failed  = 0;
    rst_n   = 1'b0;
    link_up = 1'b0;
    retrain = 1'b0;
    ring_ptr = 0;
    for (int d = 0; d < 2; d++) begin
      direct[d] = 1'b0;
      for (int i = 0; i < DELAY; i++) ring[d][i] = '0;
    end
    test_name = "zlib";
    check(tb_link_crc32_check() == 32'hCBF43926, "zlib check value");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    measure_round_trip(rtt);
    $display("INFO round trip %0d clocks", rtt);
    check(rtt >= 128 && rtt < 128 + 2 * BEATS, "round trip of 128 clocks");

    test_random("clean", 0, 0, 3000);
    test_random("errors 1e-3", 1000, 0, 20000);
    test_random("errors 1e-2", 10000, 0, 5000);
    test_random("errors and drops 1e-2", 5000, 5000, 5000);
    test_idle_window_ahead();
    test_duplicates_direct();
    test_nak_at_sent_flag();
    test_timeout_replay();
    test_lost_last_flit();
    test_replay_consecutive();
    test_wrap_restart();
    test_corrupt_nak();
    test_held_acks();
    test_short_timer();
    test_retrain_in_replay();
    test_stuck_in_replay();
    test_retrain_traffic();
    test_idle_errors();

    measure_goodput(0, goodput_clean);
    measure_goodput(1000, goodput_error);
    test_name = "goodput";
    $display("INFO goodput error-free %0.4f, at 1e-3 %0.4f, ratio %0.4f", goodput_clean,
             goodput_error, goodput_error / goodput_clean);
    check(goodput_error / goodput_clean >= 0.80, "target 2: goodput at 1e-3 at least 80%");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_link failed");
    $finish;
  end

endmodule
