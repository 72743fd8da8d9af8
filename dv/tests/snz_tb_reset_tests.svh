// =============================================================================
// snz_tb_reset_tests.svh
// Short core resets with the link active
// =============================================================================

class snz_tb_reset_tests;

  localparam bit [11:0] ID              = 12'h000;
  localparam bit [11:0] IRQ_STATUS      = 12'h050;
  localparam bit [11:0] IRQ_ENABLE      = 12'h054;
  localparam bit [31:0] ID_VALUE        = 32'h534E_5A44;
  localparam bit [3:0]  STATE_ACTIVE    = 4'd6;

  static function string die_name(int unsigned d);
    return d == 0 ? "A" : "B";
  endfunction

  // Core reset pin of one die low for a whole number of clocks. Applied and
  // released with a nonblocking update on a clock edge, so that the adapter,
  // the CXS agents and the monitors see the same clocks in reset. After a
  // single clock the CXS agents stay in reset one clock more, because the
  // adapter outputs still show the state from before the reset then.
  static task pulse_reset(snz_tb_env env, int unsigned d, int unsigned length, string label);
    @(posedge env.dif[d].clk);
    env.dif[d].rst_n <= 1'b0;
    env.loss_begin(label);
    repeat (length) @(posedge env.dif[d].clk);
    env.dif[d].rst_n <= 1'b1;
    if (length == 1) begin
      automatic virtual snz_tb_die_if held = env.dif[d];
      held.cxs_hold <= 1'b1;
      fork
        begin
          @(posedge held.clk);
          held.cxs_hold <= 1'b0;
        end
      join_none
    end
  endtask

  // Link in use again: both sides ACTIVE in LINK_STATUS terms, flits with a
  // good CRC both ways in a new session and every egress in RUN
  static function bit link_in_use(snz_tb_env env);
    bit up;
    if (env.lmon[0].restart_pending || env.lmon[1].restart_pending) return 1'b0;
    up = env.lmon[0].in_data && env.lmon[1].in_data;
    for (int d = 0; d < 2; d++) begin
      up &= env.dif[d].rst_n === 1'b1 && env.dif[d].link_state == STATE_ACTIVE;
      for (int p = 0; p < env.cfg.ports; p++) up &= env.rsp[d][p].ack && env.egr_vif[d][p].activereq;
    end
    return up;
  endfunction

  // Clocks until the link is in use, polled every clock, or -1 at the limit
  static task wait_in_use(snz_tb_env env, longint limit, output longint clocks);
    longint start_cycle;
    start_cycle = snz_tb_cycle;
    clocks      = -1;
    while (snz_tb_cycle - start_cycle < limit) begin
      env.clocks(1);
      env.model.last_progress = snz_tb_cycle;
      if (link_in_use(env)) begin
        clocks = snz_tb_cycle - start_cycle;
        break;
      end
    end
  endtask

  // Every stream carries count packets and each one arrives whole and once
  static task send_and_check(snz_tb_env env, int unsigned count, string label);
    longint delivered0 [2][4];
    longint generated0 [2][4];
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        delivered0[d][p] = env.model.delivered[d][p];
        generated0[d][p] = env.drv[d][p].generated;
      end
    end
    env.add_packets(count);
    env.drain(100000);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        longint sent;
        longint got;
        sent = env.drv[d][p].generated - generated0[d][p];
        got  = env.model.delivered[d][p] - delivered0[d][p];
        snz_tb_log::check(sent == count && got == count,
                          $sformatf("%s %s: %0d packet(s) generated and %0d delivered, expected %0d of each",
                                    label, env.model.stream_name(d, p), sent, got, count));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Core resets of 1 to 4 clocks with the link ACTIVE
  // ---------------------------------------------------------------------------
  // Eight rounds, each length on an idle link and in mid-traffic, on die A
  // for some and die B for others. The attached CXS agents follow the reset
  // pin. Every round checks that the far die takes the link down, that an
  // APB access either meets the reset or starts in the first PCLK cycle
  // after it, and that the link trains again and carries traffic. Packets in
  // flight at a reset in traffic may be lost, and every packet started after
  // the link is back must arrive whole, once and in order. Any assertion
  // fails the run.
  static task short_core_reset(snz_tb_env env);
    longint relink_limit = 100000;
    longint max_relink;
    env.bring_up();
    max_relink = 0;

    for (int round = 0; round < 8; round++) begin
      int unsigned length;
      int unsigned victim;
      int unsigned other;
      bit          in_traffic;
      bit          apb_overlap;
      string       where;
      string       label;
      longint      downs0;
      longint      delivered0 [2][4];
      longint      relink;
      bit [31:0]   rdata;
      bit          slverr;
      bit          done;

      length      = round % 4 + 1;
      in_traffic  = round >= 4;
      victim      = ((round / 2) % 2) ^ (round / 4);
      other       = 1 - victim;
      apb_overlap = (round + round / 4) % 2 == 1;
      where       = "on an idle link";
      if (in_traffic) where = "in mid-traffic";
      label       = $sformatf("short_core_reset round %0d: %0d-clock core reset of die %s %s", round, length,
                              die_name(victim), where);
      snz_tb_log::info(label);

      // Idle link, or a few thousand clocks into traffic on every stream
      if (in_traffic) begin
        env.traffic(4, 512, 2, 10, 8);
        env.add_packets(64'd1_000_000_000);
        env.clocks(env.rng.range(1500, 4000));
      end else begin
        env.clocks(env.rng.range(200, 600));
      end
      for (int d = 0; d < 2; d++) begin
        for (int p = 0; p < env.cfg.ports; p++) delivered0[d][p] = env.model.delivered[d][p];
      end
      downs0 = env.down_events[other];

      if (apb_overlap) begin
        // ID read of the reset die with the reset landing inside it: it
        // completes, either normally or with PSLVERR
        fork
          env.apb[victim].access(1'b0, ID, '0, rdata, slverr, done);
          begin
            env.clocks(env.rng.range(0, 24));
            pulse_reset(env, victim, length, label);
          end
        join
        snz_tb_log::check(done && (slverr || rdata == ID_VALUE),
                          $sformatf("%s: ID read met by the reset gives %08x without PSLVERR", label, rdata));
      end else begin
        // IRQ_ENABLE written in the first PCLK cycle after the reset pin
        // rises completes normally and is kept
        pulse_reset(env, victim, length, label);
        env.apb[victim].access(1'b1, IRQ_ENABLE, 32'h0000_0001, rdata, slverr, done);
        snz_tb_log::check(done && !slverr,
                          $sformatf("%s: IRQ_ENABLE write in the first PCLK cycle after the reset ended with PSLVERR",
                                    label));
        env.apb[victim].access(1'b0, ID, '0, rdata, slverr, done);
        snz_tb_log::check(done && !slverr && rdata == ID_VALUE,
                          $sformatf("%s: ID read right after the reset gives %08x, PSLVERR %0d", label, rdata, slverr));
      end

      // The link comes back and the far die has seen it go down
      wait_in_use(env, relink_limit, relink);
      env.model.loss_end();
      snz_tb_log::check(relink >= 0, $sformatf("%s: link not in use again within %0d clocks", label, relink_limit));
      if (relink < 0) return;
      if (relink > max_relink) max_relink = relink;
      snz_tb_log::info($sformatf("%s: link in use again %0d clocks later", label, relink));
      snz_tb_log::check(env.down_events[other] == downs0 + 1,
                        $sformatf("%s: die %s took the link down %0d time(s), expected once", label,
                                  die_name(other), env.down_events[other] - downs0));

      if (!apb_overlap) begin
        bit [31:0] status;
        env.read_reg(victim, IRQ_ENABLE, rdata);
        snz_tb_log::check(rdata == 32'h0000_0001,
                          $sformatf("%s: IRQ_ENABLE reads %08x after the link is back, 00000001 written", label, rdata));
        env.read_reg(victim, IRQ_STATUS, status);
        snz_tb_log::check(status[0] && env.dif[victim].irq === 1'b1,
                          $sformatf("%s: IRQ_STATUS %08x and o_irq %b after the link came back with link_up enabled",
                                    label, status, env.dif[victim].irq));
        env.write_reg(victim, IRQ_ENABLE, 32'h0);
        env.write_reg(victim, IRQ_STATUS, 32'hFFFF_FFFF);
      end

      // Traffic after the link is back
      if (in_traffic) begin
        env.clocks(3000);
        env.stop_traffic();
        env.drain(300000);
        for (int d = 0; d < 2; d++) begin
          for (int p = 0; p < env.cfg.ports; p++) begin
            snz_tb_log::check(env.model.delivered[d][p] > delivered0[d][p],
                              $sformatf("%s %s: nothing delivered after the link came back", label,
                                        env.model.stream_name(d, p)));
          end
        end
      end else begin
        env.traffic(4, 512, 1, 0, 0);
        send_and_check(env, 12, label);
      end
    end
    $display("MEASURE short_core_reset: link in use again at most %0d clocks after a short core reset", max_relink);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "short_core_reset":  short_core_reset(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
