// =============================================================================
// snz_tb_port_tests.svh
// CXS port, parity, containment and reset tests
// =============================================================================

// Packets kept aside from the model
class snz_tb_port_sink extends snz_tb_sink;
  snz_tb_pkt got [$];

  virtual function void put(int unsigned die, int unsigned port, snz_tb_pkt pkt);
    got.push_back(pkt);
  endfunction
endclass

// Passes packets on, counting those of flits sent without a credit
class snz_tb_marker_sink extends snz_tb_sink;
  snz_tb_sink next;
  longint     marked;

  function new(snz_tb_sink next_sink);
    next = next_sink;
  endfunction

  virtual function void put(int unsigned die, int unsigned port, snz_tb_pkt pkt);
    if (pkt.data.size() >= 2 && pkt.data[1][7:4] == 4'hF) marked++;
    next.put(die, port, pkt);
  endfunction
endclass

class snz_tb_port_tests;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam bit [11:0] PORT_STATUS = 12'h018;
  localparam bit [11:0] PORT_CTRL   = 12'h020;
  localparam bit [11:0] QUANTUM     = 12'h024;
  localparam bit [11:0] IRQ_STATUS  = 12'h050;
  localparam bit [11:0] IRQ_ENABLE  = 12'h054;

  // Ingress counters of port p
  localparam int unsigned DROPPED        = 0;
  localparam int unsigned DATA_PARITY    = 1;
  localparam int unsigned CTRL_PARITY    = 2;
  localparam int unsigned PLACEMENT      = 3;
  localparam int unsigned GROUP_OVERFLOW = 4;

  // Egress counters of port p
  localparam int unsigned CLOSED         = 0;
  localparam int unsigned EGR_CTRL       = 1;

  static string die_name [2] = '{"A", "B"};

  static task read_counts(snz_tb_env env, int unsigned d, int unsigned p, output longint ing [5],
                          output longint egr [2]);
    bit [31:0] value;
    for (int k = 0; k < 5; k++) begin
      env.read_reg(d, 12'(12'h200 + 12'h020 * p + 4 * k), value);
      ing[k] = value;
    end
    for (int k = 0; k < 2; k++) begin
      env.read_reg(d, 12'(12'h300 + 12'h010 * p + 4 * k), value);
      egr[k] = value;
    end
  endtask

  // Counter changes against a base, checked one by one
  static task expect_counts(snz_tb_env env, int unsigned d, int unsigned p, longint ing_base [5],
                            longint egr_base [2], longint ing_delta [5], longint egr_delta [2], string label);
    string  names [7] = '{"ING_DROPPED", "ING_DATA_PARITY", "ING_CTRL_PARITY", "ING_PLACEMENT",
                          "ING_GROUP_OVERFLOW", "EGR_CLOSED", "EGR_CTRL_PARITY"};
    longint ing [5];
    longint egr [2];
    read_counts(env, d, p, ing, egr);
    for (int k = 0; k < 7; k++) begin
      longint seen;
      longint want;
      seen = k < 5 ? ing[k] - ing_base[k] : egr[k-5] - egr_base[k-5];
      want = k < 5 ? ing_delta[k] : egr_delta[k-5];
      snz_tb_log::check(seen == want, $sformatf("%s: die %s %s[%0d] rose by %0d, expected %0d", label,
                                                die_name[d], names[k], p, seen, want));
    end
  endtask

  static task port_status(snz_tb_env env, int unsigned d, int unsigned p, output int unsigned ing_state,
                          output int unsigned egr_state, output bit ing_quarantined, output bit egr_quarantined);
    bit [31:0] value;
    env.read_reg(d, PORT_STATUS, value);
    ing_state       = value[2*p+:2];
    egr_state       = value[8+2*p+:2];
    ing_quarantined = value[16+p];
    egr_quarantined = value[20+p];
  endtask

  // One interrupt source: its IRQ_STATUS bit, o_irq with only that enable,
  // and the W1C clear
  static task expect_irq(snz_tb_env env, int unsigned d, int unsigned bit_index, string label);
    bit [31:0] value;
    bit [31:0] mask;
    int unsigned low;
    mask = 32'h1 << bit_index;
    env.read_reg(d, IRQ_STATUS, value);
    snz_tb_log::check((value & mask) != 0,
                      $sformatf("%s: die %s IRQ_STATUS %08x, bit %0d not set", label, die_name[d], value, bit_index));
    env.write_reg(d, IRQ_ENABLE, mask);
    env.clocks(4);
    snz_tb_log::check(env.dif[d].irq === 1'b1,
                      $sformatf("%s: die %s o_irq low with IRQ_STATUS bit %0d set and enabled", label, die_name[d],
                                bit_index));
    env.write_reg(d, IRQ_STATUS, mask);
    env.clocks(4);
    low = 0;
    repeat (16) begin
      env.clocks(1);
      if (env.dif[d].irq === 1'b0) low++;
    end
    env.read_reg(d, IRQ_STATUS, value);
    snz_tb_log::check((value & mask) == 0 && low == 16,
                      $sformatf("%s: die %s IRQ_STATUS %08x and o_irq low in %0d of 16 clocks after the W1C of bit %0d",
                                label, die_name[d], value, low, bit_index));
    env.write_reg(d, IRQ_ENABLE, 32'h0);
  endtask

  static task expect_no_irq(snz_tb_env env, int unsigned d, int unsigned bit_index, string label);
    bit [31:0] value;
    env.read_reg(d, IRQ_STATUS, value);
    snz_tb_log::check(value[bit_index] == 1'b0,
                      $sformatf("%s: die %s IRQ_STATUS %08x, bit %0d set", label, die_name[d], value, bit_index));
  endtask

  // ---------------------------------------------------------------------------
  // Stream control
  // ---------------------------------------------------------------------------
  // Stream of ingress p on die d stops taking new packets and is delivered
  static task quiet_stream(snz_tb_env env, int unsigned d, int unsigned p, longint timeout, string label);
    longint start_cycle;
    env.drv[d][p].pkt_limit = env.drv[d][p].generated;
    start_cycle = snz_tb_cycle;
    while ((env.drv[d][p].has_work() || env.model.pending_stream(d, p) != 0)
           && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(16);
      env.model.last_progress = snz_tb_cycle;
    end
    snz_tb_log::check(!env.drv[d][p].has_work() && env.model.pending_stream(d, p) == 0,
                      $sformatf("%s: %s not delivered within %0d clocks", label, env.model.stream_name(d, p), timeout));
    env.clocks(64);
  endtask

  static task wait_egress_state(snz_tb_env env, int unsigned d, int unsigned p, bit run, longint timeout,
                                string label);
    longint start_cycle;
    bit     ok;
    start_cycle = snz_tb_cycle;
    ok          = 1'b0;
    while (!ok && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(1);
      if (run) ok = env.egr_vif[d][p].activereq && env.rsp[d][p].ack;
      else ok = !env.egr_vif[d][p].activereq && !env.rsp[d][p].ack && env.rsp[d][p].outstanding == 0;
    end
    snz_tb_log::check(ok, $sformatf("%s: die %s egress %0d not in %s within %0d clocks", label, die_name[d], p,
                                    run ? "RUN" : "STOP with every credit back", timeout));
  endtask

  static task wait_ingress_stop(snz_tb_env env, int unsigned d, int unsigned p, longint timeout, string label);
    longint start_cycle;
    start_cycle = snz_tb_cycle;
    while ((env.ing_vif[d][p].activeack || env.drv[d][p].credits != 0) && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(1);
    end
    snz_tb_log::check(!env.ing_vif[d][p].activeack && env.drv[d][p].credits == 0,
                      $sformatf("%s: die %s ingress %0d not in STOP within %0d clocks (%0d credits out)", label,
                                die_name[d], p, timeout, env.drv[d][p].credits));
  endtask

  // ---------------------------------------------------------------------------
  // Data-side parity: every check bit of CXSDATA, CXSCNTL, CXSPRCLTYPE and
  // CXSLAST inverted on one flit, on both dies, spread over the ports
  // ---------------------------------------------------------------------------
  static task parity_data(snz_tb_env env);
    int unsigned cntl_chk;
    int unsigned total;
    longint      expected [2][4];
    longint      ing_base [2][4][5];
    longint      egr_base [2][4][2];
    bit [31:0]   value;

    env.bring_up();
    cntl_chk = (env.cfg.cntl_w + 7) / 8;
    total    = env.cfg.cxs_bytes + cntl_chk + 2;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        expected[d][p]               = 0;
        env.imon[d][p].parity_action = 1'b1;
        read_counts(env, d, p, ing_base[d][p], egr_base[d][p]);
      end
    end
    env.traffic(4, 512, 3, 20, 6);
    env.add_packets(64'd1_000_000_000);
    env.clocks(500);

    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < int'(total); k++) begin
        int unsigned      p;
        longint           done0;
        longint           start_cycle;
        snz_tb_cxs_driver drv;
        p     = k % env.cfg.ports;
        drv   = env.drv[d][p];
        done0 = drv.flips_done;
        if (k < int'(env.cfg.cxs_bytes)) drv.flip_datachk[k] = 1'b1;
        else if (k < int'(env.cfg.cxs_bytes + cntl_chk)) drv.flip_cntlchk[k-env.cfg.cxs_bytes] = 1'b1;
        else if (k == int'(env.cfg.cxs_bytes + cntl_chk)) drv.flip_prcltypechk = 1'b1;
        else drv.flip_lastchk = 1'b1;
        start_cycle = snz_tb_cycle;
        while (drv.flips_done == done0 && snz_tb_cycle - start_cycle < 5000) env.clocks(1);
        snz_tb_log::check(drv.flips_done != done0,
                          $sformatf("parity_data: die %s ingress %0d sent no flit for check bit %0d", die_name[d], p, k));
        if (drv.flips_done != done0) expected[d][p]++;
        env.clocks(env.rng.range(1, 24));
      end
    end

    // Check bits inverted in clocks without CXSVALID are not errors
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        longint done0;
        longint start_cycle;
        done0 = env.drv[d][p].flips_done;
        env.drv[d][p].flip_idle       = 1'b1;
        env.drv[d][p].flip_datachk[p] = 1'b1;
        env.drv[d][p].flip_lastchk    = 1'b1;
        start_cycle = snz_tb_cycle;
        while (env.drv[d][p].flips_done == done0 && snz_tb_cycle - start_cycle < 5000) env.clocks(1);
        snz_tb_log::check(env.drv[d][p].flips_done != done0,
                          $sformatf("parity_data: die %s ingress %0d had no clock without CXSVALID", die_name[d], p));
        env.drv[d][p].flip_idle = 1'b0;
      end
    end

    env.stop_traffic();
    env.drain(400000);
    for (int d = 0; d < 2; d++) begin
      int unsigned ing_state;
      int unsigned egr_state;
      bit          ing_q;
      bit          egr_q;
      for (int p = 0; p < env.cfg.ports; p++) begin
        longint ing_delta [5];
        longint egr_delta [2];
        ing_delta = '{0, expected[d][p], 0, 0, 0};
        egr_delta = '{0, 0};
        $display("MEASURE parity_data die %s ingress %0d: %0d flit(s) with a data-side check bit inverted",
                 die_name[d], p, expected[d][p]);
        snz_tb_log::check(env.imon[d][p].data_parity_flits == expected[d][p],
                          $sformatf("parity_data: die %s ingress %0d monitor saw %0d bad flits, %0d injected",
                                    die_name[d], p, env.imon[d][p].data_parity_flits, expected[d][p]));
        expect_counts(env, d, p, ing_base[d][p], egr_base[d][p], ing_delta, egr_delta, "parity_data");
        port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
        snz_tb_log::check(!ing_q && !egr_q, $sformatf("parity_data: die %s port %0d quarantined", die_name[d], p));
        expect_no_irq(env, d, 8 + p, "parity_data");
        expect_irq(env, d, 12 + p, "parity_data");
      end
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Control-side parity at the ingress: CXSVALID, CXSCRDRTN and a held
  // CXSACTIVEREQ mismatch, each on an idle port with the others in traffic
  // ---------------------------------------------------------------------------
  static task ing_quarantine(snz_tb_env env, int unsigned d, int unsigned p, int unsigned kind, string label);
    snz_tb_cxs_driver drv;
    snz_tb_port_sink  held;
    longint           ing_base [5];
    longint           egr_base [2];
    longint           ing_delta [5];
    longint           egr_delta [2];
    longint           far_packets;
    longint           start_cycle;
    longint           grants;
    int unsigned      saved_len [2];
    int unsigned      ing_state;
    int unsigned      egr_state;
    bit               ing_q;
    bit               egr_q;

    drv  = env.drv[d][p];
    held = new();
    snz_tb_log::info($sformatf("%s: die %s ingress %0d", label, die_name[d], p));

    // Port in RUN and idle, so the upstream holds the credits granted
    drv.pkt_limit = drv.generated + 2;
    start_cycle   = snz_tb_cycle;
    while (!(env.ing_vif[d][p].activeack && drv.generated >= drv.pkt_limit) && snz_tb_cycle - start_cycle < 20000) begin
      env.clocks(1);
    end
    quiet_stream(env, d, p, 200000, label);
    quiet_stream(env, 1 - d, p, 200000, label);
    env.clocks(200);
    read_counts(env, d, p, ing_base, egr_base);
    expect_no_irq(env, d, 8 + p, {label, " before the error"});
    far_packets = env.emon[1-d][p].packets;

    // One bad check bit
    snz_tb_log::check(env.ing_vif[d][p].activeack === 1'b1 && drv.credits != 0,
                      $sformatf("%s: die %s ingress %0d not in RUN with credits before the error", label, die_name[d], p));
    snz_tb_log::info($sformatf("%s: upstream holds %0d credit(s), CXSACTIVEREQ %0d, CXSACTIVEACK %0d, CXSDEACTHINT %0d",
                               label, drv.credits, env.ing_vif[d][p].activereq, env.ing_vif[d][p].activeack,
                               env.ing_vif[d][p].deacthint));
    env.imon[d][p].parity_action = 1'b1;
    drv.ignore_hint = 1'b1;
    case (kind)
      0: drv.flip_validchk = 1'b1;
      1: drv.flip_crdrtnchk = 1'b1;
      default: drv.flip_activereqchk = 1'b1;
    endcase
    start_cycle = snz_tb_cycle;
    while (!env.ing_vif[d][p].deacthint && snz_tb_cycle - start_cycle < 64) env.clocks(1);
    snz_tb_log::check(env.ing_vif[d][p].deacthint === 1'b1,
                      $sformatf("%s: die %s ingress %0d no CXSDEACTHINT within 64 clocks of the error", label,
                                die_name[d], p));
    env.clocks(2);

    // Flits sent into quarantine with the credits held are dropped whole.
    // One-slot packets, so none is left open when the credits run out.
    saved_len[0]       = drv.len_min;
    saved_len[1]       = drv.len_max;
    drv.len_min        = 16;
    drv.len_max        = 16;
    env.imon[d][p].sink = held;
    drv.pkt_limit      = drv.generated + 200;
    grants             = 0;
    repeat (800) begin
      env.clocks(1);
      if (env.ing_vif[d][p].crdgnt) grants++;
    end
    snz_tb_log::check(grants == 0, $sformatf("%s: die %s ingress %0d granted %0d credit(s) in quarantine", label,
                                             die_name[d], p, grants));
    snz_tb_log::check(held.got.size() != 0 && drv.credits == 0,
                      $sformatf("%s: die %s ingress %0d: %0d packet(s) sent in quarantine, %0d credits left", label,
                                die_name[d], p, held.got.size(), drv.credits));
    snz_tb_log::check(env.emon[1-d][p].packets == far_packets,
                      $sformatf("%s: %0d packet(s) of a quarantined ingress reached the far egress", label,
                                env.emon[1-d][p].packets - far_packets));

    // Upstream leaves RUN, the port reaches STOP and stays quarantined
    drv.flip_activereqchk = 1'b0;
    drv.ignore_hint       = 1'b0;
    wait_ingress_stop(env, d, p, 2000, label);
    env.clocks(50);
    port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
    snz_tb_log::check(ing_state == 0 && ing_q && !egr_q,
                      $sformatf("%s: die %s port %0d PORT_STATUS ingress state %0d quarantined %0d, egress quarantined %0d",
                                label, die_name[d], p, ing_state, ing_q, egr_q));
    snz_tb_log::check(env.ing_vif[d][p].deacthint === 1'b1,
                      $sformatf("%s: die %s ingress %0d CXSDEACTHINT fell before the clear", label, die_name[d], p));
    ing_delta = '{held.got.size(), 0, 1, 0, 0};
    egr_delta = '{0, 0};
    expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, label);
    expect_irq(env, d, 8 + p, label);

    // The clear resets the egress of the port too, so it is taken to STOP
    env.write_reg(d, PORT_CTRL, 32'h1 << p);
    wait_egress_state(env, d, p, 1'b0, 5000, label);
    env.imon[d][p].sink          = env.model;
    env.imon[d][p].parity_action = 1'b0;
    drv.dropped                 += held.got.size();

    // Packets dropped as the specification requires make this a loss event,
    // so the delivered count is checked by the model alone
    env.model.loss_events++;
    env.write_reg(d, PORT_CTRL, (32'h1 << p) | (32'h10 << p));
    start_cycle = snz_tb_cycle;
    while (env.ing_vif[d][p].deacthint && snz_tb_cycle - start_cycle < 200) env.clocks(1);
    snz_tb_log::check(!env.ing_vif[d][p].deacthint,
                      $sformatf("%s: die %s ingress %0d CXSDEACTHINT still high after the clear", label, die_name[d], p));
    port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
    snz_tb_log::check(!ing_q, $sformatf("%s: die %s ingress %0d quarantined after the clear", label, die_name[d], p));
    env.write_reg(d, PORT_CTRL, 32'h0);
    wait_egress_state(env, d, p, 1'b1, 5000, {label, " after the clear"});

    // Traffic again both ways
    drv.len_min = saved_len[0];
    drv.len_max = saved_len[1];
    drv.pkt_limit = drv.generated + 30;
    env.drv[1-d][p].pkt_limit = env.drv[1-d][p].generated + 30;
    env.model.last_progress = snz_tb_cycle;
  endtask

  static task parity_ing_ctrl(snz_tb_env env);
    env.bring_up();
    env.traffic(16, 256, 2, 20, 8);
    env.add_packets(64'd1_000_000_000);
    for (int k = 0; k < 3; k++) begin
      string label;
      label = k == 0 ? "parity_ing_ctrl CXSVALIDCHK" : k == 1 ? "parity_ing_ctrl CXSCRDRTNCHK"
                                                               : "parity_ing_ctrl CXSACTIVEREQCHK held";
      ing_quarantine(env, k % 2, k % env.cfg.ports, k, label);
    end
    env.clocks(3000);
    env.stop_traffic();
    env.drain(400000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Control-side parity at the egress: CXSCRDGNT, CXSACTIVEACK, CXSDEACTHINT
  // ---------------------------------------------------------------------------
  static task egr_quarantine(snz_tb_env env, int unsigned d, int unsigned p, int unsigned kind, string label);
    snz_tb_cxs_responder rsp;
    longint              ing_base [5];
    longint              egr_base [2];
    longint              ing_delta [5];
    longint              egr_delta [2];
    longint              flits0;
    bit                  req_seen;
    int unsigned         ing_state;
    int unsigned         egr_state;
    bit                  ing_q;
    bit                  egr_q;

    rsp = env.rsp[d][p];
    snz_tb_log::info($sformatf("%s: die %s egress %0d", label, die_name[d], p));
    quiet_stream(env, 1 - d, p, 200000, label);
    quiet_stream(env, d, p, 200000, label);
    env.clocks(200);
    read_counts(env, d, p, ing_base, egr_base);
    expect_no_irq(env, d, 24 + p, {label, " before the error"});

    case (kind)
      0: rsp.flip_crdgntchk = 1'b1;
      1: rsp.flip_activeackchk = 1'b1;
      default: rsp.flip_deacthintchk = 1'b1;
    endcase
    wait_egress_state(env, d, p, 1'b0, 3000, {label, ", egress left RUN"});
    port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
    snz_tb_log::check(egr_state == 0 && egr_q && !ing_q,
                      $sformatf("%s: die %s port %0d PORT_STATUS egress state %0d quarantined %0d, ingress quarantined %0d",
                                label, die_name[d], p, egr_state, egr_q, ing_q));

    // The stream is held while the port is quarantined
    flits0   = env.emon[d][p].flits;
    env.drv[1-d][p].pkt_limit = env.drv[1-d][p].generated + 20;
    req_seen = 1'b0;
    repeat (3000) begin
      env.clocks(1);
      env.model.last_progress = snz_tb_cycle;
      if (env.egr_vif[d][p].activereq) req_seen = 1'b1;
    end
    snz_tb_log::check(!req_seen && env.emon[d][p].flits == flits0,
                      $sformatf("%s: die %s egress %0d requested or sent %0d flit(s) in quarantine", label,
                                die_name[d], p, env.emon[d][p].flits - flits0));
    ing_delta = '{0, 0, 0, 0, 0};
    egr_delta = '{0, 1};
    expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, label);
    expect_irq(env, d, 24 + p, label);

    // The clear resets the ingress of the port too, so it is taken to STOP
    env.drv[d][p].hold_stop = 1'b1;
    wait_ingress_stop(env, d, p, 3000, label);
    env.write_reg(d, PORT_CTRL, 32'h10 << p);
    wait_egress_state(env, d, p, 1'b1, 2000, {label, " after the clear"});
    port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
    snz_tb_log::check(!egr_q, $sformatf("%s: die %s egress %0d quarantined after the clear", label, die_name[d], p));
    env.drv[d][p].hold_stop = 1'b0;
    env.drv[d][p].pkt_limit = env.drv[d][p].generated + 30;
    env.model.last_progress = snz_tb_cycle;
  endtask

  // The same error in mid-traffic: the packet left open on the pins and
  // every packet that starts in a discarded flit are lost and counted in
  // EGR_CLOSED, and the stream resumes at a packet start after the clear
  static task egr_quarantine_busy(snz_tb_env env, int unsigned d, int unsigned p, string label);
    snz_tb_cxs_responder rsp;
    longint              ing_base [5];
    longint              egr_base [2];
    longint              ing [5];
    longint              egr [2];
    longint              lost0;
    longint              lost;
    longint              start_cycle;

    rsp = env.rsp[d][p];
    snz_tb_log::info($sformatf("%s: die %s egress %0d", label, die_name[d], p));
    read_counts(env, d, p, ing_base, egr_base);
    env.drv[1-d][p].len_min = 4 * env.cfg.cxs_bytes;
    env.drv[1-d][p].len_max = 512;
    env.drv[1-d][p].gap_pct = 0;
    env.drv[1-d][p].pkt_limit = env.drv[1-d][p].generated + 64'd1_000_000;
    start_cycle = snz_tb_cycle;
    while (!(env.emon[d][p].cur != null && env.egr_vif[d][p].valid) && snz_tb_cycle - start_cycle < 20000) env.clocks(1);
    snz_tb_log::check(env.emon[d][p].cur != null, $sformatf("%s: no packet open at the egress", label));

    // Every packet of the stream not yet delivered may be lost
    lost0 = env.model.lost_total(1 - d, p);
    foreach (env.model.egress_q[1-d][p][i]) env.model.egress_q[1-d][p][i].at_risk = 1'b1;
    env.model.loss_events++;
    rsp.flip_crdgntchk = 1'b1;
    wait_egress_state(env, d, p, 1'b0, 3000, {label, ", egress left RUN"});

    // Upstream of the port to STOP, the attached receiver reset with the
    // clear. The clear also ends a packet or group that the upstream left
    // open, which write_reg passes to the model.
    env.drv[d][p].hold_stop = 1'b1;
    env.drv[1-d][p].pkt_limit = env.drv[1-d][p].generated;
    wait_ingress_stop(env, d, p, 3000, label);
    env.emon[d][p].cur = null;
    rsp.group_open     = 1'b0;
    env.write_reg(d, PORT_CTRL, 32'h10 << p);
    wait_egress_state(env, d, p, 1'b1, 2000, {label, " after the clear"});
    env.drv[d][p].hold_stop = 1'b0;
    env.drv[1-d][p].len_min = 16;
    env.drv[1-d][p].len_max = 256;
    env.drv[1-d][p].pkt_limit = env.drv[1-d][p].generated + 30;
    quiet_stream(env, 1 - d, p, 200000, label);
    env.clocks(200);
    read_counts(env, d, p, ing, egr);
    lost = env.model.lost_total(1 - d, p) - lost0;
    $display("MEASURE %s die %s egress %0d: %0d packet(s) lost, EGR_CLOSED rose by %0d, EGR_CTRL_PARITY by %0d",
             label, die_name[d], p, lost, egr[CLOSED] - egr_base[CLOSED], egr[EGR_CTRL] - egr_base[EGR_CTRL]);
    snz_tb_log::check(lost >= 1 && egr[CLOSED] - egr_base[CLOSED] == lost && egr[EGR_CTRL] - egr_base[EGR_CTRL] == 1,
                      $sformatf("%s: die %s egress %0d lost %0d packet(s), EGR_CLOSED rose by %0d and EGR_CTRL_PARITY by %0d, expected the loss and 1",
                                label, die_name[d], p, lost, egr[CLOSED] - egr_base[CLOSED],
                                egr[EGR_CTRL] - egr_base[EGR_CTRL]));
    expect_irq(env, d, 24 + p, label);
    env.drv[d][p].pkt_limit = env.drv[d][p].generated + 30;
  endtask

  static task parity_egr_ctrl(snz_tb_env env);
    env.bring_up();
    env.traffic(16, 256, 2, 20, 8);
    env.add_packets(64'd1_000_000_000);
    for (int k = 0; k < 3; k++) begin
      string label;
      label = k == 0 ? "parity_egr_ctrl CXSCRDGNTCHK" : k == 1 ? "parity_egr_ctrl CXSACTIVEACKCHK"
                                                                : "parity_egr_ctrl CXSDEACTHINTCHK";
      egr_quarantine(env, k % 2, k % env.cfg.ports, k, label);
    end
    egr_quarantine_busy(env, 1, env.cfg.ports - 1, "parity_egr_ctrl CXSCRDGNTCHK in traffic");
    env.clocks(3000);
    env.stop_traffic();
    env.drain(400000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Quarantine entry and quarantine clear with a packet or a group open
  // ---------------------------------------------------------------------------
  // The upstream either sends the first CXS flit of a packet of three and
  // holds the rest, or sends one whole packet without CXSLAST. A parity
  // error on CXSVALIDCHK or CXSCRDRTNCHK in a clock without a flit then
  // quarantines the port, or the upstream leaves RUN and the port is
  // cleared. An open packet reaches the far egress as its first flit and one
  // end-error slot with CXSLAST, and the model leaves the undefined bytes of
  // that slot out of the comparison. An open group gets its group end on the
  // whole packet.
  static task ing_close_open(snz_tb_env env, int unsigned d, int unsigned p, int unsigned kind, bit open_packet,
                             string label);
    snz_tb_cxs_driver drv;
    longint           ing_base [5];
    longint           egr_base [2];
    longint           ing_delta [5];
    longint           egr_delta [2];
    longint           closed0;
    longint           sealed0;
    longint           predicted0;
    longint           start_cycle;
    int unsigned      saved [3];
    int unsigned      ing_state;
    int unsigned      egr_state;
    bit               ing_q;
    bit               egr_q;
    bit               ready;

    drv = env.drv[d][p];
    snz_tb_log::info($sformatf("%s: die %s ingress %0d", label, die_name[d], p));
    quiet_stream(env, d, p, 200000, label);
    quiet_stream(env, 1 - d, p, 200000, label);
    env.clocks(200);
    read_counts(env, d, p, ing_base, egr_base);
    expect_no_irq(env, d, 8 + p, {label, " before the error"});
    closed0    = env.model.closed_by_port[d][p];
    sealed0    = env.model.sealed[d][p];
    predicted0 = env.model.predicted[d][p];

    // A packet of three CXS flits held after its first, or a packet of two
    // with no group end
    saved[0]    = drv.len_min;
    saved[1]    = drv.len_max;
    saved[2]    = drv.gap_pct;
    drv.gap_pct = 0;
    if (open_packet) begin
      drv.len_min   = 3 * env.cfg.cxs_bytes;
      drv.len_max   = 3 * env.cfg.cxs_bytes;
      drv.hold_mid  = 1'b1;
      drv.pkt_limit = drv.generated + 1;
    end else begin
      drv.pkt_limit = drv.generated;
      void'(drv.add_packet(2 * env.cfg.cxs_bytes));
    end
    start_cycle = snz_tb_cycle;
    ready       = 1'b0;
    while (!ready && snz_tb_cycle - start_cycle < 20000) begin
      env.clocks(1);
      if (open_packet) ready = drv.cur != null && env.imon[d][p].cur != null;
      else ready = env.model.predicted[d][p] == predicted0 + 1;
    end
    env.clocks(20);
    snz_tb_log::check(ready && env.ing_vif[d][p].activeack === 1'b1,
                      $sformatf("%s: die %s ingress %0d has no %s open in RUN", label, die_name[d], p,
                                open_packet ? string'("packet") : string'("group")));
    if (!open_packet) begin
      snz_tb_log::check(env.model.group_count[d][p] == 2 * env.cfg.cxs_slots,
                        $sformatf("%s: %s group of %0d slots open, expected %0d", label,
                                  env.model.stream_name(d, p), env.model.group_count[d][p],
                                  2 * env.cfg.cxs_slots));
    end

    if (kind < 2) begin
      // Quarantine entry
      env.imon[d][p].parity_action = 1'b1;
      if (kind == 0) drv.flip_validchk = 1'b1;
      else drv.flip_crdrtnchk = 1'b1;
      env.ingress_close(d, p, label);
      start_cycle = snz_tb_cycle;
      while (!env.ing_vif[d][p].deacthint && snz_tb_cycle - start_cycle < 64) env.clocks(1);
      snz_tb_log::check(env.ing_vif[d][p].deacthint === 1'b1,
                        $sformatf("%s: die %s ingress %0d no CXSDEACTHINT within 64 clocks of the error", label,
                                  die_name[d], p));
      wait_ingress_stop(env, d, p, 2000, label);
      env.clocks(50);
      port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
      snz_tb_log::check(ing_state == 0 && ing_q && !egr_q,
                        $sformatf("%s: die %s port %0d PORT_STATUS ingress state %0d quarantined %0d, egress quarantined %0d",
                                  label, die_name[d], p, ing_state, ing_q, egr_q));
      ing_delta = '{0, 0, 1, 0, 0};
      egr_delta = '{0, 0};
      expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, label);
      expect_irq(env, d, 8 + p, label);
    end else begin
      // Upstream to STOP, the packet or group still open
      drv.hold_stop = 1'b1;
      wait_ingress_stop(env, d, p, 2000, label);
      env.clocks(50);
    end

    // Egress of the port to STOP, then the clear, which resets the upstream
    // and drops the rest of its packet
    env.write_reg(d, PORT_CTRL, 32'h1 << p);
    wait_egress_state(env, d, p, 1'b0, 5000, label);
    env.write_reg(d, PORT_CTRL, (32'h1 << p) | (32'h10 << p));
    start_cycle = snz_tb_cycle;
    while (env.ing_vif[d][p].deacthint && snz_tb_cycle - start_cycle < 200) env.clocks(1);
    port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
    snz_tb_log::check(!ing_q && !egr_q && !env.ing_vif[d][p].deacthint,
                      $sformatf("%s: die %s port %0d quarantined %0d and %0d, CXSDEACTHINT %0d after the clear", label,
                                die_name[d], p, ing_q, egr_q, env.ing_vif[d][p].deacthint));
    snz_tb_log::check(env.model.closed_by_port[d][p] - closed0 == longint'(open_packet)
                      && env.model.sealed[d][p] - sealed0 == longint'(!open_packet),
                      $sformatf("%s: %0d packet(s) closed and %0d group(s) sealed at die %s ingress %0d, expected %0d and %0d",
                                label, env.model.closed_by_port[d][p] - closed0, env.model.sealed[d][p] - sealed0,
                                die_name[d], p, open_packet, !open_packet));
    env.write_reg(d, PORT_CTRL, 32'h0);
    wait_egress_state(env, d, p, 1'b1, 5000, {label, " after the clear"});
    if (kind == 2) begin
      ing_delta = '{0, 0, 0, 0, 0};
      egr_delta = '{0, 0};
      expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, label);
      expect_no_irq(env, d, 8 + p, label);
    end

    // Traffic again both ways, the closed packet or group delivered first
    env.imon[d][p].parity_action = 1'b0;
    drv.hold_stop = 1'b0;
    drv.hold_mid  = 1'b0;
    drv.len_min   = saved[0];
    drv.len_max   = saved[1];
    drv.gap_pct   = saved[2];
    drv.pkt_limit = drv.generated + 30;
    env.drv[1-d][p].pkt_limit = env.drv[1-d][p].generated + 30;
    start_cycle = snz_tb_cycle;
    while (drv.generated < drv.pkt_limit && snz_tb_cycle - start_cycle < 20000) env.clocks(16);
    snz_tb_log::check(drv.generated == drv.pkt_limit,
                      $sformatf("%s: die %s ingress %0d took %0d of 30 packets after the clear", label, die_name[d], p,
                                30 - (drv.pkt_limit - drv.generated)));
    env.model.last_progress = snz_tb_cycle;
  endtask

  // Entry by CXSVALIDCHK and by CXSCRDRTNCHK, then a clear, each with a
  // packet and with a group open
  static task quarantine_open(snz_tb_env env);
    env.bring_up();
    env.traffic(16, 256, 2, 20, 8);
    env.add_packets(64'd1_000_000_000);
    for (int k = 0; k < 6; k++) begin
      string       kinds [3] = '{"CXSVALIDCHK", "CXSCRDRTNCHK", "clear"};
      int unsigned kind;
      bit          open_packet;
      string       label;
      kind        = k % 3;
      open_packet = k < 3;
      label = $sformatf("quarantine_open %s, %s open", kinds[kind],
                        open_packet ? string'("packet") : string'("group"));
      ing_close_open(env, k % 2, (k + 1) % env.cfg.ports, kind, open_packet, label);
    end
    env.clocks(3000);
    env.stop_traffic();
    env.drain(400000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // CXSACTIVEREQ and its check bit a clock apart, in both orders
  // ---------------------------------------------------------------------------
  static task req_skew(snz_tb_env env);
    longint ing_base [2][4][5];
    longint egr_base [2][4][2];
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) read_counts(env, d, p, ing_base[d][p], egr_base[d][p]);
    end
    env.traffic(4, 256, 2, 40, 200);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.drv[d][p].idle_deact = env.rng.range(8, 48);
        env.drv[d][p].skew_pct   = 100;
      end
    end
    env.add_packets(150);
    env.drain(400000);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        longint ing_delta [5];
        longint egr_delta [2];
        int unsigned ing_state;
        int unsigned egr_state;
        bit          ing_q;
        bit          egr_q;
        $display("MEASURE req_skew die %s ingress %0d: %0d activation(s), %0d edge(s) with CXSACTIVEREQ first, %0d with the check bit first",
                 die_name[d], p, env.drv[d][p].activations, env.drv[d][p].skews[0], env.drv[d][p].skews[1]);
        snz_tb_log::check(env.drv[d][p].skews[0] != 0 && env.drv[d][p].skews[1] != 0,
                          $sformatf("req_skew: die %s ingress %0d did not see both skew orders", die_name[d], p));
        ing_delta = '{0, 0, 0, 0, 0};
        egr_delta = '{0, 0};
        expect_counts(env, d, p, ing_base[d][p], egr_base[d][p], ing_delta, egr_delta, "req_skew");
        port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
        snz_tb_log::check(!ing_q && !egr_q, $sformatf("req_skew: die %s port %0d quarantined", die_name[d], p));
      end
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Credits granted to the egress in ACTIVATE, ahead of CXSACTIVEACK
  // ---------------------------------------------------------------------------
  static task credit_activate(snz_tb_env env);
    int unsigned early [2][4];
    longint      flits0 [2][4];
    longint      given0 [2][4];
    env.bring_up();
    env.traffic(env.cfg.cxs_bytes, env.cfg.cxs_bytes, 1, 0, 0);

    // Every egress to STOP on the register request
    for (int d = 0; d < 2; d++) env.write_reg(d, PORT_CTRL, 32'((1 << env.cfg.ports) - 1));
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) wait_egress_state(env, d, p, 1'b0, 5000, "credit_activate");
    end

    // One CXS flit per packet, so each credit moves one packet
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        early[d][p]             = env.rng.range(1, 15);
        env.rsp[d][p].early_grants = early[d][p];
        env.rsp[d][p].grant_pct    = 0;
        flits0[d][p]            = env.emon[d][p].flits;
        given0[d][p]            = env.rsp[d][p].early_given;
      end
    end
    env.add_packets(24);
    for (int i = 0; i < 3000; i += 16) begin
      env.clocks(16);
      env.model.last_progress = snz_tb_cycle;
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(env.emon[d][p].flits == flits0[d][p] && !env.egr_vif[d][p].activereq,
                          $sformatf("credit_activate: die %s egress %0d left STOP with egr_deact_req set", die_name[d], p));
      end
    end
    for (int d = 0; d < 2; d++) env.write_reg(d, PORT_CTRL, 32'h0);
    for (int i = 0; i < 3000; i += 16) begin
      env.clocks(16);
      env.model.last_progress = snz_tb_cycle;
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        longint sent;
        sent = env.emon[d][p].flits - flits0[d][p];
        $display("MEASURE credit_activate die %s egress %0d: %0d credit(s) granted in ACTIVATE, %0d flit(s) sent on them",
                 die_name[d], p, env.rsp[d][p].early_given - given0[d][p], sent);
        snz_tb_log::check(env.rsp[d][p].early_given - given0[d][p] == early[d][p] && sent == early[d][p],
                          $sformatf("credit_activate: die %s egress %0d sent %0d flit(s) on %0d credit(s) granted in ACTIVATE",
                                    die_name[d], p, sent, early[d][p]));
        env.rsp[d][p].early_grants = 0;
        env.rsp[d][p].grant_pct    = 100;
      end
    end
    env.drain(200000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Upstream leaves RUN inside packets and sends on in DEACTIVATE, returning
  // its credits slowly
  // ---------------------------------------------------------------------------
  static task deact_inflight(snz_tb_env env);
    longint ing_base [2][4][5];
    longint egr_base [2][4][2];
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) read_counts(env, d, p, ing_base[d][p], egr_base[d][p]);
    end
    env.traffic(64, 512, 2, 10, 8);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.drv[d][p].deact_mid_pct = 25;
        env.drv[d][p].deact_send    = 1'b1;
        env.drv[d][p].return_pct    = 15;
      end
    end
    env.add_packets(200);
    env.drain(400000);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        longint ing_delta [5];
        longint egr_delta [2];
        $display("MEASURE deact_inflight die %s ingress %0d: %0d activation(s), %0d flit(s) sent in DEACTIVATE",
                 die_name[d], p, env.drv[d][p].activations, env.drv[d][p].deact_flits);
        snz_tb_log::check(env.drv[d][p].deact_flits != 0,
                          $sformatf("deact_inflight: die %s ingress %0d sent no flit in DEACTIVATE", die_name[d], p));
        ing_delta = '{0, 0, 0, 0, 0};
        egr_delta = '{0, 0};
        expect_counts(env, d, p, ing_base[d][p], egr_base[d][p], ing_delta, egr_delta, "deact_inflight");
      end
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Egress deactivation by register request and by CXSDEACTHINT, grants
  // racing into DEACTIVATE
  // ---------------------------------------------------------------------------
  static bit     hold_set [2];
  static longint falls;
  static longint open_falls;
  static longint race_grants;
  static longint stop_late;
  static longint req_in_hold;

  // Every fall of CXSACTIVEREQ finds the group finished, STOP follows with
  // every credit back, and no request is made while a hold is set and the
  // port has reached STOP under it
  static task egress_watch(snz_tb_env env);
    bit     req_prev [2][4];
    bit     stopped [2][4];
    longint fall_time [2][4];
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < 4; p++) begin
        req_prev[d][p]  = 1'b0;
        stopped[d][p]   = 1'b0;
        fall_time[d][p] = -1;
      end
    end
    forever begin
      env.clocks(1);
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) begin
          bit req;
          req = env.egr_vif[d][p].activereq;
          if (req_prev[d][p] && !req) begin
            falls++;
            fall_time[d][p] = snz_tb_cycle;
            if (env.rsp[d][p].group_open) begin
              open_falls++;
              snz_tb_log::fail($sformatf("egr_deact: die %s egress %0d left RUN with a group open", die_name[d], p));
            end
          end
          if (!req && env.rsp[d][p].ack && env.egr_vif[d][p].crdgnt) race_grants++;
          if (fall_time[d][p] >= 0 && !req && !env.rsp[d][p].ack) fall_time[d][p] = -1;
          if (fall_time[d][p] >= 0 && snz_tb_cycle - fall_time[d][p] > 2000) begin
            stop_late++;
            snz_tb_log::fail($sformatf("egr_deact: die %s egress %0d not in STOP 2000 clocks after leaving RUN",
                                       die_name[d], p));
            fall_time[d][p] = -1;
          end
          if (!hold_set[d]) stopped[d][p] = 1'b0;
          else if (!req && !env.rsp[d][p].ack) stopped[d][p] = 1'b1;
          if (stopped[d][p] && req && !req_prev[d][p]) begin
            req_in_hold++;
            snz_tb_log::fail($sformatf("egr_deact: die %s egress %0d requested while held out of RUN", die_name[d], p));
          end
          req_prev[d][p] = req;
        end
      end
    end
  endtask

  static task egr_deact(snz_tb_env env);
    longint ing_base [2][4][5];
    longint egr_base [2][4][2];
    longint falls_req;
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      hold_set[d] = 1'b0;
      for (int p = 0; p < env.cfg.ports; p++) read_counts(env, d, p, ing_base[d][p], egr_base[d][p]);
    end
    env.traffic(4, 256, 6, 20, 8);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.rsp[d][p].race_grant_pct = 100;
        env.rsp[d][p].max_credit     = env.rng.range(4, 15);
      end
    end
    fork
      egress_watch(env);
    join_none
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);

    // Register request, on every port of one die at a time
    for (int round = 0; round < 6; round++) begin
      int unsigned d;
      d = round % 2;
      env.write_reg(d, PORT_CTRL, 32'((1 << env.cfg.ports) - 1));
      hold_set[d] = 1'b1;
      for (int p = 0; p < env.cfg.ports; p++) wait_egress_state(env, d, p, 1'b0, 4000, "egr_deact request");
      for (int i = 0; i < 1500; i += 16) begin
        env.clocks(16);
        env.model.last_progress = snz_tb_cycle;
      end
      hold_set[d] = 1'b0;
      env.write_reg(d, PORT_CTRL, 32'h0);
      for (int p = 0; p < env.cfg.ports; p++) wait_egress_state(env, d, p, 1'b1, 4000, "egr_deact request");
      env.clocks(env.rng.range(500, 1500));
    end
    falls_req = falls;

    // CXSDEACTHINT held on every egress of one die at a time
    for (int round = 0; round < 4; round++) begin
      int unsigned d;
      d = round % 2;
      for (int p = 0; p < env.cfg.ports; p++) env.rsp[d][p].hint_hold = 1'b1;
      env.clocks(8);
      hold_set[d] = 1'b1;
      for (int p = 0; p < env.cfg.ports; p++) wait_egress_state(env, d, p, 1'b0, 4000, "egr_deact hint");
      for (int i = 0; i < 1500; i += 16) begin
        env.clocks(16);
        env.model.last_progress = snz_tb_cycle;
      end
      hold_set[d] = 1'b0;
      for (int p = 0; p < env.cfg.ports; p++) env.rsp[d][p].hint_hold = 1'b0;
      for (int p = 0; p < env.cfg.ports; p++) wait_egress_state(env, d, p, 1'b1, 4000, "egr_deact hint");
      env.clocks(env.rng.range(500, 1500));
    end

    env.stop_traffic();
    env.drain(400000);
    $display("MEASURE egr_deact: %0d deactivation(s) (%0d on the register request), %0d grant(s) raced into DEACTIVATE, %0d with a group open, %0d late STOP, %0d request(s) while held",
             falls, falls_req, race_grants, open_falls, stop_late, req_in_hold);
    snz_tb_log::check(falls_req >= 6 * env.cfg.ports / 2 && falls > falls_req && race_grants != 0,
                      "egr_deact: too few deactivations or no grant raced into DEACTIVATE");
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        longint ing_delta [5];
        longint egr_delta [2];
        ing_delta = '{0, 0, 0, 0, 0};
        egr_delta = '{0, 0};
        expect_counts(env, d, p, ing_base[d][p], egr_base[d][p], ing_delta, egr_delta, "egr_deact");
      end
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Placement violations
  // ---------------------------------------------------------------------------
  static function bit [35:0] cntl_field(snz_tb_env env, bit [35:0] cntl, int unsigned pos, int unsigned width,
                                        int unsigned value);
    for (int unsigned k = 0; k < width; k++) cntl[pos+k] = value[k];
    return cntl;
  endfunction

  static task placement(snz_tb_env env);
    snz_tb_cfg   cfg;
    longint      ing_base [5];
    longint      egr_base [2];
    longint      ing_delta [5];
    longint      egr_delta [2];
    int unsigned d;
    cfg = env.cfg;
    d   = 0;
    env.bring_up();
    env.traffic(16, 256, 1, 10, 4);
    env.add_packets(64'd1_000_000_000);
    env.clocks(1000);

    // Violations with no packet open: the flit is dropped
    for (int c = 0; c < 3; c++) begin
      int unsigned p;
      bit [35:0]   cntl;
      bit [511:0]  data;
      int unsigned starts;
      string       what;
      longint      sent0;
      longint      start_cycle;
      p = c % cfg.ports;
      quiet_stream(env, d, p, 200000, "placement");
      read_counts(env, d, p, ing_base, egr_base);
      cntl = '0;
      for (int i = 0; i < 16; i++) data[32*i+:32] = env.rng.next();
      case (c)
        0: begin
          cntl[cfg.start_pos(0)] = 1'b1;
          cntl = cntl_field(env, cntl, cfg.start_ptr_pos(0), cfg.start_ptr_w, 1);
          cntl[cfg.end_pos(0)] = 1'b1;
          cntl = cntl_field(env, cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w, 7);
          starts = 1;
          what   = "first START at slot 1";
        end
        1: begin
          cntl[cfg.start_pos(1)] = 1'b1;
          cntl[cfg.end_pos(0)]   = 1'b1;
          cntl = cntl_field(env, cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w, 3);
          starts = 1;
          what   = "START bits not from bit 0";
        end
        default: begin
          cntl[cfg.end_pos(0)] = 1'b1;
          cntl = cntl_field(env, cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w, 3);
          starts = 0;
          what   = "END with no packet open";
        end
      endcase
      sent0 = env.drv[d][p].raw_sent;
      env.drv[d][p].raw_data.push_back(data);
      env.drv[d][p].raw_cntl.push_back(cntl);
      start_cycle = snz_tb_cycle;
      while (env.drv[d][p].raw_sent == sent0 && snz_tb_cycle - start_cycle < 2000) env.clocks(1);
      snz_tb_log::check(env.drv[d][p].raw_sent != sent0,
                        $sformatf("placement: die %s ingress %0d did not send the violating flit", die_name[d], p));
      env.clocks(100);
      ing_delta = '{starts, 0, 0, 1, 0};
      egr_delta = '{0, 0};
      expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, {"placement, ", what});
      expect_irq(env, d, 16 + p, {"placement, ", what});
      env.drv[d][p].pkt_limit = env.drv[d][p].generated + 40;
      env.model.last_progress = snz_tb_cycle;
    end

    // START while a packet of three CXS flits is open after its first flit:
    // the packet ends with one end-error slot. The slot data is undefined,
    // so the packet is compared here and the stream leaves the model while
    // it crosses.
    begin
      int unsigned         p;
      snz_tb_cxs_driver    drv;
      snz_tb_port_sink     rec;
      snz_tb_model         saved;
      bit [35:0]           cntl;
      bit [511:0]          data;
      longint              start_cycle;
      int unsigned         saved_len [3];
      p   = 1 % cfg.ports;
      drv = env.drv[d][p];
      rec = new();
      for (int pp = 0; pp < cfg.ports; pp++) quiet_stream(env, d, pp, 200000, "placement");
      read_counts(env, d, p, ing_base, egr_base);
      saved                = env.lmon[d].model;
      env.lmon[d].model    = null;
      env.emon[1-d][p].sink = rec;
      saved_len[0]         = drv.len_min;
      saved_len[1]         = drv.len_max;
      saved_len[2]         = drv.gap_pct;
      drv.len_min          = 3 * cfg.cxs_bytes;
      drv.len_max          = 3 * cfg.cxs_bytes;
      drv.gap_pct          = 0;
      drv.hold_mid         = 1'b1;
      drv.pkt_limit        = drv.generated + 1;
      start_cycle = snz_tb_cycle;
      while (!(drv.cur != null && env.imon[d][p].cur != null) && snz_tb_cycle - start_cycle < 2000) env.clocks(1);
      env.clocks(20);
      snz_tb_log::check(drv.cur != null && env.imon[d][p].cur != null,
                        "placement: the three-flit packet was not left open after its first flit");
      cntl = '0;
      for (int i = 0; i < 16; i++) data[32*i+:32] = env.rng.next();
      cntl[cfg.start_pos(0)] = 1'b1;
      cntl[cfg.end_pos(0)]   = 1'b1;
      cntl = cntl_field(env, cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w, 3);
      env.drv[d][p].raw_data.push_back(data);
      env.drv[d][p].raw_cntl.push_back(cntl);
      start_cycle = snz_tb_cycle;
      while (rec.got.size() == 0 && snz_tb_cycle - start_cycle < 5000) env.clocks(1);
      env.clocks(500);
      snz_tb_log::check(rec.got.size() == 1 && env.imon[d][p].raw_closed.size() == 1,
                        $sformatf("placement: %0d packet(s) at the far egress, %0d closed at the ingress, expected 1 and 1",
                                  rec.got.size(), env.imon[d][p].raw_closed.size()));
      if (rec.got.size() != 0 && env.imon[d][p].raw_closed.size() != 0) begin
        snz_tb_pkt got;
        snz_tb_pkt sent;
        bit        same;
        got  = rec.got[0];
        sent = env.imon[d][p].raw_closed[0];
        same = got.data.size() == sent.data.size() + 16;
        for (int i = 0; i < sent.data.size() && same; i++) same = got.data[i] == sent.data[i];
        $display("MEASURE placement: open packet of %0d bytes before the violation arrived as %0d bytes, ENDERROR %0d, CXSLAST %0d",
                 sent.data.size(), got.data.size(), got.end_error, got.group_end);
        snz_tb_log::check(same && got.end_error && got.group_end,
                          $sformatf("placement: packet open at the violation arrived as %s, expected its first %0d bytes and one end-error slot with CXSLAST",
                                    got.describe(), sent.data.size()));
      end
      env.model.loss_events++;
      env.lmon[d].model     = saved;
      env.emon[1-d][p].sink = env.sb;
      drv.hold_mid          = 1'b0;
      drv.len_min           = saved_len[0];
      drv.len_max           = saved_len[1];
      drv.gap_pct           = saved_len[2];
      ing_delta = '{1, 0, 0, 1, 0};
      egr_delta = '{0, 0};
      expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, "placement, START while a packet is open");
      expect_irq(env, d, 16 + p, "placement, START while a packet is open");
      for (int pp = 0; pp < cfg.ports; pp++) env.drv[d][pp].pkt_limit = env.drv[d][pp].generated + 40;
      env.model.last_progress = snz_tb_cycle;
    end

    env.clocks(2000);
    env.stop_traffic();
    env.drain(400000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // A flit and a credit return in STOP find no credit: each is ignored and
  // counted as a control error, the flit's starts as dropped packets, and
  // the port is not quarantined
  // ---------------------------------------------------------------------------
  static task no_credit(snz_tb_env env);
    longint ing_base [5];
    longint egr_base [2];
    longint ing_delta [5];
    longint egr_delta [2];
    longint start_cycle;
    longint far_packets;
    env.bring_up();
    env.traffic(16, 256, 2, 20, 8);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);
    for (int d = 0; d < 2; d++) begin
      int unsigned p;
      bit [35:0]   cntl;
      bit [511:0]  data;
      int unsigned ing_state;
      int unsigned egr_state;
      bit          ing_q;
      bit          egr_q;
      longint      sent0;
      snz_tb_cxs_driver drv;
      p   = (d + 1) % env.cfg.ports;
      drv = env.drv[d][p];
      quiet_stream(env, d, p, 200000, "no_credit");
      drv.hold_stop = 1'b1;
      wait_ingress_stop(env, d, p, 3000, "no_credit");
      env.clocks(20);
      read_counts(env, d, p, ing_base, egr_base);
      far_packets = env.emon[1-d][p].packets;

      // Two whole packets in one flit
      cntl = '0;
      for (int i = 0; i < 16; i++) data[32*i+:32] = env.rng.next();
      cntl[env.cfg.start_pos(0)] = 1'b1;
      cntl[env.cfg.start_pos(1)] = 1'b1;
      cntl = cntl_field(env, cntl, env.cfg.start_ptr_pos(1), env.cfg.start_ptr_w, 1);
      cntl[env.cfg.end_pos(0)] = 1'b1;
      cntl[env.cfg.end_pos(1)] = 1'b1;
      cntl = cntl_field(env, cntl, env.cfg.end_ptr_pos(0), env.cfg.end_ptr_w, 3);
      cntl = cntl_field(env, cntl, env.cfg.end_ptr_pos(1), env.cfg.end_ptr_w, 7);
      sent0           = drv.raw_sent;
      drv.raw_in_stop = 1'b1;
      drv.raw_data.push_back(data);
      drv.raw_cntl.push_back(cntl);
      start_cycle = snz_tb_cycle;
      while (drv.raw_sent == sent0 && snz_tb_cycle - start_cycle < 200) env.clocks(1);
      drv.raw_in_stop = 1'b0;
      env.clocks(10);
      drv.return_in_stop = 1'b1;
      env.clocks(200);
      snz_tb_log::check(drv.raw_sent != sent0 && !drv.return_in_stop,
                        $sformatf("no_credit: die %s ingress %0d did not send the flit and the return in STOP",
                                  die_name[d], p));
      ing_delta = '{2, 0, 2, 0, 0};
      egr_delta = '{0, 0};
      expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, "no_credit");
      port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
      snz_tb_log::check(ing_state == 0 && !ing_q && env.ing_vif[d][p].deacthint === 1'b0,
                        $sformatf("no_credit: die %s ingress %0d state %0d, quarantined %0d, CXSDEACTHINT %0d after a flit and a return in STOP",
                                  die_name[d], p, ing_state, ing_q, env.ing_vif[d][p].deacthint));
      snz_tb_log::check(env.emon[1-d][p].packets == far_packets,
                        $sformatf("no_credit: a packet of the flit sent in STOP reached die %s", die_name[1-d]));
      expect_no_irq(env, d, 8 + p, "no_credit");
      drv.hold_stop = 1'b0;
      drv.pkt_limit = drv.generated + 40;
      env.model.last_progress = snz_tb_cycle;
    end
    env.clocks(3000);
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Continuous-data mode with far pools full: packets of three CXS flits,
  // then groups spanning link flits under egress backpressure
  // ---------------------------------------------------------------------------
  static task cont_exhaust(snz_tb_env env);
    longint start_cycle;
    longint group_flits;
    longint spills;
    bit     full;
    env.reset(1'b0);
    env.set_cont_mode(4'((1 << env.cfg.ports) - 1));
    for (int d = 0; d < 2; d++) begin
      env.dif[d].phy_ready = 1'b1;
      for (int p = 0; p < env.cfg.ports; p++) env.rsp[d][p].cont_check = 1'b1;
    end
    env.wait_link(300000);

    env.traffic(2 * env.cfg.cxs_bytes + 16, 3 * env.cfg.cxs_bytes, 1, 0, 0);
    env.backpressure(1, 2);
    env.add_packets(64'd1_000_000_000);
    start_cycle = snz_tb_cycle;
    full        = 1'b0;
    while (!full && snz_tb_cycle - start_cycle < 300000) begin
      env.clocks(100);
      env.model.last_progress = snz_tb_cycle;
      full = 1'b1;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) full &= env.lmon[d].max_outstanding[p] >= env.cfg.pool_slots - 32;
      end
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(env.lmon[d].max_outstanding[p] >= env.cfg.pool_slots - 32,
                          $sformatf("cont_exhaust %s: far pool never filled (at most %0d of %0d slots out)",
                                    env.model.stream_name(d, p), env.lmon[d].max_outstanding[p], env.cfg.pool_slots));
      end
    end
    env.stop_traffic();
    env.backpressure(15, 100);
    env.drain(300000);

    env.traffic(16, 256, 6, 0, 0);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        env.rsp[d][p].max_credit = env.rng.range(2, 15);
        env.rsp[d][p].grant_pct  = env.rng.range(30, 70);
      end
    end
    env.add_packets(150);
    env.drain(400000);

    group_flits = 0;
    spills      = 0;
    for (int d = 0; d < 2; d++) begin
      spills += env.lmon[d].spills;
      for (int p = 0; p < env.cfg.ports; p++) group_flits += env.rsp[d][p].group_flits;
    end
    $display("MEASURE cont_exhaust: %0d egress flits inside multi-flit groups, %0d link flits ending inside a group",
             group_flits, spills);
    snz_tb_log::check(group_flits != 0 && spills != 0, "cont_exhaust: no group spanned CXS flits and link flits");
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Core reset of die B with its CXS agents driving every pin, then an
  // access on every port in the first clock after the core leaves reset
  // ---------------------------------------------------------------------------
  static task core_reset_ports(snz_tb_env env);
    bit [31:0] rdata;
    bit        slverr;
    bit        done;
    bit        up;
    longint    ing [5];
    longint    egr [2];
    int unsigned early_ack;
    env.bring_up();
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(64'd1_000_000_000);
    env.clocks(3000);

    for (int p = 0; p < env.cfg.ports; p++) begin
      env.drv[1][p].drive_in_reset   = 1'b1;
      env.drv[1][p].req_at_reset_end = 1'b1;
      env.rsp[1][p].drive_in_reset   = 1'b1;
    end
    @(posedge env.dif[1].clk);
    env.dif[1].rst_n <= 1'b0;
    env.loss_begin("core reset of die B");
    env.clocks(4);

    // A write in core reset ends with PSLVERR and has no effect
    env.apb[1].write(QUANTUM, 32'h1111_1111, slverr);
    snz_tb_log::check(slverr, "core_reset_ports: die B write in core reset completed without PSLVERR");
    for (int i = 0; i < 100; i++) begin
      env.clocks(1);
      for (int p = 0; p < env.cfg.ports; p++) begin
        snz_tb_log::check(!env.ing_vif[1][p].activeack && !env.ing_vif[1][p].crdgnt,
                          $sformatf("die B ingress %0d: CXSACTIVEACK or CXSCRDGNT in core reset", p));
        snz_tb_log::check(!env.egr_vif[1][p].valid && !env.egr_vif[1][p].activereq && !env.egr_vif[1][p].crdrtn,
                          $sformatf("die B egress %0d: CXSVALID, CXSACTIVEREQ or CXSCRDRTN in core reset", p));
      end
    end

    // The core leaves reset one clock after the pin. A grant on every egress
    // in the first clock after that, which finds STOP.
    @(posedge env.dif[1].clk);
    env.dif[1].rst_n <= 1'b1;
    @(negedge env.dif[1].clk);
    for (int p = 0; p < env.cfg.ports; p++) begin
      env.drv[1][p].drive_in_reset = 1'b0;
      env.rsp[1][p].drive_in_reset = 1'b0;
    end
    @(posedge env.dif[1].clk);
    for (int p = 0; p < env.cfg.ports; p++) env.rsp[1][p].stray_grant = 1'b1;

    // APB read in the first PCLK cycle after
    env.apb[1].access(1'b0, QUANTUM, '0, rdata, slverr, done);
    snz_tb_log::check(!slverr && rdata == 32'h2020_2020,
                      $sformatf("core_reset_ports: die B QUANTUM read in the first PCLK cycle after core reset gives %08x, PSLVERR %0d",
                                rdata, slverr));

    // CXSACTIVEREQ from the first clock is held until the link is active
    early_ack = 0;
    repeat (500) begin
      env.clocks(1);
      for (int p = 0; p < env.cfg.ports; p++) begin
        if (env.ing_vif[1][p].activeack) early_ack++;
        snz_tb_log::check(env.ing_vif[1][p].activereq === 1'b1 || env.ing_vif[1][p].activeack === 1'b1,
                          $sformatf("die B ingress %0d: request raised in the first clock after reset not held", p));
      end
    end
    snz_tb_log::check(early_ack == 0, "core_reset_ports: die B ingress acknowledged before the link was up");
    for (int p = 0; p < env.cfg.ports; p++) env.drv[1][p].req_at_reset_end = 1'b0;

    env.wait_relink(300000, up);
    for (int p = 0; p < env.cfg.ports; p++) begin
      snz_tb_log::check(env.rsp[1][p].stray_done == 1,
                        $sformatf("core_reset_ports: die B egress %0d stray grant not driven", p));
      read_counts(env, 1, p, ing, egr);
      $display("MEASURE core_reset_ports die B port %0d: EGR_CTRL_PARITY %0d after one grant in STOP, ING_CTRL_PARITY %0d",
               p, egr[EGR_CTRL], ing[CTRL_PARITY]);
      snz_tb_log::check(egr[EGR_CTRL] == 1 && ing[CTRL_PARITY] == 0,
                        $sformatf("core_reset_ports: die B port %0d EGR_CTRL_PARITY %0d (expected 1 for the grant in STOP), ING_CTRL_PARITY %0d (expected 0)",
                                  p, egr[EGR_CTRL], ing[CTRL_PARITY]));
    end
    if (up) env.clocks(4000);
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // APB reset of die A alone: no access completes in it, the CXS ports keep
  // moving, and the first PCLK cycle after carries an access
  // ---------------------------------------------------------------------------
  static task apb_reset_ports(snz_tb_env env);
    longint    breaks [2];
    longint    flits0 [2][4];
    longint    ing_flits0 [4];
    bit [31:0] value;
    bit [31:0] rdata;
    bit        slverr;
    bit        done;
    int unsigned ready_seen;
    env.bring_up();
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(64'd1_000_000_000);
    env.clocks(2000);
    for (int d = 0; d < 2; d++) begin
      breaks[d] = env.lmon[d].data_breaks;
      for (int p = 0; p < env.cfg.ports; p++) flits0[d][p] = env.emon[d][p].flits;
    end
    for (int p = 0; p < env.cfg.ports; p++) ing_flits0[p] = env.imon[0][p].flits;

    // Access attempted throughout the reset
    @(negedge env.aif[0].pclk);
    env.aif[0].presetn = 1'b0;
    env.aif[0].psel    = 1'b1;
    env.aif[0].penable = 1'b0;
    env.aif[0].pwrite  = 1'b1;
    env.aif[0].paddr   = QUANTUM;
    env.aif[0].pwdata  = 32'h0505_0505;
    env.aif[0].pstrb   = 4'hF;
    @(negedge env.aif[0].pclk);
    env.aif[0].penable = 1'b1;
    ready_seen = 0;
    repeat (12) begin
      @(posedge env.aif[0].pclk);
      if (env.aif[0].pready === 1'b1) ready_seen++;
    end
    snz_tb_log::check(ready_seen == 0,
                      $sformatf("apb_reset_ports: die A PREADY in %0d PCLK cycle(s) of APB reset", ready_seen));
    @(negedge env.aif[0].pclk);
    env.apb[0].idle();
    repeat (2) @(negedge env.aif[0].pclk);
    for (int p = 0; p < env.cfg.ports; p++) begin
      snz_tb_log::check(env.emon[0][p].flits != flits0[0][p] && env.imon[0][p].flits != ing_flits0[p],
                        $sformatf("apb_reset_ports: die A port %0d moved no flit during the APB reset", p));
    end

    // Access in the first PCLK cycle after the reset
    @(negedge env.aif[0].pclk);
    env.aif[0].presetn = 1'b1;
    env.aif[0].psel    = 1'b1;
    env.aif[0].penable = 1'b0;
    env.aif[0].pwrite  = 1'b0;
    env.aif[0].paddr   = QUANTUM;
    env.aif[0].pstrb   = 4'h0;
    @(negedge env.aif[0].pclk);
    env.aif[0].penable = 1'b1;
    done = 1'b0;
    for (int i = 0; i < 256 && !done; i++) begin
      @(posedge env.aif[0].pclk);
      if (env.aif[0].pready) begin
        rdata  = env.aif[0].prdata;
        slverr = env.aif[0].pslverr;
        done   = 1'b1;
      end
    end
    @(negedge env.aif[0].pclk);
    env.apb[0].idle();
    snz_tb_log::check(done && !slverr && rdata == 32'h2020_2020,
                      $sformatf("apb_reset_ports: die A QUANTUM read in the first PCLK cycle after APB reset: done %0d PSLVERR %0d data %08x",
                                done, slverr, rdata));
    env.write_reg(0, QUANTUM, 32'h2020_2020);
    env.read_reg(0, 12'h014, value);
    snz_tb_log::check(value[3:0] == 4'd6 && value[5], $sformatf("apb_reset_ports: die A LINK_STATUS %08x after APB reset", value));
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks[d],
                        $sformatf("apb_reset_ports: %s left the data mode during the APB reset", env.lmon[d].name));
    end
    env.stop_traffic();
    env.drain(300000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Flits and returns without a credit next to a grant
  // ---------------------------------------------------------------------------
  // The far egress of one stream holds back its grants until the ingress
  // queue is full and the upstream holds no credit. When the far egress
  // grants again, the upstream sends a flit or a return in the clock of the
  // first grant, or in the clock before it, which is predicted from the
  // delay of the first grant in the earlier cases and taken only when the
  // pins show it. Each is ignored and counted, the upstream then spends the
  // credits it holds, and then keeps every credit until 15 are outstanding
  // at the pins.
  static task credit_race(snz_tb_env env);
    int unsigned          d;
    int unsigned          p;
    snz_tb_cxs_driver     drv;
    snz_tb_cxs_responder  far_rsp;
    snz_tb_credit_monitor mon;
    snz_tb_marker_sink    marker;
    string                port_name;
    string                case_name [4] = '{"flit in the clock of a grant", "return in the clock of a grant",
                                            "flit in the clock before a grant", "return in the clock before a grant"};
    int unsigned          seen [longint];
    longint               latency;
    int unsigned          attempts;
    int unsigned          bad_returns;
    d = 0;
    p = env.cfg.ports - 1;
    port_name = $sformatf("die %s ingress %0d", die_name[d], p);
    drv = env.drv[d][p];
    far_rsp = env.rsp[1-d][p];
    mon = new(env.ing_vif[d][p], env.dif[d], port_name);
    fork
      mon.run();
    join_none
    env.bring_up();
    marker = new(env.emon[1-d][p].sink);
    env.emon[1-d][p].sink = marker;

    // Packets of one slot, so that no packet is open between flits
    drv.len_min        = 4;
    drv.len_max        = 16;
    drv.group_pkts_max = 1;
    drv.pkt_limit      = drv.generated + 64'd1_000_000_000;
    env.clocks(1000);
    latency  = -1;
    attempts = 16;

    for (int c = 0; c < 4; c++) begin
      bit is_return;
      bit ahead;
      bit hit;
      is_return = c % 2 == 1;
      ahead     = c >= 2;
      hit       = 1'b0;
      for (int attempt = 0; attempt < attempts && !hit; attempt++) begin
        longint      ing_base [5];
        longint      egr_base [2];
        longint      ing_delta [5];
        longint      egr_delta [2];
        longint      start_cycle;
        longint      release_cycle;
        longint      first_grant;
        longint      grants0;
        longint      breaks0;
        longint      flits0;
        int unsigned first;
        int unsigned items;
        int unsigned bad_flits;
        int unsigned wanted;
        bit          stalled;

        // Ingress queue full, no credit held and none granted
        far_rsp.grant_pct = 0;
        start_cycle       = snz_tb_cycle;
        stalled           = 1'b0;
        while (!stalled && snz_tb_cycle - start_cycle < 20000) begin
          env.clocks(1);
          env.model.last_progress = snz_tb_cycle;
          stalled = snz_tb_cycle - mon.last_grant > 100 && drv.credits == 0 && mon.outstanding == 0
                    && drv.cur == null && drv.has_work();
        end
        snz_tb_log::check(stalled, $sformatf("credit_race: %s still granting 20000 clocks after the far egress stopped",
                                             port_name));
        if (!stalled) break;
        read_counts(env, d, p, ing_base, egr_base);
        env.model.last_progress = snz_tb_cycle;

        // Far egress released on the first beat of a far link flit, the break
        // armed against the first grant. The delay of the first grant still
        // varies by a few clocks, so a clock before one is aimed at with the
        // delay seen most often.
        while ((snz_tb_cycle - env.lmon[1-d].phase) % env.cfg.beats != 0) env.clocks(1);
        first            = mon.bad_cycle.size();
        breaks0          = drv.breaks_sent;
        grants0          = mon.grants;
        release_cycle    = snz_tb_cycle;
        drv.break_return = is_return;
        drv.break_before = ahead;
        drv.break_from   = release_cycle + latency - 1;
        drv.break_armed  = 1'b1;
        far_rsp.grant_pct = 100;
        first_grant      = -1;
        while ((drv.break_armed || first_grant < 0) && snz_tb_cycle - release_cycle < 5000) begin
          env.clocks(1);
          if (first_grant < 0 && mon.grants != grants0) first_grant = mon.last_grant;
        end
        drv.break_armed = 1'b0;

        // A flit two clocks or more ahead of a grant may hold it back
        if (first_grant >= 0 && (mon.bad_cycle.size() == first || mon.bad_cycle[first] >= first_grant - 1)) begin
          longint delay;
          delay = first_grant - release_cycle;
          if (!seen.exists(delay)) seen[delay] = 0;
          seen[delay]++;
          if (latency < 0 || seen[delay] > seen[latency] || (seen[delay] == seen[latency] && delay > latency)) begin
            latency = delay;
          end
        end

        // The upstream spends what it holds
        flits0 = drv.flits_sent;
        for (int i = 0; i < 400; i += 16) begin
          env.clocks(16);
          env.model.last_progress = snz_tb_cycle;
        end
        snz_tb_log::check(drv.flits_sent > flits0,
                          $sformatf("credit_race: %s sent no flit after the %s", port_name, case_name[c]));

        items     = mon.bad_cycle.size() - first;
        bad_flits = 0;
        for (int i = first; i < mon.bad_cycle.size(); i++) if (!mon.bad_return[i]) bad_flits++;
        wanted = ahead ? mon.count_bad(first, is_return, 1'b0, 1'b1)
                        : mon.count_bad(first, is_return, 1'b1, 1'b0) + mon.count_bad(first, is_return, 1'b1, 1'b1);
        hit = wanted != 0;
        $display("MEASURE credit_race %s, attempt %0d: first grant %0d clocks after the release, %0d sent, %0d without a credit at the pins, %0d of them the case",
                 case_name[c], attempt, first_grant - release_cycle, drv.breaks_sent - breaks0, items, wanted);
        snz_tb_log::check(items == drv.breaks_sent - breaks0,
                          $sformatf("credit_race: %s: %0d flit(s) or return(s) without a credit at the pins, %0d sent as such",
                                    port_name, items, drv.breaks_sent - breaks0));
        ing_delta = '{bad_flits, 0, items, 0, 0};
        egr_delta = '{0, 0};
        expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, {"credit_race, ", case_name[c]});

        // The upstream keeps every credit
        keep_credits(env, drv, mon, {"credit_race, ", case_name[c]});
      end
      snz_tb_log::check(hit, $sformatf("credit_race: %s: no %s in %0d attempts", port_name, case_name[c], attempts));
    end

    // Later packets of every length
    far_rsp.grant_pct  = 100;
    drv.len_min        = 16;
    drv.len_max        = 512;
    drv.group_pkts_max = 4;
    drv.pkt_limit      = drv.generated + 300;
    env.drain(300000);
    bad_returns = 0;
    foreach (mon.bad_return[i]) if (mon.bad_return[i]) bad_returns++;
    $display("MEASURE credit_race %s: %0d flit(s) and %0d return(s) without a credit, at most %0d credits outstanding, %0d marked packet(s) at the far egress",
             port_name, mon.bad_cycle.size() - bad_returns, bad_returns, mon.most, marker.marked);
    snz_tb_log::check(marker.marked == 0,
                      $sformatf("credit_race: %0d packet(s) of flits without a credit reached die %s", marker.marked,
                                die_name[1-d]));
    env.final_checks();
  endtask

  // Upstream with no packet left: every credit granted is held, and the port
  // grants until exactly 15 are outstanding
  static task keep_credits(snz_tb_env env, snz_tb_cxs_driver drv, snz_tb_credit_monitor mon, string label);
    longint limit;
    longint start_cycle;
    limit         = drv.pkt_limit;
    drv.pkt_limit = drv.generated;
    start_cycle   = snz_tb_cycle;
    while (drv.has_work() && snz_tb_cycle - start_cycle < 5000) env.clocks(1);
    for (int i = 0; i < 400; i += 16) begin
      env.clocks(16);
      env.model.last_progress = snz_tb_cycle;
    end
    snz_tb_log::check(mon.outstanding == 15 && drv.credits == 15,
                      $sformatf("%s: %0d credits outstanding at the pins and %0d held by the upstream that keeps them, expected 15",
                                label, mon.outstanding, drv.credits));
    drv.pkt_limit = limit;
  endtask

  // ---------------------------------------------------------------------------
  // Placement after a quarantine clear
  // ---------------------------------------------------------------------------
  // A clear is a port reset, so no packet is open after it, as after a core
  // reset. The first flit after the clear breaks placement: a first START
  // beyond slot 0, or an END with no packet open. It is dropped and counted,
  // and every packet after it reaches the far egress whole. The traffic is
  // one packet of at most 16 bytes per CXS flit, each a group of its own.
  // Cases: quarantine by CXSVALIDCHK and a START at slot 1 with CXSLAST,
  // quarantine by CXSCRDRTNCHK and an END alone without CXSLAST, and a clear
  // of a port that the upstream has taken to STOP with no error.
  static task clear_placement(snz_tb_env env);
    snz_tb_cfg cfg;
    cfg = env.cfg;
    env.bring_up();
    env.traffic(4, 16, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(1000);
    for (int c = 0; c < 3; c++) begin
      int unsigned      d;
      int unsigned      p;
      snz_tb_cxs_driver drv;
      longint           ing_base [5];
      longint           egr_base [2];
      longint           ing_delta [5];
      longint           egr_delta [2];
      longint           start_cycle;
      longint           sent0;
      longint           far0;
      longint           sent_pkts;
      bit [35:0]        cntl;
      bit [511:0]       data;
      int unsigned      ing_state;
      int unsigned      egr_state;
      bit               ing_q;
      bit               egr_q;
      bit               quarantine;
      int unsigned      starts;
      string            label;

      d          = c == 1 ? 1 : 0;
      p          = c == 0 ? 0 : 1 % cfg.ports;
      drv        = env.drv[d][p];
      quarantine = c < 2;
      label      = $sformatf("clear_placement die %s ingress %0d, %s", die_name[d], p,
                             c == 0 ? string'("CXSVALIDCHK, START at slot 1 with CXSLAST")
                             : c == 1 ? string'("CXSCRDRTNCHK, END alone")
                             : string'("clear with no error, START at slot 1 with CXSLAST"));
      snz_tb_log::info(label);

      // Port in RUN and idle, the upstream holding the credits granted
      drv.pkt_limit = drv.generated + 2;
      start_cycle   = snz_tb_cycle;
      while (!(env.ing_vif[d][p].activeack && drv.generated >= drv.pkt_limit) && snz_tb_cycle - start_cycle < 20000) begin
        env.clocks(1);
      end
      quiet_stream(env, d, p, 200000, label);
      quiet_stream(env, 1 - d, p, 200000, label);
      env.clocks(200);
      read_counts(env, d, p, ing_base, egr_base);

      if (quarantine) begin
        snz_tb_log::check(env.ing_vif[d][p].activeack === 1'b1 && drv.credits != 0,
                          $sformatf("%s: not in RUN with credits before the error", label));
        env.imon[d][p].parity_action = 1'b1;
        if (c == 0) drv.flip_validchk = 1'b1;
        else drv.flip_crdrtnchk = 1'b1;
        start_cycle = snz_tb_cycle;
        while (!env.ing_vif[d][p].deacthint && snz_tb_cycle - start_cycle < 64) env.clocks(1);
        snz_tb_log::check(env.ing_vif[d][p].deacthint === 1'b1,
                          $sformatf("%s: no CXSDEACTHINT within 64 clocks of the error", label));
        wait_ingress_stop(env, d, p, 2000, label);
        env.clocks(50);
        port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
        snz_tb_log::check(ing_state == 0 && ing_q && !egr_q,
                          $sformatf("%s: PORT_STATUS ingress state %0d quarantined %0d, egress quarantined %0d", label,
                                    ing_state, ing_q, egr_q));
        expect_irq(env, d, 8 + p, label);
      end else begin
        drv.hold_stop = 1'b1;
        wait_ingress_stop(env, d, p, 2000, label);
        env.clocks(50);
      end

      // The violating flit waits in the upstream, ahead of any packet
      cntl = '0;
      for (int i = 0; i < 16; i++) data[32*i+:32] = env.rng.next();
      if (c == 1) begin
        cntl[cfg.end_pos(0)] = 1'b1;
        cntl   = cntl_field(env, cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w, 3);
        starts = 0;
      end else begin
        cntl[cfg.start_pos(0)] = 1'b1;
        cntl = cntl_field(env, cntl, cfg.start_ptr_pos(0), cfg.start_ptr_w, 1);
        cntl[cfg.end_pos(0)] = 1'b1;
        cntl   = cntl_field(env, cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w, 0);
        starts = 1;
      end
      drv.raw_data.push_back(data);
      drv.raw_cntl.push_back(cntl);
      drv.raw_last = c != 1;
      sent0        = drv.raw_sent;

      // Egress of the port to STOP, the clear, and the port back to RUN
      env.write_reg(d, PORT_CTRL, 32'h1 << p);
      wait_egress_state(env, d, p, 1'b0, 5000, label);
      env.write_reg(d, PORT_CTRL, (32'h1 << p) | (32'h10 << p));
      start_cycle = snz_tb_cycle;
      while (env.ing_vif[d][p].deacthint && snz_tb_cycle - start_cycle < 200) env.clocks(1);
      port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
      snz_tb_log::check(!ing_q && !egr_q && !env.ing_vif[d][p].deacthint,
                        $sformatf("%s: quarantined %0d and %0d, CXSDEACTHINT %0d after the clear", label, ing_q,
                                  egr_q, env.ing_vif[d][p].deacthint));
      env.write_reg(d, PORT_CTRL, 32'h0);
      wait_egress_state(env, d, p, 1'b1, 5000, {label, " after the clear"});
      env.imon[d][p].parity_action = 1'b0;
      expect_no_irq(env, d, 16 + p, {label, " before the flit"});

      // The upstream activates again and sends the violating flit first,
      // then 30 legal packets
      drv.hold_stop = 1'b0;
      far0          = env.emon[1-d][p].packets;
      sent_pkts     = drv.generated;
      drv.pkt_limit = drv.generated + 30;
      start_cycle   = snz_tb_cycle;
      while (drv.raw_sent == sent0 && snz_tb_cycle - start_cycle < 5000) env.clocks(1);
      snz_tb_log::check(drv.raw_sent == sent0 + 1,
                        $sformatf("%s: the violating flit was not sent after the clear", label));
      drv.raw_last = 1'b0;
      while (drv.generated < drv.pkt_limit && snz_tb_cycle - start_cycle < 20000) env.clocks(16);
      snz_tb_log::check(drv.generated == drv.pkt_limit,
                        $sformatf("%s: the upstream took %0d of 30 packets after the clear", label,
                                  30 - (drv.pkt_limit - drv.generated)));
      quiet_stream(env, d, p, 200000, label);
      env.clocks(200);
      $display("MEASURE %s: %0d packet(s) sent after the violating flit, %0d reached the far egress",
               label, drv.generated - sent_pkts, env.emon[1-d][p].packets - far0);
      snz_tb_log::check(env.emon[1-d][p].packets - far0 == drv.generated - sent_pkts,
                        $sformatf("%s: %0d packet(s) at the far egress after the clear, %0d sent", label,
                                  env.emon[1-d][p].packets - far0, drv.generated - sent_pkts));
      ing_delta = '{starts, 0, longint'(quarantine), 1, 0};
      egr_delta = '{0, 0};
      expect_counts(env, d, p, ing_base, egr_base, ing_delta, egr_delta, label);
      expect_irq(env, d, 16 + p, label);
      port_status(env, d, p, ing_state, egr_state, ing_q, egr_q);
      snz_tb_log::check(!ing_q, $sformatf("%s: quarantined after the violating flit", label));
      env.model.last_progress = snz_tb_cycle;
    end
    env.clocks(2000);
    env.stop_traffic();
    env.drain(400000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "parity_data":      parity_data(env);
      "parity_ing_ctrl":  parity_ing_ctrl(env);
      "parity_egr_ctrl":  parity_egr_ctrl(env);
      "quarantine_open":  quarantine_open(env);
      "req_skew":         req_skew(env);
      "credit_activate":  credit_activate(env);
      "deact_inflight":   deact_inflight(env);
      "egr_deact":        egr_deact(env);
      "placement":        placement(env);
      "clear_placement":  clear_placement(env);
      "no_credit":        no_credit(env);
      "credit_race":      credit_race(env);
      "cont_exhaust":     cont_exhaust(env);
      "core_reset_ports": core_reset_ports(env);
      "apb_reset_ports":  apb_reset_ports(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
