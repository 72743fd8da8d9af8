// =============================================================================
// snz_tb_env.svh
// APB agent and the two-die environment
// =============================================================================

// -----------------------------------------------------------------------------
// APB4 requester on i_pclk
// -----------------------------------------------------------------------------
class snz_tb_apb;
  virtual snz_tb_apb_if vif;
  string                name;
  int unsigned          timeout = 256;

  // Core clocks of the last access: PSEL driven high, PREADY sampled
  longint               select_cycle;
  longint               ready_cycle;

  function new(virtual snz_tb_apb_if v, string apb_name);
    vif  = v;
    name = apb_name;
    idle();
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
              output bit [31:0] rdata, output bit slverr, output bit done,
              input bit [3:0] strb = 4'hF);
    @(negedge vif.pclk);
    select_cycle = snz_tb_cycle;
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = wdata;
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = '0;
    @(negedge vif.pclk);
    vif.penable = 1'b1;
    done        = 1'b0;
    rdata       = '0;
    slverr      = 1'b0;
    for (int i = 0; i < int'(timeout); i++) begin
      @(posedge vif.pclk);
      if (vif.pready) begin
        ready_cycle = snz_tb_cycle;
        rdata  = vif.prdata;
        slverr = vif.pslverr;
        done   = 1'b1;
        break;
      end
    end
    @(negedge vif.pclk);
    idle();
    snz_tb_log::check(done, $sformatf("%s: access to 0x%03x got no PREADY in %0d clocks", name, addr, timeout));
  endtask

  task read(input bit [11:0] addr, output bit [31:0] rdata, output bit slverr);
    bit done;
    access(1'b0, addr, '0, rdata, slverr, done);
  endtask

  task write(input bit [11:0] addr, input bit [31:0] wdata, output bit slverr,
             input bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit        done;
    access(1'b1, addr, wdata, rdata, slverr, done, strb);
  endtask
endclass

// -----------------------------------------------------------------------------
// Two adapters back to back
// -----------------------------------------------------------------------------
class snz_tb_env;
  snz_tb_cfg            cfg;
  snz_tb_rng            rng;
  virtual snz_tb_die_if dif [2];
  virtual snz_tb_phy_if pif [2];
  virtual snz_tb_apb_if aif [2];
  virtual snz_tb_cxs_if ing_vif [2][4];
  virtual snz_tb_cxs_if egr_vif [2][4];

  snz_tb_cxs_driver     drv [2][4];
  snz_tb_cxs_responder  rsp [2][4];
  snz_tb_cxs_monitor    imon [2][4];
  snz_tb_cxs_monitor    emon [2][4];
  snz_tb_lane_monitor   lmon [2];
  snz_tb_apb            apb [2];
  snz_tb_model          model;
  snz_tb_scoreboard     sb;
  snz_tb_cov            cov;

  // Each way, in clocks. The defaults give an acknowledgment round trip of
  // 128 clocks, found where the retry window starts to stall under saturation.
  int unsigned          phy_delay;
  int unsigned          sb_delay    = 6;
  longint               hang_limit  = 30000;
  longint               cycle_limit = 3000000;
  longint               link_up_at;

  // A link down opens a loss event only where the test expects one, and
  // fails otherwise
  bit                   link_down_ok;
  longint               down_events [2];
  longint               down_time [2];

  function new(snz_tb_cfg c);
    cfg   = c;
    rng   = new(c.seed, 1);
    model = new(c);
    sb    = new(model);
    phy_delay = c.is_small ? 47 : 51;
    if ($value$plusargs("PHY_DELAY=%d", phy_delay)) begin
      snz_tb_log::info($sformatf("PHY delay set to %0d clocks each way", phy_delay));
    end
  endfunction

  function void build();
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) begin
        drv[d][p]       = new(cfg, ing_vif[d][p], dif[d], d, p);
        rsp[d][p]       = new(cfg, egr_vif[d][p], dif[d], d, p);
        imon[d][p]      = new(cfg, ing_vif[d][p], dif[d], d, p, 1'b0);
        emon[d][p]      = new(cfg, egr_vif[d][p], dif[d], d, p, 1'b1);
        imon[d][p].sink = model;
        emon[d][p].sink = sb;
        rsp[d][p].watch = emon[d][p];
      end
      lmon[d] = new(cfg, pif[d], dif[d], d);
      lmon[d].model = model;
      apb[d] = new(aif[d], $sformatf("die %s APB", d == 0 ? "A" : "B"));
    end
    lmon[0].partner = lmon[1];
    lmon[1].partner = lmon[0];
    phy_default();

    // Coverage sees each ingress packet on its way to the model
    cov      = new(cfg);
    cov.next = model;
    for (int d = 0; d < 2; d++) begin
      cov.lmon[d] = lmon[d];
      cov.dif[d]  = dif[d];
      cov.pif[d]  = pif[d];
      for (int p = 0; p < cfg.ports; p++) begin
        cov.ing_vif[d][p] = ing_vif[d][p];
        cov.egr_vif[d][p] = egr_vif[d][p];
        imon[d][p].sink   = cov;
      end
    end
  endfunction

  task start();
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) begin
        automatic int dd = d;
        automatic int pp = p;
        fork
          drv[dd][pp].run();
          rsp[dd][pp].run();
          imon[dd][pp].run();
          emon[dd][pp].run();
        join_none
      end
      begin
        automatic int dd = d;
        fork
          lmon[dd].run();
        join_none
      end
    end
    fork
      watchdog();
      link_watch();
    join_none
    if ($test$plusargs("COVER")) begin
      fork
        cov.run();
      join_none
    end
  endtask

  task clocks(int unsigned count);
    repeat (count) @(posedge dif[0].clk);
  endtask

  // ---------------------------------------------------------------------------
  // PHY settings
  // ---------------------------------------------------------------------------
  function void phy_default();
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < MAX_LANES; l++) pif[d].delay_bits[l] = 32 * phy_delay;
      pif[d].stuck           = '0;
      pif[d].stuck_value     = '0;
      pif[d].error_ppm       = 0;
      pif[d].error_lanes     = cfg.phys_lanes;
      pif[d].sb_delay        = sb_delay;
      pif[d].seed            = cfg.seed * 2 + d + 1;
      pif[d].errors_injected = 0;
      pif[d].ber             = 0.0;
      pif[d].flip_count      = 0;
    end
  endfunction

  function void phy_skew(int unsigned max_skew, int unsigned max_offset);
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < cfg.phys_lanes; l++) begin
        pif[d].delay_bits[l] = 32 * phy_delay + 32 * rng.range(0, max_skew) + rng.range(0, max_offset);
      end
    end
  endfunction

  // Flit error rate in parts per million of flits
  function void phy_errors(int unsigned flit_ppm);
    for (int d = 0; d < 2; d++) pif[d].error_ppm = flit_ppm / cfg.beats;
  endfunction

  // Random single-bit errors at a rate per bit on every lane of the build,
  // both directions (0 stops them)
  function void phy_ber(real rate);
    for (int d = 0; d < 2; d++) begin
      pif[d].error_lanes = cfg.phys_lanes;
      pif[d].ber         = rate;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task reset(bit phy_up = 1'b1);
    for (int d = 0; d < 2; d++) begin
      dif[d].rst_n     = 1'b0;
      dif[d].phy_ready = 1'b0;
      aif[d].presetn   = 1'b0;
    end
    clocks(16);
    for (int d = 0; d < 2; d++) begin
      dif[d].rst_n   = 1'b1;
      aif[d].presetn = 1'b1;
    end
    clocks(8);
    for (int d = 0; d < 2; d++) dif[d].phy_ready = phy_up;
  endtask

  // Link up: flits with a good CRC in both directions, every egress in RUN
  task wait_link(longint timeout);
    longint start_cycle;
    bit     up;
    start_cycle = snz_tb_cycle;
    up          = 1'b0;
    while (snz_tb_cycle - start_cycle < timeout) begin
      clocks(16);
      up = lmon[0].in_data && lmon[1].in_data;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < cfg.ports; p++) up &= rsp[d][p].ack && egr_vif[d][p].activereq;
      end
      if (up) break;
    end
    snz_tb_log::check(up, $sformatf("link not up within %0d clocks (flits A->B %0d, B->A %0d)",
                                    timeout, lmon[0].in_data, lmon[1].in_data));
    if (!up) finish();
    link_up_at = snz_tb_cycle;
    snz_tb_log::info($sformatf("link up after %0d clocks, lane map A->B %p, B->A %p",
                               snz_tb_cycle, lmon[0].used, lmon[1].used));
  endtask

  task bring_up();
    reset();
    wait_link(300000);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  function void traffic(int unsigned len_min, int unsigned len_max, int unsigned group_max,
                        int unsigned gap_pct, int unsigned gap_max);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) begin
        drv[d][p].len_min        = len_min;
        drv[d][p].len_max        = len_max;
        drv[d][p].group_pkts_max = group_max;
        drv[d][p].gap_pct        = gap_pct;
        drv[d][p].gap_max        = gap_max;
      end
    end
  endfunction

  function void backpressure(int unsigned max_credit, int unsigned grant_pct);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) begin
        rsp[d][p].max_credit = max_credit;
        rsp[d][p].grant_pct  = grant_pct;
      end
    end
  endfunction

  function void add_packets(longint count);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) drv[d][p].pkt_limit += count;
    end
    model.last_progress = snz_tb_cycle;
  endfunction

  function void stop_traffic();
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) drv[d][p].pkt_limit = drv[d][p].generated;
    end
  endfunction

  function bit drivers_busy();
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) if (drv[d][p].has_work()) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every packet sent is delivered, then the freed counts catch up
  task drain(longint timeout);
    longint start_cycle;
    start_cycle = snz_tb_cycle;
    model.last_progress = snz_tb_cycle;
    while ((drivers_busy() || model.pending() != 0) && snz_tb_cycle - start_cycle < timeout) begin
      clocks(64);
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) begin
        snz_tb_log::check(model.pending_stream(d, p) == 0 && !drv[d][p].has_work(),
                          $sformatf("%s: %0d packet(s) not delivered within %0d clocks (%0d of %0d delivered)",
                                    model.stream_name(d, p), model.pending_stream(d, p) + drv[d][p].queue.size(),
                                    timeout, model.delivered[d][p], drv[d][p].generated));
      end
    end
    clocks(8 * phy_delay + 400);
  endtask

  function void final_checks();
    for (int d = 0; d < 2; d++) begin
      if (lmon[d].fec) lmon[d].faults_final();
      snz_tb_log::info($sformatf("%s: %0d data flits, %0d idle flits, %0d replayed flits in %0d replay(s), %0d NAKs, %0d flits corrupted by the PHY, %0d random bit errors, %0d break(s) in data",
                                 lmon[d].name, lmon[d].data_new, lmon[d].idles, lmon[d].replays,
                                 lmon[d].replay_starts, lmon[d].naks, lmon[d].corrupted,
                                 pif[d].errors_injected, lmon[d].data_breaks));
      for (int p = 0; p < cfg.ports; p++) begin
        longint wire_left;
        longint egress_left;
        longint lost_total;
        wire_left   = 0;
        egress_left = 0;
        foreach (model.wire_q[d][p][i]) if (!model.wire_q[d][p][i].at_risk) wire_left++;
        foreach (model.egress_q[d][p][i]) if (!model.egress_q[d][p][i].at_risk) egress_left++;
        lost_total = model.lost[d][p] + model.egress_q[d][p].size() - egress_left;
        snz_tb_log::info($sformatf("%s: %0d packets delivered, %0d slots sent",
                                   model.stream_name(d, p), model.delivered[d][p], lmon[d].consumed[p]));
        if (model.loss_events != 0) begin
          $display("MEASURE losses %s: %0d packet(s) lost and %0d closed with ENDERROR of those in flight at %0d loss event(s), %0d dropped by an upstream reset",
                   model.stream_name(d, p), lost_total, model.truncated[d][p], model.loss_events, drv[d][p].dropped);
        end
        snz_tb_log::check(wire_left == 0,
                          $sformatf("%s: %0d packet(s) never seen on the lanes", model.stream_name(d, p), wire_left));
        snz_tb_log::check(lmon[d].consumed[p] == lmon[1-d].freed_abs[p],
                          $sformatf("%s: %0d slots sent, far freed count %0d at rest",
                                    model.stream_name(d, p), lmon[d].consumed[p], lmon[1-d].freed_abs[p]));
        snz_tb_log::check(egress_left == 0 && model.predicted[d][p]
                          == model.delivered[d][p] + lost_total + model.truncated[d][p],
                          $sformatf("%s: %0d packets predicted, %0d delivered, %0d lost, %0d closed with ENDERROR, %0d owed",
                                    model.stream_name(d, p), model.predicted[d][p], model.delivered[d][p],
                                    lost_total, model.truncated[d][p], egress_left));
        snz_tb_log::check(drv[d][p].generated == model.predicted[d][p] + drv[d][p].dropped,
                          $sformatf("%s: %0d packets generated, %0d seen whole at the ingress, %0d dropped by an upstream reset",
                                    model.stream_name(d, p), drv[d][p].generated, model.predicted[d][p],
                                    drv[d][p].dropped));
        if (model.loss_events == 0) begin
          snz_tb_log::check(drv[d][p].generated == model.delivered[d][p],
                            $sformatf("%s: %0d packets generated, %0d delivered",
                                      model.stream_name(d, p), drv[d][p].generated, model.delivered[d][p]));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Loss events and registers
  // ---------------------------------------------------------------------------
  // Packets in flight now may be lost, and both lane monitors start a new
  // session once the lanes leave the data mode
  function void loss_begin(string what);
    model.loss_begin(what);
    for (int d = 0; d < 2; d++) lmon[d].restart_pending = 1'b1;
  endfunction

  // Link down of a die: CXSDEACTHINT on every ingress of a die whose lanes
  // had carried flits. Both lane monitors then start a new session, and a
  // loss event opens where the test expects a link down.
  task link_watch();
    bit hint_prev [2];
    for (int d = 0; d < 2; d++) hint_prev[d] = 1'b0;
    forever begin
      clocks(1);
      for (int d = 0; d < 2; d++) begin
        bit hint_all;
        if (!dif[d].rst_n) begin
          hint_prev[d] = 1'b0;
          continue;
        end
        hint_all = 1'b1;
        for (int p = 0; p < cfg.ports; p++) hint_all &= ing_vif[d][p].deacthint === 1'b1;
        if (hint_all && !hint_prev[d] && lmon[d].session_data) begin
          lmon[d].session_data = 1'b0;
          down_events[d]++;
          down_time[d] = snz_tb_cycle;
          snz_tb_log::info($sformatf("die %s: link down, CXSDEACTHINT on every ingress", d == 0 ? "A" : "B"));
          for (int k = 0; k < 2; k++) lmon[k].restart_pending = 1'b1;
          if (link_down_ok && !model.loss_window) begin
            loss_begin($sformatf("link down of die %s", d == 0 ? "A" : "B"));
          end else if (!model.loss_window) begin
            snz_tb_log::fail($sformatf("die %s: link went down", d == 0 ? "A" : "B"));
          end
        end
        hint_prev[d] = hint_all;

        // A flit cut short on the lanes belongs to a link down
        if (lmon[d].cut_pending) begin
          if (model.loss_window) begin
            lmon[d].cut_pending = 1'b0;
          end else if (snz_tb_cycle - lmon[d].cut_time > 200) begin
            lmon[d].cut_pending = 1'b0;
            snz_tb_log::fail($sformatf("%s: flit of clock %0d cut short without a link down", lmon[d].name,
                                       lmon[d].cut_time));
          end
        end
      end
      model.provisional_check();
    end
  endtask

  // Link up again after a loss: flits both ways in a new session and every
  // egress in RUN. Packets that start at an ingress before then may be lost.
  task wait_relink(longint timeout, output bit up);
    longint start_cycle;
    start_cycle = snz_tb_cycle;
    up          = 1'b0;
    while (!up && snz_tb_cycle - start_cycle < timeout) begin
      clocks(16);
      model.last_progress = snz_tb_cycle;
      if (lmon[0].restart_pending || lmon[1].restart_pending) continue;
      up = lmon[0].in_data && lmon[1].in_data;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < cfg.ports; p++) up &= rsp[d][p].ack && egr_vif[d][p].activereq;
      end
    end
    snz_tb_log::check(up, $sformatf("link not up again within %0d clocks", timeout));
    model.loss_end();
    snz_tb_log::info($sformatf("link up again after %0d clocks, lane map A->B %p, B->A %p",
                               snz_tb_cycle - start_cycle, lmon[0].used, lmon[1].used));
  endtask

  // Far egress ports hold back every grant, so nothing is freed and each
  // stream can fill its far pool from the credit initialization alone. A
  // stream stops short by less than one 32-slot group.
  task check_pool_refill(string label, longint timeout);
    int unsigned saved [2][4];
    longint      start_cycle;
    bit          full;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) begin
        saved[d][p]         = rsp[d][p].grant_pct;
        rsp[d][p].grant_pct = 0;
      end
    end
    start_cycle = snz_tb_cycle;
    full        = 1'b0;
    while (!full && snz_tb_cycle - start_cycle < timeout) begin
      clocks(50);
      model.last_progress = snz_tb_cycle;
      full = 1'b1;
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < cfg.ports; p++) full &= lmon[d].max_outstanding[p] >= cfg.pool_slots - 31;
      end
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) begin
        $display("MEASURE %s %s: far pool filled to %0d of %0d slots after the link came back",
                 label, model.stream_name(d, p), lmon[d].max_outstanding[p], cfg.pool_slots);
        snz_tb_log::check(lmon[d].max_outstanding[p] >= cfg.pool_slots - 31,
                          $sformatf("%s %s: far pool took only %0d of %0d slots in %0d clocks after the link came back",
                                    label, model.stream_name(d, p), lmon[d].max_outstanding[p],
                                    cfg.pool_slots, timeout));
        rsp[d][p].grant_pct = saved[d][p];
      end
    end
  endtask

  // Port counters of one die: dropped packets at each ingress, and packets
  // closed with ENDERROR at each egress
  task read_port_counters(int unsigned d, output longint dropped [4], output longint closed [4]);
    bit [31:0] value;
    for (int p = 0; p < 4; p++) begin
      dropped[p] = 0;
      closed[p]  = 0;
    end
    for (int p = 0; p < cfg.ports; p++) begin
      read_reg(d, 12'(12'h200 + 12'h020 * p), value);
      dropped[p] = value;
      read_reg(d, 12'(12'h300 + 12'h010 * p), value);
      closed[p] = value;
    end
  endtask

  // Quarantine entry or clear of ingress p on die d. A packet open on the
  // pins is ended by one end-error slot, and otherwise an open group ends on
  // its last queued slot.
  function void ingress_close(int unsigned d, int unsigned p, string what);
    imon[d][p].close_open();
    model.seal_group(d, p, what);
  endfunction

  // A quarantine clear is a port reset, and the upstream is reset with it,
  // so it drops the packet it had partly sent
  function void port_reset(int unsigned d, int unsigned p);
    string what;
    what = $sformatf("quarantine_clear of die %s port %0d", d == 0 ? "A" : "B", p);
    ingress_close(d, p, what);
    drv[d][p].cur = null;
  endfunction

  // A write that meets the first PCLK cycles after a core reset may end with
  // PSLVERR and is then repeated. A quarantine clear is passed to the model
  // before the write, because the port acts on it and the closed packet can
  // reach the lanes before PREADY.
  task write_reg(int unsigned d, bit [11:0] addr, bit [31:0] value);
    bit slverr;
    if (addr == 12'h020) begin
      for (int p = 0; p < cfg.ports; p++) if (value[4+p]) port_reset(d, p);
    end
    slverr = 1'b1;
    for (int i = 0; i < 4 && slverr; i++) apb[d].write(addr, value, slverr);
    snz_tb_log::check(!slverr, $sformatf("%s: write of %08x to 0x%03x ended with PSLVERR", apb[d].name, value, addr));
  endtask

  task read_reg(int unsigned d, bit [11:0] addr, output bit [31:0] value);
    bit slverr;
    slverr = 1'b1;
    for (int i = 0; i < 4 && slverr; i++) apb[d].read(addr, value, slverr);
    snz_tb_log::check(!slverr, $sformatf("%s: read of 0x%03x ended with PSLVERR", apb[d].name, addr));
  endtask

  // PORT_CTRL cont_mode, written while every egress port is still in STOP
  task set_cont_mode(bit [3:0] ports_mask);
    bit [31:0] value;
    for (int d = 0; d < 2; d++) begin
      write_reg(d, 12'h020, {20'b0, ports_mask, 8'b0});
      for (int p = 0; p < cfg.ports; p++) begin
        snz_tb_log::check(!egr_vif[d][p].activereq && !egr_vif[d][p].activeack,
                          $sformatf("die %0d egress %0d: not in STOP when cont_mode was written", d, p));
      end
      read_reg(d, 12'h020, value);
      snz_tb_log::check(value[11:8] == ports_mask,
                        $sformatf("%s: PORT_CTRL reads %08x after writing cont_mode %h", apb[d].name, value, ports_mask));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Hang and run-time limits
  // ---------------------------------------------------------------------------
  task watchdog();
    forever begin
      clocks(1000);
      if ((drivers_busy() || model.pending() != 0) && snz_tb_cycle - model.last_progress > hang_limit) begin
        snz_tb_log::fail($sformatf("hang: no packet delivered for %0d clocks, %0d expected",
                                   snz_tb_cycle - model.last_progress, model.pending()));
        finish();
      end
      if (snz_tb_cycle > cycle_limit) begin
        snz_tb_log::fail($sformatf("run-time limit of %0d clocks reached", cycle_limit));
        finish();
      end
    end
  endtask

  function void finish();
    snz_tb_log::info($sformatf("stimulus: %0d ingress packets, %0d bytes, hash %08h, first packet %s",
                               model.stimulus_packets, model.stimulus_bytes, model.stimulus_hash,
                               model.first_packet));
    snz_tb_log::summary();
    if (snz_tb_log::failed != 0) $fatal(1, "%0d check(s) failed", snz_tb_log::failed);
    $finish;
  endfunction
endclass
