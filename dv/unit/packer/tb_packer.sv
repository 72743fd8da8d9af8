// =============================================================================
// tb_packer.sv
// Unit testbench of the slot packer
// =============================================================================

module tb_packer;
  import snz_pkg::*;
  import tb_packer_pkg::*;

  parameter bit          SMALL      = 1'b0;
  parameter int unsigned SLOT_LIMIT = PAYLOAD_SLOTS;

  localparam int unsigned NUM_PORTS   = cfg_num_ports(SMALL);
  localparam int unsigned QUEUE_SLOTS = cfg_queue_slots(SMALL);
  localparam int unsigned BEATS       = cfg_beats(SMALL);
  localparam int unsigned CXS_SLOTS   = cfg_cxs_data_w(SMALL) / SLOT_W;
  localparam int unsigned POOL_SLOTS  = cfg_pool_slots(SMALL);
  localparam int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1);
  localparam int unsigned VIEW_SLOTS  = 2 * PAYLOAD_SLOTS;
  localparam int unsigned AVAIL_N     = 2 * PAYLOAD_SLOTS - 1 + MAX_GROUP_SLOTS;
  localparam int unsigned DRAIN_LIMIT = 6000;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  slot_t [NUM_PORTS-1:0][VIEW_SLOTS-1:0]       q_slots;
  logic [NUM_PORTS-1:0][COUNT_W-1:0]           q_count;
  logic [NUM_PORTS-1:0][AVAIL_N:1]             q_avail;
  logic [NUM_PORTS-1:0][PAYLOAD_SLOTS:0]       q_grp_valid;
  logic [NUM_PORTS-1:0][PAYLOAD_SLOTS:0][GROUP_LEN_W-1:0] q_grp_len;
  logic [NUM_PORTS-1:0][TAKE_W-1:0]            q_take;
  logic                                        link_active;
  logic                                        credit_init;
  logic [MAX_STREAMS-1:0][FREED_W-1:0]         far_pool;
  logic                                        far_valid;
  logic [MAX_STREAMS-1:0][FREED_W-1:0]         far_freed;
  logic [NUM_PORTS-1:0][QUANTUM_W-1:0]         quantum;
  logic                                        pay_valid;
  payload_t                                    pay;
  logic                                        pay_ready;

  snz_packer #(
    .NUM_PORTS   (NUM_PORTS),
    .QUEUE_SLOTS (QUEUE_SLOTS),
    .SLOT_LIMIT  (SLOT_LIMIT)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_q_slots     (q_slots),
    .i_q_count     (q_count),
    .i_q_avail     (q_avail),
    .i_q_grp_valid (q_grp_valid),
    .i_q_grp_len   (q_grp_len),
    .o_q_take      (q_take),
    .i_link_active (link_active),
    .i_credit_init (credit_init),
    .i_far_pool    (far_pool),
    .i_far_valid   (far_valid),
    .i_far_freed   (far_freed),
    .i_quantum     (quantum),
    .o_pay_valid   (pay_valid),
    .o_pay         (pay),
    .i_pay_ready   (pay_ready)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Clock-edge bridge between the environment and the pins
  // ---------------------------------------------------------------------------
  packer_env env;
  bit        running;

  always @(posedge clk) begin
    int unsigned take[MAX_STREAMS];
    int unsigned count_seen[MAX_STREAMS];
    if ((env != null) && (env.cfg != null)) begin
      foreach (take[p]) begin
        take[p]       = (p < NUM_PORTS) ? int'(q_take[p]) : 0;
        count_seen[p] = (p < NUM_PORTS) ? int'(q_count[p]) : 0;
      end
      if (running) begin
        env.step(take, count_seen, pay_valid, pay);
      end
      drive();
    end
  end

  // Queue views as registered outputs, still holding the take in flight;
  // slots past the count and unknown group lengths carry junk
  task automatic drive();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int size;
      size = env.ports[p].queue.size();
      for (int j = 0; j < VIEW_SLOTS; j++) begin
        slot_t slot;
        if (j < size) begin
          slot = env.ports[p].queue[j];
        end else begin
          slot = {$urandom, $urandom, $urandom, $urandom, $urandom};
        end
        q_slots[p][j] <= slot;
      end
      for (int v = 1; v <= AVAIL_N; v++) q_avail[p][v] <= size >= v;
      for (int k = 0; k <= PAYLOAD_SLOTS; k++) begin
        int length;
        length = env.ports[p].group_len_from(k);
        q_grp_valid[p][k] <= length != 0;
        q_grp_len[p][k]   <= (length != 0) ? GROUP_LEN_W'(length) : GROUP_LEN_W'($urandom);
      end
      q_count[p]     <= COUNT_W'(size);
      quantum[p]     <= QUANTUM_W'(env.quantum[p]);
    end
    for (int s = 0; s < MAX_STREAMS; s++) begin
      far_pool[s]  <= FREED_W'(env.cfg.pool[s]);
      far_freed[s] <= FREED_W'(env.far_freed[s]);
    end
    link_active <= env.link_active;
    credit_init <= env.credit_init;
    far_valid   <= env.far_valid;
    pay_ready   <= env.pay_ready;
  endtask

  // ---------------------------------------------------------------------------
  // Scenario runner
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  task automatic run(scenario_cfg cfg);
    int unsigned waited;
    rst_n       = 1'b0;
    running     = 1'b0;
    env.start(cfg);
    repeat (4) @(posedge clk);
    rst_n   <= 1'b1;
    running = 1'b1;
    repeat (cfg.cycles) @(posedge clk);
    env.arrivals_on = 1'b0;
    waited = 0;
    while (!env.drained() && (waited < DRAIN_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    running = 1'b0;
    env.finish();
    if (env.errors == 0) begin
      passed++;
      $display("PASS [%s] %0d flits, %0d slots delivered, %0d lost at link down", cfg.name,
               env.data_flits, env.total_delivered(), env.total_lost());
    end else begin
      failed++;
      $display("FAIL [%s] %0d errors", cfg.name, env.errors);
    end
  endtask

  function automatic scenario_cfg saturated(string name, int unsigned group_min,
                                            int unsigned group_max, int unsigned packet_min,
                                            int unsigned packet_max);
    scenario_cfg cfg;
    cfg            = new(name);
    cfg.push_max   = CXS_SLOTS;
    cfg.group_min  = group_min;
    cfg.group_max  = group_max;
    cfg.packet_min = packet_min;
    cfg.packet_max = packet_max;
    foreach (cfg.pool[s]) cfg.pool[s] = POOL_SLOTS;
    return cfg;
  endfunction

  // Every queue kept full at unequal quanta, shares measured
  function automatic scenario_cfg unequal(string name);
    scenario_cfg cfg;
    cfg              = saturated(name, 1, 32, 1, 32);
    cfg.push_max     = PAYLOAD_SLOTS;
    cfg.measure_fair = 1'b1;
    cfg.quantum[0]   = 16;
    cfg.quantum[1]   = 48;
    cfg.quantum[2]   = 32;
    cfg.quantum[3]   = 64;
    return cfg;
  endfunction

  initial begin
    scenario_cfg cfg;
    env     = new(NUM_PORTS, QUEUE_SLOTS, BEATS, SLOT_LIMIT);
    passed  = 0;
    failed  = 0;
    running = 1'b0;
    rst_n   = 1'b0;
    $display("tb_packer: %s build, %0d ports, %0d payload slots per flit",
             SMALL ? "small" : "large", NUM_PORTS, SLOT_LIMIT);

    // Idle-link latency of one slot
    cfg           = saturated("latency", 1, 1, 1, 1);
    cfg.push_prob = 0;
    cfg.cycles    = 100;
    cfg.probe_at  = 50;
    run(cfg);

    // Saturation with 64-byte packets, one group per packet
    cfg              = saturated("fill_64B", 4, 4, 4, 4);
    cfg.cycles       = 8000;
    cfg.measure_fill = 1'b1;
    cfg.fill_min     = 0.994;
    run(cfg);

    // Saturation with packets of 4 to 512 bytes, one group per packet
    cfg              = saturated("fill_4_512B", 1, 32, 32, 32);
    cfg.cycles       = 8000;
    cfg.measure_fill = 1'b1;
    cfg.fill_min     = 0.994;
    run(cfg);

    // Groups of 32 slots spilling across flits
    cfg              = saturated("long_groups", 32, 32, 1, 32);
    cfg.cycles       = 4000;
    cfg.measure_fill = 1'b1;
    cfg.fill_min     = 0.0;
    run(cfg);

    // Unequal quanta with every queue kept full
    cfg        = unequal("fairness");
    cfg.cycles = 20000;
    cfg.warmup = 1000;
    run(cfg);

    // Remote pools barely above one group, slow returns
    cfg                = saturated("credit_starved", 1, 32, 1, 32);
    cfg.cycles         = 6000;
    cfg.free_delay_min = 20;
    cfg.free_delay_max = 400;
    cfg.far_period     = 3;
    foreach (cfg.pool[s]) cfg.pool[s] = 32 + s * 3;
    run(cfg);

    // Queued data and loaded credits while the link is still down
    cfg              = saturated("held_down", 1, 32, 1, 32);
    cfg.cycles       = 2000;
    cfg.down_clocks  = 60;
    cfg.init_lead    = 50;
    cfg.arrive_down  = 1'b1;
    cfg.link_flaps   = 1'b1;
    run(cfg);

    // Heavy backpressure from the link layer
    cfg            = saturated("backpressure", 1, 32, 1, 8);
    cfg.cycles     = 4000;
    cfg.ready_prob = 15;
    run(cfg);

    // Half the ports silent
    cfg              = saturated("idle_ports", 1, 20, 1, 20);
    cfg.cycles       = 3000;
    cfg.active_ports = 4'b0101;
    run(cfg);

    // Random traffic, readiness, returns, quanta and link flaps
    for (int k = 0; k < 4; k++) begin
      cfg                = saturated($sformatf("random_%0d", k), 1, 32, 1, 32);
      cfg.cycles         = 10000;
      cfg.push_max       = 1 + ($urandom % PAYLOAD_SLOTS);
      cfg.push_prob      = 20 + ($urandom % 81);
      cfg.ready_prob     = 30 + ($urandom % 71);
      cfg.far_period     = 1 + ($urandom % 8);
      cfg.free_delay_min = $urandom % 50;
      cfg.free_delay_max = cfg.free_delay_min + ($urandom % 300);
      cfg.link_flaps     = 1'b1;
      foreach (cfg.quantum[p]) cfg.quantum[p] = 1 + ($urandom % 64);
      foreach (cfg.pool[s]) cfg.pool[s] = 32 + ($urandom % (POOL_SLOTS - 31));
      run(cfg);
    end

    // Quanta rewritten at random clocks under the traffic of the fairness
    // scenario, then shares measured at the quanta of that scenario
    cfg               = unequal("quantum_writes");
    cfg.cycles        = 24000;
    cfg.rewrite_until = 8000;
    cfg.warmup        = 9000;
    run(cfg);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_packer: %0d scenarios failed", failed);
    $finish;
  end

endmodule
