// =============================================================================
// tb_packer_pkg.sv
// Packer testbench models, scoreboard and environment
// =============================================================================

package tb_packer_pkg;
  import snz_pkg::*;

  localparam int unsigned FAR_MOD = 1 << FREED_W;

  // ---------------------------------------------------------------------------
  // Scenario settings
  // ---------------------------------------------------------------------------
  class scenario_cfg;
    string       name;
    int unsigned cycles         = 4000;
    int unsigned warmup         = 400;
    int unsigned push_max       = 4;
    int unsigned push_prob      = 100;
    int unsigned group_min      = 1;
    int unsigned group_max      = 32;
    int unsigned packet_min     = 1;
    int unsigned packet_max     = 32;
    int unsigned active_ports   = 4'hF;
    int unsigned pool[MAX_STREAMS];
    int unsigned free_delay_min = 100;
    int unsigned free_delay_max = 160;
    int unsigned far_period     = 1;
    int unsigned ready_prob     = 100;
    int          probe_at       = -1;
    int unsigned down_clocks    = 4;
    int unsigned init_lead      = 2;
    bit          arrive_down    = 1'b0;
    int unsigned quantum[MAX_STREAMS];
    int unsigned rewrite_until  = 0;
    int unsigned rewrite_gap    = 40;
    bit          link_flaps     = 1'b0;
    bit          measure_fill   = 1'b0;
    real         fill_min       = 0.0;
    bit          measure_fair   = 1'b0;
    real         fair_tolerance = 0.10;

    function new(string name_in);
      name = name_in;
      foreach (pool[s]) pool[s] = 1024;
      foreach (quantum[p]) quantum[p] = 32;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Slot identity carried in the slot data
  // ---------------------------------------------------------------------------
  function automatic logic [SLOT_W-1:0] slot_data(int unsigned port, int unsigned seq,
                                                  int unsigned group_len, int unsigned index,
                                                  int unsigned group_id);
    logic [SLOT_W-1:0] data;
    data          = '0;
    data[31:0]    = seq;
    data[35:32]   = 4'(port);
    data[47:40]   = 8'(group_len);
    data[55:48]   = 8'(index);
    data[87:64]   = 24'(group_id);
    data[127:96]  = (seq * 32'h9E37_79B1) ^ {28'h0, 4'(port)};
    return data;
  endfunction

  function automatic int unsigned data_group_len(logic [SLOT_W-1:0] data);
    return int'(data[47:40]);
  endfunction

  function automatic int unsigned data_index(logic [SLOT_W-1:0] data);
    return int'(data[55:48]);
  endfunction

  // ---------------------------------------------------------------------------
  // Ingress queue of one port
  // ---------------------------------------------------------------------------
  class port_model;
    int unsigned id;
    int unsigned capacity;
    slot_t       queue[$];
    slot_t       pending[$];
    int unsigned next_seq;
    int unsigned group_id;
    longint      pushed;

    function new(int unsigned id_in, int unsigned capacity_in);
      id       = id_in;
      capacity = capacity_in;
    endfunction

    function void clear();
      queue.delete();
      pending.delete();
    endfunction

    // One group of packets, tags as the ingress would write them
    function void make_group(scenario_cfg cfg);
      int unsigned length;
      int unsigned packet_left;
      logic [PRCLTYPE_W-1:0] prcltype;
      length      = cfg.group_min + ($urandom % (cfg.group_max - cfg.group_min + 1));
      packet_left = 0;
      prcltype    = '0;
      for (int unsigned i = 0; i < length; i++) begin
        slot_t slot;
        slot = '0;
        if (packet_left == 0) begin
          packet_left = cfg.packet_min + ($urandom % (cfg.packet_max - cfg.packet_min + 1));
          prcltype    = PRCLTYPE_W'($urandom);
          slot.tag.pkt_start = 1'b1;
        end
        if ((packet_left == 1) || (i == length - 1)) begin
          slot.tag.pkt_end   = 1'b1;
          slot.tag.end_ptr   = END_PTR_W'($urandom);
          slot.tag.end_error = ($urandom % 16) == 0;
          packet_left        = 1;
        end
        slot.tag.prcltype  = prcltype;
        slot.tag.group_end = (i == length - 1);
        slot.data          = slot_data(id, next_seq, length, i, group_id);
        next_seq++;
        packet_left--;
        pending.push_back(slot);
      end
      group_id++;
    endfunction

    function void arrive(scenario_cfg cfg, int unsigned count);
      for (int unsigned i = 0; i < count; i++) begin
        if (queue.size() >= capacity) break;
        if (pending.size() == 0) make_group(cfg);
        queue.push_back(pending.pop_front());
        pushed++;
      end
    endfunction

    // Finish the group being written so the queue can drain
    function void close_group();
      while ((pending.size() != 0) && (data_index(pending[0].data) != 0)
             && (queue.size() < capacity)) begin
        queue.push_back(pending.pop_front());
        pushed++;
      end
    endfunction

    // Slots left in the group holding queue slot k, 0 when its end is not queued
    function int group_len_from(int k);
      for (int i = k; i < queue.size(); i++) begin
        if (queue[i].tag.group_end) return i - k + 1;
      end
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Far receive pool of one stream
  // ---------------------------------------------------------------------------
  class far_model;
    int unsigned pool;
    longint      received;
    longint      freed;
    longint      release_at[$];

    function void reset(int unsigned pool_in);
      pool     = pool_in;
      received = 0;
      freed    = 0;
      release_at.delete();
    endfunction

    function void receive(longint now, int unsigned delay);
      received++;
      release_at.push_back(now + delay);
    endfunction

    function void tick(longint now);
      while ((release_at.size() != 0) && (release_at[0] <= now)) begin
        void'(release_at.pop_front());
        freed++;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Environment: models, checks and measurements
  // ---------------------------------------------------------------------------
  class packer_env;
    int unsigned  num_ports;
    int unsigned  queue_slots;
    int unsigned  beats;
    int unsigned  slot_limit;
    scenario_cfg  cfg;
    port_model    ports[MAX_STREAMS];
    far_model     far[MAX_STREAMS];
    slot_t        in_flight[MAX_STREAMS][$];
    longint       charged[MAX_STREAMS];
    longint       cycle;
    int           errors;
    bit           arrivals_on;

    // Wire state
    int           open_stream;
    bit           held_valid;
    payload_t     held_pay;

    // The packer view one clock back: queue count, take then in flight, freed
    // slots and link state, against which the take now popping was chosen
    int unsigned  count_prev[MAX_STREAMS];
    int unsigned  take_prev[MAX_STREAMS];
    longint       freed_prev[MAX_STREAMS];
    bit           link_prev;

    // Drive values
    bit           link_active;
    bit           credit_init;
    bit           pay_ready;
    bit           far_valid;
    int unsigned  far_freed[MAX_STREAMS];
    int unsigned  down_timer;
    int unsigned  quantum[MAX_STREAMS];
    int unsigned  rewrite_timer;

    // Measurements
    longint       flit_cycles;
    longint       full_flits;
    longint       data_flits;
    longint       port_slots[MAX_STREAMS];
    longint       delivered[MAX_STREAMS];
    longint       lost[MAX_STREAMS];
    int           probe_cycle;
    int           probe_latency;

    function new(int unsigned num_ports_in, int unsigned queue_slots_in, int unsigned beats_in,
                 int unsigned slot_limit_in);
      num_ports   = num_ports_in;
      queue_slots = queue_slots_in;
      beats       = beats_in;
      slot_limit  = slot_limit_in;
      for (int p = 0; p < MAX_STREAMS; p++) begin
        ports[p] = new(p, queue_slots);
        far[p]   = new();
      end
    endfunction

    function void error(string message);
      errors++;
      if (errors <= 10) $display("ERROR [%s] cycle %0d: %s", cfg.name, cycle, message);
    endfunction

    function void start(scenario_cfg cfg_in);
      cfg         = cfg_in;
      errors      = 0;
      cycle       = 0;
      arrivals_on = 1'b1;
      open_stream = -1;
      held_valid  = 1'b0;
      link_prev   = 1'b0;
      link_active = 1'b0;
      credit_init = 1'b0;
      pay_ready   = 1'b0;
      far_valid   = 1'b0;
      down_timer  = cfg.down_clocks;
      quantum     = cfg.quantum;
      flit_cycles = 0;
      full_flits  = 0;
      data_flits  = 0;
      probe_cycle   = -1;
      probe_latency = -1;
      rewrite_timer = 0;
      for (int p = 0; p < MAX_STREAMS; p++) begin
        ports[p].clear();
        in_flight[p].delete();
        far[p].reset(cfg.pool[p]);
        charged[p]    = 0;
        far_freed[p]  = 0;
        count_prev[p] = 0;
        take_prev[p]  = 0;
        freed_prev[p] = 0;
        port_slots[p] = 0;
        delivered[p]  = 0;
        lost[p]       = 0;
        ports[p].pushed = 0;
      end
    endfunction

    function bit measuring();
      return arrivals_on && (cycle >= cfg.warmup);
    endfunction

    // Takes sampled at the clock edge. A take leaves the packer one clock
    // after it was chosen, so it is checked against the view of that clock:
    // the count then, less the take then in flight. A take that meets the
    // first clock of a link down is dropped with the queue. The takes of one
    // clock fill one flit, so together they stay within the slot limit.
    function void check_takes(int unsigned take[MAX_STREAMS], int unsigned count_seen[MAX_STREAMS]);
      int unsigned take_sum;
      take_sum = 0;
      for (int p = 0; p < num_ports; p++) take_sum += take[p];
      if (take_sum > slot_limit) begin
        error($sformatf("takes of %0d slots in one clock, limit %0d", take_sum, slot_limit));
      end
      for (int p = 0; p < num_ports; p++) begin
        int unsigned seen;
        seen = count_prev[p] - take_prev[p];
        if (take[p] != 0) begin
          if (!link_prev) error($sformatf("port %0d take %0d chosen with the link inactive", p, take[p]));
          if (take[p] > slot_limit) error($sformatf("port %0d take %0d above %0d", p, take[p], slot_limit));
        end
        if ((take[p] != 0) && link_active) begin
          if (take[p] > count_seen[p]) begin
            error($sformatf("port %0d take %0d above count %0d", p, take[p], count_seen[p]));
          end
          if (take[p] > seen) begin
            error($sformatf("port %0d take %0d above the %0d slots it saw", p, take[p], seen));
          end else begin
            for (int unsigned k = 0; k < take[p]; k++) begin
              slot_t slot;
              slot = ports[p].queue[k];
              if (data_index(slot.data) == 0) begin
                int unsigned length;
                length = data_group_len(slot.data);
                if (k + length > seen) begin
                  error($sformatf("port %0d group started before it was whole", p));
                end
                charged[p] += length;
                if (charged[p] - freed_prev[p] > far[p].pool) begin
                  error($sformatf("stream %0d group of %0d started without credit (%0d used of %0d)",
                                  p, length, charged[p] - freed_prev[p], far[p].pool));
                end
              end
            end
            for (int unsigned k = 0; k < take[p]; k++) begin
              in_flight[p].push_back(ports[p].queue.pop_front());
            end
          end
        end
        count_prev[p] = count_seen[p];
        take_prev[p]  = link_active ? take[p] : 0;
        freed_prev[p] = far[p].freed;
      end
      link_prev = link_active;
    endfunction

    // Payload accepted by the link layer
    function void check_payload(payload_t pay);
      int          count;
      bit          seen[MAX_STREAMS];
      int          last_stream;
      count       = int'(pay.slot_count);
      last_stream = -1;
      foreach (seen[s]) seen[s] = 1'b0;
      data_flits++;
      if ((count < 1) || (count > int'(slot_limit))) begin
        error($sformatf("slot count %0d, limit %0d", count, slot_limit));
        return;
      end
      for (int i = count; i < PAYLOAD_SLOTS; i++) begin
        if ((pay.slots[i] != '0) || (pay.slot_map[i] != '0)) error($sformatf("unused slot %0d not zero", i));
      end
      for (int i = 0; i < count; i++) begin
        int    s;
        slot_t expect_slot;
        s = int'(pay.slot_map[i].stream);
        if (s >= int'(num_ports)) begin
          error($sformatf("slot %0d names stream %0d", i, s));
          continue;
        end
        if (s != last_stream) begin
          if (seen[s]) error($sformatf("stream %0d has two runs in one flit", s));
          seen[s] = 1'b1;
        end
        last_stream = s;
        if ((open_stream >= 0) && (s != open_stream)) begin
          error($sformatf("stream %0d slot inside an open group of stream %0d", s, open_stream));
        end
        if (in_flight[s].size() == 0) begin
          error($sformatf("stream %0d slot that was never taken", s));
          continue;
        end
        expect_slot = in_flight[s].pop_front();
        if ((pay.slots[i] != expect_slot.data) || (pay.slot_map[i].tag != expect_slot.tag)) begin
          error($sformatf("stream %0d slot %0d out of order or corrupt: seq %0d, expected %0d",
                          s, i, pay.slots[i][31:0], expect_slot.data[31:0]));
        end
        open_stream = expect_slot.tag.group_end ? -1 : s;
        delivered[s]++;
        if (measuring()) port_slots[s]++;
        far[s].receive(cycle, cfg.free_delay_min
                       + ($urandom % (cfg.free_delay_max - cfg.free_delay_min + 1)));
        if (far[s].received - far[s].freed > far[s].pool) begin
          error($sformatf("stream %0d far pool overrun", s));
        end
      end
      if (measuring() && (count == int'(slot_limit))) full_flits++;
    endfunction

    function void link_down();
      for (int p = 0; p < MAX_STREAMS; p++) begin
        lost[p] += ports[p].queue.size() + in_flight[p].size();
        ports[p].clear();
        in_flight[p].delete();
        far[p].reset(cfg.pool[p]);
        charged[p]   = 0;
        far_freed[p] = 0;
      end
      open_stream = -1;
      held_valid  = 1'b0;
    endfunction

    // One clock edge
    function void step(int unsigned take[MAX_STREAMS], int unsigned count_seen[MAX_STREAMS],
                       bit pay_valid, payload_t pay);
      // Outputs of the cycle that ends here
      check_takes(take, count_seen);
      if (held_valid && !(pay_valid && (pay == held_pay))) begin
        error("payload changed or dropped while held");
      end
      held_valid = 1'b0;
      if (pay_valid && link_active) begin
        if (pay_ready) check_payload(pay);
        else begin
          held_valid = 1'b1;
          held_pay   = pay;
        end
      end
      if (pay_ready && link_active && measuring()) flit_cycles++;
      if (pay_valid && (probe_cycle >= 0) && (probe_latency < 0)) begin
        probe_latency = int'(cycle) - probe_cycle;
      end
      if (int'(cycle) == cfg.probe_at) begin
        ports[0].arrive(cfg, 1);
        probe_cycle = int'(cycle) + 1;
      end
      cycle++;

      // Link state
      credit_init = 1'b0;
      if (!link_active) begin
        if (down_timer == cfg.init_lead) credit_init = 1'b1;
        if (down_timer == 0) link_active = 1'b1;
        else down_timer--;
      end else if (cfg.link_flaps && (($urandom % 1500) == 0)) begin
        link_active = 1'b0;
        down_timer  = cfg.init_lead + 8 + ($urandom % 20);
        link_down();
      end

      // Far side frees and reports
      far_valid = 1'b0;
      for (int s = 0; s < num_ports; s++) far[s].tick(cycle);
      if (link_active && ((cycle % (cfg.far_period * beats)) == 0)) begin
        far_valid = 1'b1;
        for (int s = 0; s < num_ports; s++) far_freed[s] = int'(far[s].freed % FAR_MOD);
      end

      // Arrivals
      for (int p = 0; p < num_ports; p++) begin
        if ((!link_active && !cfg.arrive_down) || !cfg.active_ports[p]) continue;
        if (arrivals_on) begin
          if (($urandom % 100) < cfg.push_prob) ports[p].arrive(cfg, cfg.push_max);
        end else begin
          ports[p].close_group();
        end
      end

      // Quanta rewritten at random clocks, a quarter of them to 0 to 3, then
      // set back to those of the scenario
      if (cycle < cfg.rewrite_until) begin
        if (rewrite_timer == 0) begin
          for (int p = 0; p < num_ports; p++) begin
            quantum[p] = (($urandom % 4) == 0) ? $urandom % 4 : 1 + ($urandom % 255);
          end
          rewrite_timer = $urandom % (cfg.rewrite_gap + 1);
        end else begin
          rewrite_timer--;
        end
      end else begin
        quantum = cfg.quantum;
      end

      // Link layer readiness, on flit cycles only in the small build
      pay_ready = ((cycle % beats) == 0) && (($urandom % 100) < cfg.ready_prob);
    endfunction

    function bit drained();
      for (int p = 0; p < num_ports; p++) begin
        if ((ports[p].queue.size() != 0) || (in_flight[p].size() != 0)) return 1'b0;
        if ((ports[p].pending.size() != 0) && (data_index(ports[p].pending[0].data) != 0)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function longint total_delivered();
      longint sum;
      sum = 0;
      foreach (delivered[p]) sum += delivered[p];
      return sum;
    endfunction

    function longint total_lost();
      longint sum;
      sum = 0;
      foreach (lost[p]) sum += lost[p];
      return sum;
    endfunction

    // Final checks of a scenario
    function void finish();
      real total;
      real quantum_sum;
      if (!drained()) error("queues did not drain");
      for (int p = 0; p < num_ports; p++) begin
        if (delivered[p] + lost[p] != ports[p].pushed) begin
          error($sformatf("port %0d delivered %0d of %0d", p, delivered[p], ports[p].pushed));
        end
      end
      if (cfg.probe_at >= 0) begin
        $display("LATENCY [%s] %0d clocks from queue head to payload valid", cfg.name, probe_latency);
        if (probe_latency != 2) error($sformatf("latency %0d, expected 2", probe_latency));
      end
      if (cfg.measure_fill) begin
        real fill;
        fill = (flit_cycles == 0) ? 0.0 : real'(full_flits) / real'(flit_cycles);
        $display("FILL [%s] %0d full flits of %0d flit cycles = %.4f (minimum %.4f)",
                 cfg.name, full_flits, flit_cycles, fill, cfg.fill_min);
        if (fill < cfg.fill_min) error($sformatf("fill %.4f below %.4f", fill, cfg.fill_min));
      end
      if (cfg.measure_fair) begin
        total       = 0.0;
        quantum_sum = 0.0;
        for (int p = 0; p < num_ports; p++) begin
          total       += real'(port_slots[p]);
          quantum_sum += real'(cfg.quantum[p]);
        end
        for (int p = 0; p < num_ports; p++) begin
          real share;
          real target;
          share  = (total == 0.0) ? 0.0 : real'(port_slots[p]) / total;
          target = real'(cfg.quantum[p]) / quantum_sum;
          $display("FAIR [%s] port %0d quantum %0d share %.4f target %.4f",
                   cfg.name, p, cfg.quantum[p], share, target);
          if ((share < target * (1.0 - cfg.fair_tolerance))
              || (share > target * (1.0 + cfg.fair_tolerance))) begin
            error($sformatf("port %0d share %.4f outside %.0f%% of %.4f",
                            p, share, cfg.fair_tolerance * 100.0, target));
          end
        end
      end
    endfunction
  endclass

endpackage
