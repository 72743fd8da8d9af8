// =============================================================================
// tb_cxs_ingress.sv
// Directed testbench for one CXS ingress port
// =============================================================================

module tb_cxs_ingress;
  import snz_pkg::*;

  parameter bit SMALL = 1'b0;
  parameter bit CHECK = 1'b1;

  // ---------------------------------------------------------------------------
  // Build
  // ---------------------------------------------------------------------------
  localparam int unsigned DATA_W     = cfg_cxs_data_w(SMALL);
  localparam int unsigned CNTL_W     = cfg_cxs_cntl_w(SMALL);
  localparam int unsigned Q_SLOTS    = cfg_queue_slots(SMALL);
  localparam int unsigned S          = DATA_W / SLOT_W;
  localparam int unsigned COUNT_W    = $clog2(Q_SLOTS + 1);
  localparam int unsigned CNTL_CHK   = chk_w(CNTL_W);
  localparam int unsigned SPTR_W     = $clog2(S);
  localparam int unsigned EPTR_W     = $clog2(DATA_W / 32);
  localparam int unsigned END_LSB    = S + S * SPTR_W;
  localparam int unsigned ERR_LSB    = END_LSB + S;
  localparam int unsigned EPTR_LSB   = ERR_LSB + S;
  localparam int unsigned TIMEOUT    = 20000;
  localparam int unsigned VIEW_SLOTS = 2 * PAYLOAD_SLOTS;
  localparam int unsigned AVAIL_N    = 2 * PAYLOAD_SLOTS - 1 + MAX_GROUP_SLOTS;

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          cxsvalid;
  logic [DATA_W-1:0]             cxsdata;
  logic [CNTL_W-1:0]             cxscntl;
  logic [PRCLTYPE_W-1:0]         cxsprcltype;
  logic                          cxslast;
  logic                          cxscrdrtn;
  logic                          cxsactivereq;
  logic                          cxsactivereqchk;
  logic [DATA_W/8-1:0]           data_chk_flip;
  logic                          valid_chk_flip;
  logic                          rtn_chk_flip;
  logic                          cxsvalidchk;
  logic [DATA_W/8-1:0]           cxsdatachk;
  logic [CNTL_CHK-1:0]           cxscntlchk;
  logic                          cxsprcltypechk;
  logic                          cxslastchk;
  logic                          cxscrdrtnchk;
  logic                          cxscrdgnt;
  logic                          cxscrdgntchk;
  logic                          cxsactiveack;
  logic                          cxsactiveackchk;
  logic                          cxsdeacthint;
  logic                          cxsdeacthintchk;
  logic                          link_active;
  logic                          quarantine_clear;
  slot_t [VIEW_SLOTS-1:0]        q_view;
  logic [COUNT_W-1:0]            q_count;
  logic [AVAIL_N:1]              q_avail;
  logic [PAYLOAD_SLOTS:0]        q_grp_valid_all;
  logic [PAYLOAD_SLOTS:0][GROUP_LEN_W-1:0] q_grp_len_all;
  logic [TAKE_W-1:0]             q_take;
  slot_t [PAYLOAD_SLOTS-1:0]     q_slots;
  logic                          q_grp_valid;
  logic [GROUP_LEN_W-1:0]        q_grp_len;
  cxs_state_e                    state;
  logic                          quarantined;
  ing_event_t                    event_out;

  // Odd byte parity on every driven signal
  logic [CNTL_CHK*8-1:0]         cntl_padded;

  assign cntl_padded    = (CNTL_CHK * 8)'(cxscntl);
  assign cxsvalidchk    = !cxsvalid ^ valid_chk_flip;
  assign cxsprcltypechk = !(^cxsprcltype);
  assign cxslastchk     = !cxslast;
  assign cxscrdrtnchk   = !cxscrdrtn ^ rtn_chk_flip;

  always_comb begin
    for (int b = 0; b < DATA_W / 8; b++) cxsdatachk[b] = !(^cxsdata[b*8+:8]) ^ data_chk_flip[b];
    for (int b = 0; b < CNTL_CHK; b++) cxscntlchk[b] = !(^cntl_padded[b*8+:8]);
  end

  always #5 clk = !clk;

  // Head view with nothing in flight, as the directed checks read it
  assign q_slots     = q_view[PAYLOAD_SLOTS-1:0];
  assign q_grp_valid = q_grp_valid_all[0];
  assign q_grp_len   = q_grp_len_all[0];

  snz_cxs_ingress #(
    .CXS_DATA_W  (DATA_W),
    .CXS_CNTL_W  (CNTL_W),
    .QUEUE_SLOTS (Q_SLOTS),
    .CXS_CHECK   (CHECK)
  ) u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_cxsvalid         (cxsvalid),
    .i_cxsvalidchk      (cxsvalidchk),
    .i_cxsdata          (cxsdata),
    .i_cxsdatachk       (cxsdatachk),
    .i_cxscntl          (cxscntl),
    .i_cxscntlchk       (cxscntlchk),
    .i_cxsprcltype      (cxsprcltype),
    .i_cxsprcltypechk   (cxsprcltypechk),
    .i_cxslast          (cxslast),
    .i_cxslastchk       (cxslastchk),
    .i_cxscrdrtn        (cxscrdrtn),
    .i_cxscrdrtnchk     (cxscrdrtnchk),
    .i_cxsactivereq     (cxsactivereq),
    .i_cxsactivereqchk  (cxsactivereqchk),
    .o_cxscrdgnt        (cxscrdgnt),
    .o_cxscrdgntchk     (cxscrdgntchk),
    .o_cxsactiveack     (cxsactiveack),
    .o_cxsactiveackchk  (cxsactiveackchk),
    .o_cxsdeacthint     (cxsdeacthint),
    .o_cxsdeacthintchk  (cxsdeacthintchk),
    .i_link_active      (link_active),
    .i_quarantine_clear (quarantine_clear),
    .o_q_slots          (q_view),
    .o_q_count          (q_count),
    .o_q_avail          (q_avail),
    .o_q_grp_valid      (q_grp_valid_all),
    .o_q_grp_len        (q_grp_len_all),
    .i_q_take           (q_take),
    .o_state            (state),
    .o_quarantined      (quarantined),
    .o_event            (event_out)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard counters
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  int          credits = 0;
  int unsigned cycle = 0;
  int unsigned placement_events = 0;
  int unsigned parity_data_events = 0;
  int unsigned parity_ctrl_events = 0;
  int unsigned overflow_events = 0;
  int unsigned dropped_total = 0;
  int unsigned grants_outside_run = 0;
  int unsigned bad_out_parity = 0;
  int          max_credits = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d] %s", cycle, what);
    end
  endfunction

  // Pin-level credit count, as the transmitter keeps it. A grant can be used
  // from the clock after it, and a flit or return without a credit is a
  // transmitter error that uses nothing.
  int unsigned misuses = 0;

  always @(posedge clk) begin
    bit flit_legal;
    bit return_legal;
    cycle <= cycle + 1;
    flit_legal   = cxsvalid && credits > 0;
    return_legal = cxscrdrtn && credits > int'(flit_legal);
    if (!rst_n) begin
      credits <= 0;
    end else begin
      credits <= credits + int'(cxscrdgnt) - int'(flit_legal) - int'(return_legal);
      misuses <= misuses + int'(cxsvalid && !flit_legal) + int'(cxscrdrtn && !return_legal);
      if (credits > max_credits) max_credits <= credits;
      if (event_out.placement) placement_events++;
      if (event_out.parity_data) parity_data_events++;
      if (event_out.parity_ctrl) parity_ctrl_events++;
      if (event_out.group_overflow) overflow_events++;
      dropped_total += int'(event_out.dropped_pkts);
      if (cxscrdgnt && state != CXS_RUN) grants_outside_run++;
      if (cxscrdgntchk == cxscrdgnt || cxsactiveackchk == cxsactiveack
          || cxsdeacthintchk == cxsdeacthint) bad_out_parity++;
    end
  end

  // ---------------------------------------------------------------------------
  // View checker
  // ---------------------------------------------------------------------------
  // Every clock, the count thermometer must match the count, and the group
  // length for each take the packer may have in flight must match the group
  // ends in the 28-slot view. A group whose end lies past the view must be
  // longer than what the view shows, at most 32 slots, and known once 32 of
  // its slots are queued.
  int unsigned view_checks = 0;
  int unsigned view_errors = 0;

  function automatic void view_error(string what);
    view_errors++;
    if (view_errors <= 10) $display("FAIL [%0d] view: %s", cycle, what);
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      int count;
      count = int'(q_count);
      view_checks++;
      for (int v = 1; v <= AVAIL_N; v++) begin
        if (q_avail[v] != (count >= v)) view_error($sformatf("count %0d, bit %0d of the thermometer", count, v));
      end
      for (int k = 0; k <= PAYLOAD_SLOTS; k++) begin
        int e;
        e = -1;
        for (int j = VIEW_SLOTS - 1; j >= k; j--) begin
          if (j < count && q_view[j].tag.group_end) e = j;
        end
        if (e >= 0) begin
          if (!q_grp_valid_all[k] || int'(q_grp_len_all[k]) != e - k + 1) begin
            view_error($sformatf("take %0d: group of %0d expected, valid %0b length %0d",
                                 k, e - k + 1, q_grp_valid_all[k], q_grp_len_all[k]));
          end
        end else if (count <= VIEW_SLOTS) begin
          if (q_grp_valid_all[k]) view_error($sformatf("take %0d: group valid with no end queued", k));
        end else if (q_grp_valid_all[k]) begin
          if (int'(q_grp_len_all[k]) <= VIEW_SLOTS - k || int'(q_grp_len_all[k]) > MAX_GROUP_SLOTS
              || int'(q_grp_len_all[k]) + k > count) begin
            view_error($sformatf("take %0d: group of %0d past the view", k, q_grp_len_all[k]));
          end
        end else if (count >= k + MAX_GROUP_SLOTS) begin
          view_error($sformatf("take %0d: 32 slots queued and no group end", k));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver tasks
  // ---------------------------------------------------------------------------
  task automatic idle(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_req(bit req, bit chk);
    cxsactivereq    = req;
    cxsactivereqchk = chk;
  endtask

  // Waits for a condition, one clock at a time, up to a limit
  task automatic wait_state(cxs_state_e want, int unsigned limit, string what);
    int unsigned n = 0;
    while (state != want && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(state == want, what);
  endtask

  task automatic send_flit(logic [DATA_W-1:0] data, logic [CNTL_W-1:0] cntl,
                           logic [PRCLTYPE_W-1:0] prcl, bit last);
    int unsigned n = 0;
    while (credits == 0 && n < 200) begin
      @(negedge clk);
      n++;
    end
    check(credits > 0, "credit available for a flit");
    cxsvalid    = 1'b1;
    cxsdata     = data;
    cxscntl     = cntl;
    cxsprcltype = prcl;
    cxslast     = last;
    @(negedge clk);
    cxsvalid      = 1'b0;
    data_chk_flip = '0;
  endtask

  task automatic return_all();
    int unsigned n = 0;
    while ((credits != 0 || state == CXS_RUN) && n < 200) begin
      cxscrdrtn = (credits > 0);
      @(negedge clk);
      n++;
    end
    cxscrdrtn = 1'b0;
  endtask

  task automatic activate(string what);
    set_req(1'b1, 1'b0);
    wait_state(CXS_RUN, 50, what);
    check(cxsactiveack, {what, ": ACK asserted"});
  endtask

  task automatic deactivate(string what);
    set_req(1'b0, 1'b1);
    idle(8);
    return_all();
    wait_state(CXS_STOP, 50, what);
    check(!cxsactiveack, {what, ": ACK released"});
  endtask

  // Pops n slots the way the packer does: chosen from the view of one clock,
  // driven from a register in the next, and applied at the end of that clock
  task automatic take(int unsigned n);
    @(negedge clk);
    q_take = TAKE_W'(n);
    @(negedge clk);
    q_take = '0;
  endtask

  // ---------------------------------------------------------------------------
  // CXSCNTL builders, written from the field order
  // START, END and ENDERROR are bit masks, pointers are numbers
  // ---------------------------------------------------------------------------
  function automatic logic [CNTL_W-1:0] cntl_word(
      int unsigned starts, int sp0, int sp1, int sp2,
      int unsigned ends, int unsigned errs, int ep0, int ep1);
    logic [CNTL_W-1:0] c = '0;
    int                sp[3];
    sp = '{sp0, sp1, sp2};
    c[S-1:0] = S'(starts);
    for (int n = 0; n < S && n < 3; n++) c[S+n*SPTR_W+:SPTR_W] = SPTR_W'(sp[n]);
    c[END_LSB+:S] = S'(ends);
    c[ERR_LSB+:S] = S'(errs);
    c[EPTR_LSB+:EPTR_W] = EPTR_W'(ep0);
    c[EPTR_LSB+EPTR_W+:EPTR_W] = EPTR_W'(ep1);
    return c;
  endfunction

  function automatic logic [DATA_W-1:0] pattern(int unsigned seed);
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) d[w*32+:32] = (seed << 16) ^ (w * 32'h9E37_79B9) ^ 32'h5A5A_0000;
    return d;
  endfunction

  // Expected slot, from the CXS placement rules
  typedef struct {
    bit                    start;
    bit                    pkt_end;
    int                    end_ptr;
    bit                    err;
    bit                    grp_end;
    int                    prcl;
    bit                    has_data;
    logic [SLOT_W-1:0]     data;
  } exp_slot_t;

  function automatic exp_slot_t exp(bit start, bit pkt_end, int end_ptr, bit err, bit grp_end,
                                    int prcl, logic [DATA_W-1:0] flit, int slot);
    exp_slot_t e;
    e.start   = start;
    e.pkt_end = pkt_end;
    e.end_ptr = end_ptr;
    e.err     = err;
    e.grp_end = grp_end;
    e.prcl     = prcl;
    e.has_data = 1'b1;
    e.data     = flit[slot*SLOT_W+:SLOT_W];
    return e;
  endfunction

  task automatic check_slot(int idx, exp_slot_t e, string what);
    slot_t s = q_view[idx];
    string tag;
    tag = $sformatf("%s slot %0d", what, idx);
    check(s.tag.pkt_start == e.start, {tag, " start"});
    check(s.tag.pkt_end == e.pkt_end, {tag, " end"});
    if (e.pkt_end) check(int'(s.tag.end_ptr) == e.end_ptr, {tag, " end pointer"});
    if (e.pkt_end) check(s.tag.end_error == e.err, {tag, " end error"});
    check(s.tag.group_end == e.grp_end, {tag, " group end"});
    check(int'(s.tag.prcltype) == e.prcl, {tag, " CXSPRCLTYPE"});
    if (e.has_data) check(s.data == e.data, {tag, " data"});
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset();
    check(state == CXS_STOP, "reset: port in STOP");
    check(!cxscrdgnt && !cxsactiveack, "reset: no grant, no ACK");
    check(q_count == '0 && !q_grp_valid, "reset: queue empty");
    check(!quarantined, "reset: not quarantined");
  endtask

  // CXSACTIVEREQ and its check bit change one clock apart
  task automatic test_skew();
    int unsigned ctrl_before = parity_ctrl_events;
    set_req(1'b1, 1'b1);
    idle(1);
    set_req(1'b1, 1'b0);
    activate("skew, request first");
    deactivate("skew, request first, back to STOP");

    set_req(1'b0, 1'b0);
    idle(1);
    set_req(1'b1, 1'b0);
    activate("skew, check bit first");
    check(parity_ctrl_events == ctrl_before && !quarantined, "skew: no parity error");
    deactivate("skew, check bit first, back to STOP");

    // Release skewed the other way round
    set_req(1'b0, 1'b0);
    idle(1);
    set_req(1'b0, 1'b1);
    idle(10);
    check(parity_ctrl_events == ctrl_before && !quarantined, "skew on release: no parity error");
  endtask

  // A real mismatch held on the request pair
  task automatic test_mismatch();
    int unsigned ctrl_before = parity_ctrl_events;
    set_req(1'b1, 1'b1);
    idle(12);
    check(parity_ctrl_events == ctrl_before + 1, "held mismatch: one parity error");
    check(quarantined, "held mismatch: quarantined");
    check(cxsdeacthint, "held mismatch: CXSDEACTHINT");
    check(state == CXS_STOP && !cxsactiveack, "held mismatch: no activation");
    set_req(1'b0, 1'b1);
    idle(6);
    quarantine_clear = 1'b1;
    idle(1);
    quarantine_clear = 1'b0;
    idle(3);
    check(!quarantined && !cxsdeacthint, "clear: quarantine left");
    check(state == CXS_STOP, "clear: STOP");
  endtask

  // Three flits forming two groups, checked slot by slot
  task automatic test_decode();
    logic [DATA_W-1:0] fa, fb, fc, fd;
    exp_slot_t         e[$];
    int unsigned       n;
    fa = pattern(1);
    fb = pattern(2);
    fc = pattern(3);
    fd = pattern(4);
    activate("decode: activation");
    idle(4);

    if (!SMALL) begin
      // A: one 64-byte packet, CXSLAST
      // B: 8 bytes at slot 0, 24 bytes from slot 1, a packet opening at slot 3
      // C: that packet ends at word 5 with ENDERROR, CXSLAST
      send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 15, 0), 3'd1, 1'b1);
      send_flit(fb, cntl_word(7, 0, 1, 3, 3, 0, 1, 9), 3'd2, 1'b0);
      send_flit(fc, cntl_word(0, 0, 0, 0, 1, 1, 5, 0), 3'd5, 1'b1);
      e.push_back(exp(1, 0, 0, 0, 0, 1, fa, 0));
      e.push_back(exp(0, 0, 0, 0, 0, 1, fa, 1));
      e.push_back(exp(0, 0, 0, 0, 0, 1, fa, 2));
      e.push_back(exp(0, 1, 3, 0, 1, 1, fa, 3));
      e.push_back(exp(1, 1, 1, 0, 0, 2, fb, 0));
      e.push_back(exp(1, 0, 0, 0, 0, 2, fb, 1));
      e.push_back(exp(0, 1, 1, 0, 0, 2, fb, 2));
      e.push_back(exp(1, 0, 0, 0, 0, 2, fb, 3));
      e.push_back(exp(0, 0, 0, 0, 0, 2, fc, 0));
      e.push_back(exp(0, 1, 1, 1, 1, 2, fc, 1));
    end else begin
      // A: one 32-byte packet, CXSLAST
      // B: 8 bytes at slot 0, a packet opening at slot 1
      // C: that packet fills the flit
      // D: it ends at word 2 with ENDERROR, CXSLAST
      send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 7, 0), 3'd1, 1'b1);
      send_flit(fb, cntl_word(3, 0, 1, 0, 1, 0, 1, 0), 3'd2, 1'b0);
      send_flit(fc, cntl_word(0, 0, 0, 0, 0, 0, 0, 0), 3'd5, 1'b0);
      send_flit(fd, cntl_word(0, 0, 0, 0, 1, 1, 2, 0), 3'd6, 1'b1);
      e.push_back(exp(1, 0, 0, 0, 0, 1, fa, 0));
      e.push_back(exp(0, 1, 3, 0, 1, 1, fa, 1));
      e.push_back(exp(1, 1, 1, 0, 0, 2, fb, 0));
      e.push_back(exp(1, 0, 0, 0, 0, 2, fb, 1));
      e.push_back(exp(0, 0, 0, 0, 0, 2, fc, 0));
      e.push_back(exp(0, 0, 0, 0, 0, 2, fc, 1));
      e.push_back(exp(0, 1, 2, 1, 1, 2, fd, 0));
    end
    idle(3);

    n = e.size();
    check(int'(q_count) == n, $sformatf("decode: %0d slots queued (saw %0d)", n, q_count));
    for (int i = 0; i < int'(n); i++) check_slot(i, e[i], "decode");
    check(q_grp_valid && int'(q_grp_len) == S, "decode: first group is one CXS flit");

    // Pop the first group, the rest moves to the head
    take(S);
    check(int'(q_count) == n - S, "decode: count after the first take");
    check(q_grp_valid && int'(q_grp_len) == n - S, "decode: second group length");
    for (int i = 0; i < int'(n - S); i++) check_slot(i, e[i+S], "decode after take");
    take(n - S);
    check(q_count == '0 && !q_grp_valid, "decode: queue empty after takes");
    check(placement_events == 0 && parity_data_events == 0, "decode: no error events");
  endtask

  // A packet that opens in a flit without CXSLAST and ends before another
  // packet of the same group: only the last used slot of the CXSLAST flit
  // ends the group
  task automatic test_open_without_last();
    logic [DATA_W-1:0] fd, fe;
    exp_slot_t         e[$];
    fd = pattern(5);
    fe = pattern(6);

    // D: a packet from slot 0 that stays open, no CXSLAST
    // E: it ends at word 3 of slot 0, one packet in slot 1, CXSLAST
    send_flit(fd, cntl_word(1, 0, 0, 0, 0, 0, 0, 0), 3'd3, 1'b0);
    send_flit(fe, cntl_word(1, 1, 0, 0, 3, 0, 3, 7), 3'd4, 1'b1);
    e.push_back(exp(1, 0, 0, 0, 0, 3, fd, 0));
    for (int i = 1; i < int'(S); i++) e.push_back(exp(0, 0, 0, 0, 0, 3, fd, i));
    e.push_back(exp(0, 1, 3, 0, 0, 3, fe, 0));
    e.push_back(exp(1, 1, 3, 0, 1, 4, fe, 1));
    idle(3);

    check(int'(q_count) == S + 2, $sformatf("open without last: %0d slots queued (saw %0d)", S + 2, q_count));
    for (int i = 0; i < int'(S + 2); i++) check_slot(i, e[i], "open without last");
    check(q_grp_valid && int'(q_grp_len) == S + 2, "open without last: one group of both packets");
    take(S + 2);
    check(q_count == '0 && !q_grp_valid, "open without last: queue empty after the take");
  endtask

  // Two clocks from the CXSVALID sample to the queue outputs
  task automatic test_latency();
    logic [DATA_W-1:0] fa = pattern(7);
    int unsigned       sample_cycle;
    int unsigned       seen_cycle;
    check(q_count == '0, "latency: queue empty at the start");
    while (credits == 0) @(negedge clk);
    cxsvalid     = 1'b1;
    cxsdata      = fa;
    cxscntl      = cntl_word(1, 0, 0, 0, 1, 0, 3, 0);
    cxsprcltype  = 3'd4;
    cxslast      = 1'b1;
    sample_cycle = cycle;
    @(negedge clk);
    cxsvalid = 1'b0;
    while (q_count == '0 && cycle < sample_cycle + 10) @(negedge clk);
    seen_cycle = cycle;
    check(seen_cycle - sample_cycle == 2,
          $sformatf("latency: slot visible %0d clocks after CXSVALID", seen_cycle - sample_cycle));
    check(q_slots[0].tag.pkt_start && q_slots[0].tag.pkt_end && q_slots[0].tag.group_end,
          "latency: single-slot packet tags");
    take(1);
  endtask

  // Placement violations and the recovery after them
  task automatic test_placement();
    logic [DATA_W-1:0] fa = pattern(11);
    int unsigned       base = placement_events;
    int unsigned       drops = dropped_total;
    exp_slot_t         closing;

    // First start not at slot 0 of a flit with no open packet
    send_flit(fa, cntl_word(1, 1, 0, 0, 1, 0, 4 * 1 + 3, 0), 3'd1, 1'b1);
    idle(3);
    check(placement_events == base + 1, "placement: late first start counted");
    check(q_count == '0, "placement: nothing queued");

    // A legal single-slot packet resynchronizes
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 2, 0), 3'd3, 1'b1);
    idle(3);
    check(q_count == 1, "placement: legal packet after violation queued");
    check_slot(0, exp(1, 1, 2, 0, 1, 3, fa, 0), "placement");
    take(1);

    // END with no packet open
    send_flit(fa, cntl_word(0, 0, 0, 0, 1, 0, 1, 0), 3'd3, 1'b1);
    idle(3);
    check(placement_events == base + 2, "placement: END with no open packet counted");
    check(q_count == '0, "placement: orphan END not queued");

    // START while a packet is open: the open packet closes with error
    send_flit(fa, cntl_word(1, 0, 0, 0, 0, 0, 0, 0), 3'd2, 1'b0);
    send_flit(fa, cntl_word(1, 0, 0, 0, 0, 0, 0, 0), 3'd2, 1'b1);
    idle(3);
    check(placement_events == base + 3, "placement: START while open counted");
    check(int'(q_count) == S + 1, "placement: open packet closed by one slot");
    // The closing slot carries no defined data
    closing          = exp(0, 1, 3, 1, 1, 2, fa, 0);
    closing.has_data = 1'b0;
    check_slot(int'(S), closing, "placement close");
    check(q_grp_valid && int'(q_grp_len) == S + 1, "placement: group closed");
    check(dropped_total >= drops + 1, "placement: started packet in bad flit dropped");
    take(S + 1);
    idle(2);
  endtask

  // Data parity error: the packet ends with end error
  task automatic test_data_parity();
    logic [DATA_W-1:0] fa = pattern(21);
    int unsigned       base = parity_data_events;
    data_chk_flip    = '0;
    data_chk_flip[5] = 1'b1;
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd1, 1'b1);
    idle(3);
    check(parity_data_events == base + 1, "data parity: counted");
    check(!quarantined, "data parity: no quarantine");
    check(q_count == 1, "data parity: packet queued");
    check_slot(0, exp(1, 1, 3, 1, 1, 1, fa, 0), "data parity");
    take(1);

    // Bad byte in the first flit of a packet that ends in the next one
    data_chk_flip    = '0;
    data_chk_flip[0] = 1'b1;
    send_flit(fa, cntl_word(1, 0, 0, 0, 0, 0, 0, 0), 3'd1, 1'b0);
    send_flit(fa, cntl_word(0, 0, 0, 0, 1, 0, 3, 0), 3'd1, 1'b1);
    idle(3);
    check(parity_data_events == base + 2, "data parity: second error counted");
    check(int'(q_count) == S + 1, "data parity: spanning packet queued");
    check_slot(int'(S), exp(0, 1, 3, 1, 1, 1, fa, 0), "data parity, end in clean flit");
    take(S + 1);
  endtask

  // 32 slots without CXSLAST: group end forced on the 32nd slot
  task automatic test_group_limit();
    int unsigned base = overflow_events;
    int unsigned flits = MAX_GROUP_SLOTS / S;
    for (int f = 0; f < int'(flits); f++) begin
      send_flit(pattern(100 + f), (f == 0) ? cntl_word(1, 0, 0, 0, 0, 0, 0, 0) : '0, 3'd0, 1'b0);
    end
    send_flit(pattern(200), cntl_word(0, 0, 0, 0, 1, 0, 3, 0), 3'd0, 1'b1);
    idle(3);
    check(overflow_events == base + 1, "group limit: overflow counted once");
    check(int'(q_count) == MAX_GROUP_SLOTS + 1, "group limit: all slots queued");
    check(q_grp_valid && int'(q_grp_len) == MAX_GROUP_SLOTS, "group limit: group of 32");
    check(q_slots[0].tag.pkt_start && !q_slots[0].tag.group_end, "group limit: first slot");
    for (int i = 0; i < 2; i++) take(PAYLOAD_SLOTS);
    take(MAX_GROUP_SLOTS - 2 * PAYLOAD_SLOTS);
    check(q_count == 1 && q_grp_valid && q_grp_len == 1, "group limit: tail group of one slot");
    check_slot(0, exp(0, 1, 3, 0, 1, 0, pattern(200), 0), "group limit tail");
    take(1);
  endtask

  // Link down drops the queue, then queueing resumes at a packet start
  task automatic test_link_down();
    logic [DATA_W-1:0] fa = pattern(31);
    int unsigned       drops;
    // One whole packet and one open packet
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd1, 1'b1);
    send_flit(fa, cntl_word(1, 0, 0, 0, 0, 0, 0, 0), 3'd1, 1'b0);
    idle(3);
    check(int'(q_count) == S + 1, "link down: slots queued base");
    drops = dropped_total;
    link_active = 1'b0;
    idle(3);
    check(q_count == '0 && !q_grp_valid, "link down: queue dropped");
    check(cxsdeacthint, "link down: CXSDEACTHINT");
    idle(40);
    check(dropped_total == drops + 2, $sformatf("link down: two packets counted (saw %0d)",
                                               dropped_total - drops));
    check(!cxscrdgnt, "link down: no grant");
    link_active = 1'b1;
    idle(4);
    // The tail of the open packet is dropped, the next start is queued
    send_flit(fa, cntl_word(1, 1, 0, 0, 3, 0, 1, 6), 3'd2, 1'b1);
    idle(3);
    check(int'(q_count) == 1, "link down: only the new packet queued");
    check_slot(0, exp(1, 1, 2, 0, 1, 2, fa, 1), "link down resume");
    take(1);
  endtask

  // Flits that hold a credit while the link is down are dropped and counted
  task automatic test_flit_link_down();
    logic [DATA_W-1:0] fa = pattern(35);
    int unsigned       drops;
    int unsigned       ctrl;
    int unsigned       n = 0;
    while (credits < 2 && n < 100) begin
      @(negedge clk);
      n++;
    end
    check(credits >= 2, "flit in link down: credits held");
    check(q_count == '0, "flit in link down: queue empty before");
    link_active = 1'b0;
    idle(3);
    drops = dropped_total;
    ctrl  = parity_ctrl_events;
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd1, 1'b1);
    send_flit(fa, cntl_word(3, 0, 1, 0, 3, 0, 3, 7), 3'd1, 1'b1);
    idle(12);
    check(q_count == '0 && !q_grp_valid, "flit in link down: nothing queued");
    check(dropped_total == drops + 3, $sformatf("flit in link down: three dropped packets (saw %0d)",
                                               dropped_total - drops));
    check(parity_ctrl_events == ctrl && !quarantined, "flit in link down: no control error");
    link_active = 1'b1;
    idle(4);
  endtask

  // Queue filled with the packer stalled, then drained across the wrap
  task automatic test_fill();
    int unsigned flits = 0;
    int unsigned quiet = 0;
    int unsigned next_slot = 0;
    int unsigned total;
    int unsigned choice;
    int unsigned full_takes = 0;
    bit          order_ok = 1'b1;
    while (quiet < 40 && flits < 2 * Q_SLOTS) begin
      if (credits > 0) begin
        send_flit(pattern(300 + flits), cntl_word(1, 0, 0, 0, 1, 0, DATA_W / 32 - 1, 0), 3'd3, 1'b1);
        flits++;
        quiet = 0;
      end else begin
        @(negedge clk);
        quiet++;
      end
    end
    idle(3);
    check(int'(q_count) == Q_SLOTS, $sformatf("fill: queue full at %0d slots (saw %0d)",
                                              Q_SLOTS, q_count));
    check(credits == 0, "fill: no credit outstanding against a full queue");
    check(q_grp_valid && int'(q_grp_len) == S, "fill: head group of one flit");

    // Drain at full rate like the packer: every clock the take chosen in the
    // last clock is driven, and the next one is chosen from the view past it.
    // The order of the slots is checked over the view past the take in flight.
    total  = flits * S;
    choice = 0;
    do begin
      int unsigned flight;
      int unsigned left;
      flight = choice;
      q_take = TAKE_W'(flight);
      left   = int'(q_count) - flight;
      for (int i = 0; i + flight < VIEW_SLOTS && i < left; i++) begin
        if (q_view[i+flight].data != pattern(300 + (next_slot + i) / S)[((next_slot + i) % S)*SLOT_W+:SLOT_W]) begin
          order_ok = 1'b0;
        end
      end
      choice = (left > PAYLOAD_SLOTS) ? PAYLOAD_SLOTS : left;
      next_slot += choice;
      if (choice == PAYLOAD_SLOTS) full_takes++;
      @(negedge clk);
    end while (q_count != '0 || choice != 0);
    q_take = '0;
    check(full_takes >= total / PAYLOAD_SLOTS - 1, $sformatf("fill: %0d takes of 14 on consecutive clocks", full_takes));
    check(order_ok, "fill: slots leave in order");
    check(next_slot == total, "fill: every slot drained once");
  endtask

  // Sends one flit whether or not a credit is held
  task automatic raw_flit(logic [DATA_W-1:0] data, logic [CNTL_W-1:0] cntl,
                          logic [PRCLTYPE_W-1:0] prcl, bit last);
    cxsvalid    = 1'b1;
    cxsdata     = data;
    cxscntl     = cntl;
    cxsprcltype = prcl;
    cxslast     = last;
    @(negedge clk);
    cxsvalid = 1'b0;
  endtask

  task automatic pulse_clear();
    quarantine_clear = 1'b1;
    @(negedge clk);
    quarantine_clear = 1'b0;
  endtask

  // CXSVALID parity error with a packet open: the packet closes with error
  // The clear resets the transmitter too, so no packet is open after it. A
  // flit that ends a packet in slot 0 and starts one in slot 1 is then a
  // placement violation (END with no packet open), dropped whole, and the
  // next legal packet is queued whole. The queue is empty before.
  task automatic check_clear_in_step(logic [DATA_W-1:0] fa, logic [DATA_W-1:0] fb, string what);
    int unsigned placements = placement_events;
    int unsigned drops = dropped_total;
    send_flit(fb, cntl_word(1, 1, 0, 0, 3, 0, 1, 6), 3'd2, 1'b1);
    idle(3);
    check(placement_events == placements + 1, {what, ": tail after the clear is a violation"});
    check(dropped_total == drops + 1, $sformatf("%s: one dropped start (%0d)", what, dropped_total - drops));
    check(int'(q_count) == 0, {what, ": nothing of the violation queued"});
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 2, 0), 3'd2, 1'b1);
    idle(3);
    check(placement_events == placements + 1, {what, ": legal packet after the clear is no violation"});
    check(int'(q_count) == 1, {what, ": the legal packet queued"});
    check_slot(0, exp(1, 1, 2, 0, 1, 2, fa, 0), {what, " resume"});
    take(1);
  endtask

  task automatic test_quarantine_open_packet();
    logic [DATA_W-1:0] fa = pattern(41);
    logic [DATA_W-1:0] fb = pattern(42);
    int unsigned       ctrl = parity_ctrl_events;
    int unsigned       drops;
    exp_slot_t         closing;
    activate("quarantine open: activation");
    idle(4);
    send_flit(fa, cntl_word(1, 0, 0, 0, 0, 0, 0, 0), 3'd6, 1'b0);
    idle(3);
    check(int'(q_count) == S, "quarantine open: open packet queued");
    valid_chk_flip = 1'b1;
    idle(1);
    valid_chk_flip = 1'b0;
    idle(4);
    check(quarantined && cxsdeacthint, "quarantine open: quarantined with CXSDEACTHINT");
    check(parity_ctrl_events == ctrl + 1, "quarantine open: one control error");
    check(int'(q_count) == S + 1, "quarantine open: one closing slot");
    closing          = exp(0, 1, 3, 1, 1, 6, fa, 0);
    closing.has_data = 1'b0;
    check_slot(int'(S), closing, "quarantine open close");
    check(q_grp_valid && int'(q_grp_len) == S + 1, "quarantine open: group closed");

    // Flits that arrive in quarantine are dropped and their packets counted
    drops = dropped_total;
    send_flit(fb, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd6, 1'b1);
    send_flit(fb, cntl_word(3, 0, 1, 0, 3, 0, 3, 7), 3'd6, 1'b1);
    idle(6);
    check(int'(q_count) == S + 1, "quarantine open: nothing queued in quarantine");
    check(dropped_total == drops + 3, $sformatf("quarantine open: three dropped packets (%0d)",
                                               dropped_total - drops));
    check(!cxscrdgnt && credits >= 0, "quarantine open: no grant");
    take(S + 1);

    // The upstream deactivates, then software clears the port
    deactivate("quarantine open: deactivation");
    pulse_clear();
    check(!quarantined && state == CXS_STOP, "quarantine open: cleared to STOP");
    activate("quarantine open: activation after the clear");
    idle(4);
    check_clear_in_step(fa, fb, "quarantine open");
  endtask

  // CXSCRDRTN parity error with a group open: the last slot is sealed
  task automatic test_quarantine_open_group();
    logic [DATA_W-1:0] fa = pattern(51);
    int unsigned       ctrl = parity_ctrl_events;
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd1, 1'b0);
    idle(3);
    check(q_count == 1 && !q_grp_valid, "quarantine group: packet queued, group open");
    rtn_chk_flip = 1'b1;
    idle(1);
    rtn_chk_flip = 1'b0;
    idle(3);
    check(quarantined && parity_ctrl_events == ctrl + 1, "quarantine group: one control error");
    check(q_count == 1, "quarantine group: no slot added");
    check_slot(0, exp(1, 1, 3, 0, 1, 1, fa, 0), "quarantine group seal");
    check(q_grp_valid && q_grp_len == 1, "quarantine group: group of one slot");
    take(1);
    deactivate("quarantine group: deactivation");
    pulse_clear();
  endtask

  // A seal on a slot behind the head window reaches the window after a take
  task automatic test_quarantine_far_group();
    int unsigned       slots = PAYLOAD_SLOTS + 2;
    int unsigned       ctrl;
    bit                head_ok = 1'b1;
    logic [DATA_W-1:0] flit;
    exp_slot_t         e;
    activate("quarantine far group: activation");
    idle(4);
    ctrl = parity_ctrl_events;
    // One whole packet per flit and no CXSLAST, so the group stays open
    for (int f = 0; f < int'(slots / S); f++) begin
      send_flit(pattern(400 + f), cntl_word(1, 0, 0, 0, 1, 0, DATA_W / 32 - 1, 0), 3'd4, 1'b0);
    end
    idle(3);
    check(int'(q_count) == slots && !q_grp_valid, "quarantine far group: group open");
    rtn_chk_flip = 1'b1;
    idle(1);
    rtn_chk_flip = 1'b0;
    idle(3);
    check(quarantined && parity_ctrl_events == ctrl + 1, "quarantine far group: one control error");
    check(int'(q_count) == slots, "quarantine far group: no slot added");
    check(q_grp_valid && int'(q_grp_len) == slots, "quarantine far group: group sealed");
    for (int i = 0; i < PAYLOAD_SLOTS; i++) begin
      if (q_slots[i].tag.group_end) head_ok = 1'b0;
    end
    check(head_ok, "quarantine far group: no group end in the head window");
    take(PAYLOAD_SLOTS);
    idle(1);
    check(q_count == 2 && q_grp_valid && q_grp_len == 2, "quarantine far group: two slots left");
    for (int i = PAYLOAD_SLOTS; i < int'(slots); i++) begin
      flit = pattern(400 + i / int'(S));
      e    = exp(i % int'(S) == 0, i % int'(S) == int'(S) - 1, 3, 0, i == int'(slots) - 1, 4,
                 flit, i % int'(S));
      check_slot(i - PAYLOAD_SLOTS, e, "quarantine far group");
    end
    take(2);
    deactivate("quarantine far group: deactivation");
    pulse_clear();
  endtask

  // A violating flit with CXSLAST while a group is open seals the group
  task automatic test_seal_on_violation();
    logic [DATA_W-1:0] fa = pattern(61);
    int unsigned       base = placement_events;
    activate("seal: activation");
    idle(4);
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 1, 0), 3'd2, 1'b0);
    send_flit(fa, cntl_word(0, 0, 0, 0, 1, 0, 2, 0), 3'd2, 1'b1);
    idle(3);
    check(placement_events == base + 1, "seal: violation counted");
    check(q_count == 1, "seal: violating flit dropped");
    check_slot(0, exp(1, 1, 1, 0, 1, 2, fa, 0), "seal");
    check(q_grp_valid && q_grp_len == 1, "seal: group closed");
    take(1);
  endtask

  // A violation seals a group whose last slot lies past the 28-slot head
  // window, so the group end must be written into the store
  task automatic test_seal_in_store();
    logic [DATA_W-1:0] fa = pattern(63);
    int unsigned       base = placement_events;
    int unsigned       slots = 28 + 1;
    for (int f = 0; f < int'(28 / S); f++) begin
      send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 4 * S - 1, 0), 3'd2, 1'b0);
    end
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd2, 1'b0);
    send_flit(fa, cntl_word(0, 0, 0, 0, 1, 0, 2, 0), 3'd2, 1'b1);
    idle(3);
    check(placement_events == base + 1, "seal in store: violation counted");
    check(int'(q_count) == slots, $sformatf("seal in store: %0d slots queued (saw %0d)", slots, q_count));
    check(q_grp_valid && int'(q_grp_len) == slots, "seal in store: group closed on its last slot");
    take(14);
    take(14);
    idle(2);
    check(int'(q_count) == 1 && q_slots[0].tag.group_end, "seal in store: group end read back from the store");
    take(1);
    idle(2);
    check(q_count == '0, "seal in store: queue empty");
  endtask

  // Flits and returns beyond the credits held
  task automatic test_beyond_credits();
    logic [DATA_W-1:0] fa = pattern(71);
    int unsigned       ctrl;
    int unsigned       drops;
    deactivate("beyond: deactivation");
    ctrl  = parity_ctrl_events;
    drops = dropped_total;
    raw_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd1, 1'b1);
    idle(4);
    check(parity_ctrl_events == ctrl + 1, "beyond: flit in STOP is a control error");
    check(dropped_total == drops + 1, "beyond: its packet counted as dropped");
    check(q_count == '0 && !quarantined, "beyond: nothing queued, no quarantine");
    cxscrdrtn = 1'b1;
    @(negedge clk);
    cxscrdrtn = 1'b0;
    idle(4);
    check(parity_ctrl_events == ctrl + 2, "beyond: return in STOP is a control error");
    credits = 0;
  endtask

  // A flit or a return driven with no credit held, in the clock of the first
  // grant after activation or in the clock before it. It must be ignored and
  // counted, the grant stays with the transmitter, and every credit granted
  // afterwards carries a legal flit. A flit that continues a packet left open
  // before the deactivation cuts that packet with a closing slot.
  task automatic grant_clock_case(bit use_flit, bit ahead, bit open, string what);
    logic [DATA_W-1:0] bad = pattern(600);
    logic [DATA_W-1:0] flit;
    int unsigned       ctrl;
    int unsigned       drops;
    int unsigned       wrong;
    int unsigned       held;
    int unsigned       n = 0;
    int                peak = 0;
    bit                order_ok = 1'b1;
    exp_slot_t         closing;
    int unsigned       queued = open ? S : 0;
    check(state == CXS_STOP && credits == 0 && int'(q_count) == queued, {what, ": starts in STOP"});
    ctrl  = parity_ctrl_events;
    drops = dropped_total;
    wrong = misuses;
    set_req(1'b1, 1'b0);
    if (ahead) begin
      while (state != CXS_ACTIVATE && n < 50) begin
        @(negedge clk);
        n++;
      end
    end else begin
      while (!cxscrdgnt && n < 50) begin
        @(negedge clk);
        n++;
      end
    end
    check(credits == 0, {what, ": no credit held"});

    // The error, then a legal flit on the first credit granted
    cxsvalid    = use_flit;
    cxscrdrtn   = !use_flit;
    cxsdata     = bad;
    cxscntl     = open ? cntl_word(0, 0, 0, 0, 1, 0, 3, 0) : cntl_word(1, 0, 0, 0, 1, 0, 3, 0);
    cxsprcltype = 3'd1;
    cxslast     = 1'b1;
    @(negedge clk);
    cxsvalid  = 1'b0;
    cxscrdrtn = 1'b0;
    if (ahead) begin
      check(cxscrdgnt, {what, ": grant in the next clock"});
      @(negedge clk);
    end
    check(credits == 1, {what, ": the grant is held"});
    flit = pattern(601);
    send_flit(flit, cntl_word(1, 0, 0, 0, 1, 0, DATA_W / 32 - 1, 0), 3'd2, 1'b1);
    idle(3);
    check(misuses == wrong + 1, {what, ": one transmitter error"});
    check(parity_ctrl_events == ctrl + 1, {what, ": one control error"});
    check(dropped_total == drops + int'(use_flit && !open), {what, ": a dropped packet for a start only"});
    check(!quarantined, {what, ": no quarantine"});
    if (open) begin
      check(int'(q_count) == 2 * S + 1, $sformatf("%s: open packet closed, legal flit queued (%0d slots)",
                                                 what, q_count));
      for (int i = 0; i < int'(S); i++) check_slot(i, exp(i == 0, 0, 0, 0, 0, 4, pattern(599), i), what);
      closing          = exp(0, 1, 3, 1, 1, 4, bad, 0);
      closing.has_data = 1'b0;
      check_slot(int'(S), closing, {what, " close"});
      check(q_grp_valid && int'(q_grp_len) == S + 1, {what, ": cut packet is one group"});
      take(S + 1);
    end
    check(int'(q_count) == S, $sformatf("%s: the legal flit queued (%0d slots)", what, q_count));
    for (int i = 0; i < int'(S); i++) begin
      check_slot(i, exp(i == 0, i == int'(S) - 1, 3, 0, i == int'(S) - 1, 2, flit, i), what);
    end
    take(S);

    // The transmitter keeps what it is given until the grants stop
    n = 0;
    while (n < 20) begin
      held = credits;
      @(negedge clk);
      n = (credits == held) ? n + 1 : 0;
      if (credits > peak) peak = credits;
    end
    held = credits;
    check(peak <= int'(CXS_MAX_CREDIT) && held == CXS_MAX_CREDIT,
          $sformatf("%s: %0d credits held after the grants stop (peak %0d)", what, held, peak));

    // Every credit held is spent on one whole packet, back to back
    for (int f = 0; f < int'(held); f++) begin
      send_flit(pattern(610 + f), cntl_word(1, 0, 0, 0, 1, 0, DATA_W / 32 - 1, 0), 3'd3, 1'b1);
    end
    idle(3);
    check(parity_ctrl_events == ctrl + 1 && misuses == wrong + 1,
          {what, ": no error on the flits that spend the credits"});
    check(dropped_total == drops + int'(use_flit && !open), {what, ": no packet dropped after the error"});
    check(int'(q_count) == held * S, $sformatf("%s: %0d flits queued (saw %0d slots)", what, held, q_count));
    for (int f = 0; f < int'(held) && int'(q_count) >= int'(S); f++) begin
      for (int i = 0; i < int'(S); i++) begin
        if (q_slots[i].data != pattern(610 + f)[i*SLOT_W+:SLOT_W] || q_slots[i].tag.pkt_start != (i == 0)
            || q_slots[i].tag.group_end != (i == int'(S) - 1)) begin
          order_ok = 1'b0;
        end
      end
      take(S);
    end
    check(order_ok && q_count == '0, {what, ": every packet whole and in order"});
    deactivate({what, ": deactivation"});
  endtask

  task automatic test_grant_clock();
    deactivate("grant clock: deactivation");
    grant_clock_case(1'b1, 1'b0, 1'b0, "flit in the grant clock");
    grant_clock_case(1'b0, 1'b0, 1'b0, "return in the grant clock");
    grant_clock_case(1'b1, 1'b1, 1'b0, "flit before the grant clock");
    grant_clock_case(1'b0, 1'b1, 1'b0, "return before the grant clock");

    // A packet left open by the last flit before a deactivation
    activate("grant clock: activation");
    idle(4);
    send_flit(pattern(599), cntl_word(1, 0, 0, 0, 0, 0, 0, 0), 3'd4, 1'b0);
    deactivate("grant clock: deactivation with a packet open");
    grant_clock_case(1'b1, 1'b0, 1'b1, "flit in the grant clock, packet open");
  endtask

  // Quarantine clear in mid-traffic without a quarantine
  task automatic test_clear_mid_traffic();
    logic [DATA_W-1:0] fa = pattern(81);
    logic [DATA_W-1:0] fb = pattern(82);
    exp_slot_t         closing;
    activate("clear: activation");
    idle(4);
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd3, 1'b0);
    send_flit(fa, cntl_word(1, 0, 0, 0, 0, 0, 0, 0), 3'd3, 1'b0);
    idle(3);
    check(int'(q_count) == S + 1, "clear: packets queued");
    // The upstream is reset with the clear, so its credits go too
    set_req(1'b0, 1'b1);
    pulse_clear();
    credits = 0;
    check(state == CXS_STOP && !cxsactiveack && !cxscrdgnt, "clear: STOP at once");
    // Request in the first clock after the clear
    set_req(1'b1, 1'b0);
    idle(3);
    check(int'(q_count) == S + 2, "clear: open packet closed by one slot");
    closing          = exp(0, 1, 3, 1, 1, 3, fa, 0);
    closing.has_data = 1'b0;
    check_slot(int'(S) + 1, closing, "clear close");
    check(q_grp_valid && int'(q_grp_len) == S + 2, "clear: group closed");
    wait_state(CXS_RUN, 50, "clear: activation after the clear");
    take(S + 2);
    idle(4);
    check_clear_in_step(fa, fb, "clear");
  endtask

  // A 14-slot take that ends inside a spilled group, driven in the clock of a
  // quarantine clear. The clear keeps the queue and applies the take, so the
  // head moves on by exactly 14 slots and the rest of the group stays whole.
  task automatic test_clear_spilled_take();
    int                total = 44;
    logic [DATA_W-1:0] flit;
    exp_slot_t         e[$];
    int                spill_last;
    int                next;
    int                left;
    int                n;
    int                group_end;
    bit                kept;
    activate("clear spill: activation");
    idle(4);

    // One packet, one group
    flit = pattern(501);
    send_flit(flit, cntl_word(1, 0, 0, 0, 1, 0, 4 * S - 1, 0), 3'd1, 1'b1);
    for (int i = 0; i < int'(S); i++) begin
      e.push_back(exp(i == 0, i == int'(S) - 1, 3, 0, i == int'(S) - 1, 1, flit, i));
    end

    // Spilled group: one packet of 18 slots, ending at word 5 of its last flit
    for (int f = 0; f < int'(16 / S); f++) begin
      flit = pattern(510 + f);
      send_flit(flit, (f == 0) ? cntl_word(1, 0, 0, 0, 0, 0, 0, 0) : '0, 3'd2, 1'b0);
      for (int i = 0; i < int'(S); i++) e.push_back(exp(f == 0 && i == 0, 0, 0, 0, 0, 2, flit, i));
    end
    flit = pattern(510 + 16 / S);
    send_flit(flit, cntl_word(0, 0, 0, 0, 1, 0, 5, 0), 3'd2, 1'b1);
    e.push_back(exp(0, 0, 0, 0, 0, 2, flit, 0));
    e.push_back(exp(0, 1, 1, 0, 1, 2, flit, 1));
    spill_last = e.size() - 1;

    // Two packets in one group, then one-flit groups up to 44 slots, so that
    // half of the view after the take is read from the store
    flit = pattern(520);
    send_flit(flit, cntl_word(3, 0, 1, 0, 3, 0, 3, 7), 3'd5, 1'b1);
    e.push_back(exp(1, 1, 3, 0, 0, 5, flit, 0));
    e.push_back(exp(1, 1, 3, 0, 1, 5, flit, 1));
    for (int f = 0; e.size() < total; f++) begin
      flit = pattern(530 + f);
      send_flit(flit, cntl_word(1, 0, 0, 0, 1, 0, 4 * S - 1, 0), 3'd3, 1'b1);
      for (int i = 0; i < int'(S); i++) begin
        e.push_back(exp(i == 0, i == int'(S) - 1, 3, 0, i == int'(S) - 1, 3, flit, i));
      end
    end
    idle(3);

    // The take chosen from this view ends inside the spilled group
    check(int'(q_count) == total, $sformatf("clear spill: %0d slots queued (saw %0d)", total, q_count));
    for (int i = 0; i < int'(VIEW_SLOTS); i++) check_slot(i, e[i], "clear spill before");
    check(q_grp_valid && int'(q_grp_len) == S, "clear spill: head group of one flit");
    check(q_grp_valid_all[PAYLOAD_SLOTS]
          && int'(q_grp_len_all[PAYLOAD_SLOTS]) == spill_last - int'(PAYLOAD_SLOTS) + 1,
          "clear spill: the group holding slot 14 continues past the take");

    // Take and clear in one clock, the upstream reset with the port and
    // requesting again in the first clock after
    set_req(1'b0, 1'b1);
    q_take           = TAKE_W'(PAYLOAD_SLOTS);
    quarantine_clear = 1'b1;
    @(negedge clk);
    q_take           = '0;
    quarantine_clear = 1'b0;
    credits          = 0;
    next             = PAYLOAD_SLOTS;
    check(state == CXS_STOP && !cxsactiveack && !quarantined, "clear spill: port reset by the clear");
    set_req(1'b1, 1'b0);
    kept = int'(q_count) == total - next;
    check(kept, $sformatf("clear spill: count down by exactly %0d (saw %0d)", PAYLOAD_SLOTS, q_count));
    for (int i = 0; i < int'(VIEW_SLOTS); i++) check_slot(i, e[next+i], "clear spill after");
    check(q_grp_valid && int'(q_grp_len) == spill_last - next + 1,
          $sformatf("clear spill: head group is the %0d slots left of the spilled group (valid %0b length %0d)",
                    spill_last - next + 1, q_grp_valid, q_grp_len));
    for (int k = 0; k <= int'(PAYLOAD_SLOTS); k++) begin
      group_end = next + k;
      while (!e[group_end].grp_end) group_end++;
      check(q_grp_valid_all[k] && int'(q_grp_len_all[k]) == group_end - next - k + 1,
            $sformatf("clear spill: group length for a take of %0d in flight", k));
    end

    // Nothing was open, so the clear pushes no closing slot
    idle(2);
    check(int'(q_count) == total - next, $sformatf("clear spill: no slot pushed after the clear (count %0d)", q_count));

    // The rest of the spilled group, then whole groups of up to 14 slots
    n = spill_last + 1 - next;
    while (kept && next < total) begin
      take(n);
      next += n;
      left = total - next;
      kept = int'(q_count) == left;
      check(kept, $sformatf("clear spill: %0d slots left in the drain (saw %0d)", left, q_count));
      for (int i = 0; i < left && i < int'(VIEW_SLOTS); i++) check_slot(i, e[next+i], "clear spill drain");
      n = 0;
      for (int j = next; j < total && j < next + int'(PAYLOAD_SLOTS); j++) begin
        if (e[j].grp_end) n = j - next + 1;
      end
    end
    check(next == total && q_count == '0 && !q_grp_valid, "clear spill: every slot drained once");
    wait_state(CXS_RUN, 50, "clear spill: activation after the clear");
  endtask

  // A flit arrives in DEACTIVATE, then the returns (A4)
  task automatic test_flit_in_deactivate();
    logic [DATA_W-1:0] fa = pattern(91);
    int unsigned       n = 0;
    int unsigned       grants_in_deact = 0;
    while (credits < 3 && n < 100) begin
      @(negedge clk);
      n++;
    end
    check(credits >= 3, "A4: credits held");
    set_req(1'b0, 1'b1);
    wait_state(CXS_DEACTIVATE, 20, "A4: DEACTIVATE");
    raw_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd5, 1'b1);
    idle(3);
    check(q_count == 1, "A4: flit in DEACTIVATE queued");
    check_slot(0, exp(1, 1, 3, 0, 1, 5, fa, 0), "A4");
    while (credits > 0) begin
      check(cxsactiveack, "A4: ACK held while credits are out");
      cxscrdrtn = 1'b1;
      @(negedge clk);
      if (cxscrdgnt) grants_in_deact++;
    end
    cxscrdrtn = 1'b0;
    wait_state(CXS_STOP, 10, "A4: STOP after the last return");
    check(grants_in_deact == 0 && !cxsactiveack, "A4: no grant in DEACTIVATE, ACK released");
    take(1);
  endtask

  // Parity checks off: no check bit causes an event
  task automatic test_no_check();
    logic [DATA_W-1:0] fa = pattern(95);
    activate("no check: activation");
    idle(4);
    data_chk_flip  = '1;
    valid_chk_flip = 1'b1;
    rtn_chk_flip   = 1'b1;
    send_flit(fa, cntl_word(1, 0, 0, 0, 1, 0, 3, 0), 3'd1, 1'b1);
    idle(4);
    valid_chk_flip = 1'b0;
    rtn_chk_flip   = 1'b0;
    check(parity_data_events == 0 && parity_ctrl_events == 0 && !quarantined,
          "no check: no parity event");
    check(q_count == 1, "no check: packet queued");
    check_slot(0, exp(1, 1, 3, 0, 1, 1, fa, 0), "no check");
    take(1);
    deactivate("no check: deactivation");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n            = 1'b0;
    cxsvalid         = 1'b0;
    cxsdata          = '0;
    cxscntl          = '0;
    cxsprcltype      = '0;
    cxslast          = 1'b0;
    cxscrdrtn        = 1'b0;
    data_chk_flip    = '0;
    valid_chk_flip   = 1'b0;
    rtn_chk_flip     = 1'b0;
    link_active      = 1'b1;
    quarantine_clear = 1'b0;
    q_take           = '0;
    set_req(1'b0, 1'b1);
    idle(5);
    rst_n = 1'b1;
    @(negedge clk);
    test_reset();
    idle(4);
    if (CHECK) begin
      test_skew();
      test_mismatch();
      test_decode();
      test_open_without_last();
      test_latency();
      test_placement();
      test_data_parity();
      test_group_limit();
      test_link_down();
      test_flit_link_down();
      test_fill();
      test_flit_in_deactivate();
      test_quarantine_open_packet();
      test_quarantine_open_group();
      test_quarantine_far_group();
      test_seal_on_violation();
      test_seal_in_store();
      test_beyond_credits();
      test_clear_mid_traffic();
      test_clear_spilled_take();
      test_grant_clock();
    end else begin
      test_no_check();
      test_decode();
      test_clear_spilled_take();
      test_grant_clock();
    end
    deactivate("final deactivation");
    check(max_credits <= int'(CXS_MAX_CREDIT), "never more than 15 credits outstanding");
    check(grants_outside_run == 0, "no grant outside RUN");
    check(bad_out_parity == 0, "output check bits");
    check(view_checks > 50 && view_errors == 0,
          $sformatf("queue view consistent in %0d clocks (%0d errors)", view_checks, view_errors));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cxs_ingress: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #(TIMEOUT * 10);
    $fatal(1, "tb_cxs_ingress: timeout");
  end

endmodule
