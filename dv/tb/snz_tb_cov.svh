// =============================================================================
// snz_tb_cov.svh
// Functional coverage of the top-level test plan
// =============================================================================

class snz_tb_cov extends snz_tb_sink;
  snz_tb_cfg            cfg;
  snz_tb_sink           next;
  snz_tb_lane_monitor   lmon [2];
  virtual snz_tb_die_if dif [2];
  virtual snz_tb_phy_if pif [2];
  virtual snz_tb_cxs_if ing_vif [2][4];
  virtual snz_tb_cxs_if egr_vif [2][4];

  // ---------------------------------------------------------------------------
  // Sampled values
  // ---------------------------------------------------------------------------
  int unsigned          link_state;
  int unsigned          link_step;
  bit                   port_egress;
  int unsigned          port_state;
  int unsigned          port_step;
  int unsigned          race;
  int unsigned          corner;
  int unsigned          error_kind;
  int unsigned          parity_pin;
  int unsigned          pkt_len;
  int unsigned          pkt_prcltype;
  bit                   pkt_end_error;
  int unsigned          group_pkts;
  int unsigned          group_slots;
  int unsigned          flit_fill;
  int unsigned          slot_start_end;
  int unsigned          end_ptr;
  int unsigned          replay_len;
  int unsigned          fec_kind;

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  int unsigned          link_prev [2];
  int unsigned          ing_prev [2][4];
  int unsigned          egr_prev [2][4];
  bit                   ack_prev [2][4];
  longint               naks_prev [2];
  longint               data_prev [2];
  longint               replay_starts_prev [2];
  longint               replays_at_start [2];
  bit [7:0]             replay_first [2];
  bit                   replaying [2];
  bit [67:0]            stuck_prev [2];
  int unsigned          open_group_pkts [2][4];
  int unsigned          open_group_slots [2][4];
  snz_tb_pkt            span_pkt [2][4];
  int unsigned          span_flits [2][4];
  bit                   span_starved [2][4];
  int unsigned          fec_runs_prev [2];
  bit                   fec_held_prev [2];
  bit                   fec_up_prev [2];
  bit                   fec_retrain_prev [2];
  bit                   fec_lane_run_seen [2];

  // ---------------------------------------------------------------------------
  // Covergroups
  // ---------------------------------------------------------------------------
  // Link state as LINK_STATUS reads it, and its transitions as
  // prev * 16 + next
  covergroup cg_link;
    cp_state: coverpoint link_state {
      bins disabled    = {0};
      bins handshake   = {1};
      bins prbs        = {2};
      bins map_xchg    = {3};
      bins align       = {4};
      bins credit_init = {5};
      bins active      = {6};
      bins retrain     = {7};
      bins link_down   = {8};
    }
    cp_step: coverpoint link_step {
      bins disabled_handshake  = {16 * 0 + 1};
      bins handshake_prbs      = {16 * 1 + 2};
      bins prbs_map_xchg       = {16 * 2 + 3};
      bins map_xchg_align      = {16 * 3 + 4};
      bins align_credit_init   = {16 * 4 + 5};
      bins credit_init_active  = {16 * 5 + 6};
      bins active_retrain      = {16 * 6 + 7};
      bins retrain_active      = {16 * 7 + 6};
      bins prbs_down           = {16 * 2 + 8};
      bins align_down          = {16 * 4 + 8};
      bins active_down         = {16 * 6 + 8};
      bins retrain_down        = {16 * 7 + 8};
      bins down_exit           = {[16 * 8 : 16 * 8 + 7]};
      bins active_disabled     = {16 * 6 + 0};
    }
  endgroup

  // CXS activation state as PORT_STATUS reads it (STOP 0, ACTIVATE 1, RUN 2,
  // DEACTIVATE 3), one sample per change
  covergroup cg_port;
    cp_side: coverpoint port_egress {
      bins ingress = {0};
      bins egress  = {1};
    }
    cp_state: coverpoint port_state {
      bins stopped    = {0};
      bins activate   = {1};
      bins run        = {2};
      bins deactivate = {3};
    }
    cp_step: coverpoint port_step {
      bins stop_activate       = {4 * 0 + 1};
      bins activate_run        = {4 * 1 + 2};
      bins run_deactivate      = {4 * 2 + 3};
      bins deactivate_stop     = {4 * 3 + 0};
    }
    x_side_state: cross cp_side, cp_state;
    x_side_step: cross cp_side, cp_step;
  endgroup

  // Requests that meet on a CXS port. The handshake has no path from
  // ACTIVATE back to STOP, so an ingress takes it only by a port reset.
  covergroup cg_race;
    cp_race: coverpoint race {
      bins egr_grant_in_activate     = {0};
      bins egr_grant_in_deactivate   = {1};
      bins egr_grant_with_flit       = {2};
      bins egr_grant_with_return     = {3};
      bins ing_reset_in_activate     = {4};
      bins ing_grant_with_ack_rising = {5};
      bins ing_flit_in_deactivate    = {6};
      bins ing_return_with_flit      = {7};
    }
  endgroup

  // Corner cases of the requirements
  covergroup cg_corner;
    cp_corner: coverpoint corner {
      bins credit_in_activate         = {0};
      bins nak_in_wrapping_replay     = {1};
      bins lane_fails_in_replay       = {2};
      bins cont_three_flits_starved   = {3};
      bins deactivate_flits_in_flight = {4};
    }
  endgroup

  // Error events as the register block counts them
  covergroup cg_error;
    cp_kind: coverpoint error_kind {
      bins crc_error          = {0};
      bins seq_error          = {1};
      bins duplicate          = {2};
      bins nak_sent           = {3};
      bins rx_fatal           = {4};
      bins replay_start       = {5};
      bins timer_expiry       = {6};
      bins nak_received       = {7};
      bins no_progress        = {8};
      bins ing_parity_data    = {9};
      bins ing_parity_ctrl    = {10};
      bins ing_placement      = {11};
      bins ing_group_overflow = {12};
      bins ing_dropped        = {13};
      bins egr_parity_ctrl    = {14};
      bins egr_closed_pkt     = {15};
      bins fatal              = {16};
    }
  endgroup

  // A check bit that disagrees with its signal on a DUT input
  covergroup cg_parity;
    cp_pin: coverpoint parity_pin {
      bins ing_validchk     = {0};
      bins ing_datachk      = {1};
      bins ing_cntlchk      = {2};
      bins ing_prcltypechk  = {3};
      bins ing_lastchk      = {4};
      bins ing_crdrtnchk    = {5};
      bins ing_activereqchk = {6};
      bins egr_crdgntchk    = {7};
      bins egr_activeackchk = {8};
      bins egr_deacthintchk = {9};
    }
  endgroup

  // Packets whole at an ingress
  covergroup cg_packet;
    cp_len: coverpoint pkt_len {
      bins len_4_15    = {[4:15]};
      bins len_16      = {16};
      bins len_17_31   = {[17:31]};
      bins len_32_63   = {[32:63]};
      bins len_64_127  = {[64:127]};
      bins len_128_255 = {[128:255]};
      bins len_256_511 = {[256:511]};
      bins len_512     = {512};
    }
    cp_prcltype: coverpoint pkt_prcltype {
      bins value[] = {[0:7]};
    }
    cp_end_error: coverpoint pkt_end_error {
      bins clean     = {0};
      bins end_error = {1};
    }
  endgroup

  // Groups closed at an ingress, in packets and in slots
  covergroup cg_group;
    cp_pkts: coverpoint group_pkts {
      bins one        = {1};
      bins two        = {2};
      bins three_more = {[3:$]};
    }
    cp_slots: coverpoint group_slots {
      bins slots_1_4   = {[1:4]};
      bins slots_5_16  = {[5:16]};
      bins slots_17_31 = {[17:31]};
      bins slots_32    = {32};
    }
  endgroup

  // New data flits on the lanes
  covergroup cg_flit;
    cp_fill: coverpoint flit_fill {
      bins one       = {1};
      bins two_seven = {[2:7]};
      bins part      = {[8:13]};
      bins full      = {14};
    }
  endgroup

  // Slot map entries: start and end flags, and the end pointer of an end
  covergroup cg_slot;
    cp_start_end: coverpoint slot_start_end {
      bins middle     = {0};
      bins start_only = {1};
      bins end_only   = {2};
      bins start_end  = {3};
    }
    cp_end_ptr: coverpoint end_ptr {
      bins value[] = {[0:3]};
    }
  endgroup

  // Flits replayed in one replay, counted on the lanes
  covergroup cg_replay;
    cp_len: coverpoint replay_len {
      bins one      = {1};
      bins two_7    = {[2:7]};
      bins long_8   = {[8:31]};
      bins long_32  = {[32:127]};
      bins full_128 = {[128:$]};
    }
  endgroup

  // FEC mode events of a die's own link layers. Codeword outcomes are those
  // of counted flits, a NAK run is sampled when a flit takes it, and the
  // replay queue holds its head run and the runs behind it.
  covergroup cg_fec;
    cp_kind: coverpoint fec_kind {
      bins corrected_cw[]          = {[0:3]};
      bins corrected_every_cw      = {4};
      bins uncorrectable_cw[]      = {[5:8]};
      bins nak_run_one             = {9};
      bins nak_run_several         = {10};
      bins replay_runs_several     = {11};
      bins replay_queue_full       = {12};
      bins timer_replay            = {13};
      bins retrain_with_backlog    = {14};
      bins link_down_with_backlog  = {15};
      bins lane_correction_retrain = {16};
    }
  endgroup

  function new(snz_tb_cfg c);
    cfg       = c;
    cg_link   = new();
    cg_port   = new();
    cg_race   = new();
    cg_corner = new();
    cg_error  = new();
    cg_parity = new();
    cg_packet = new();
    cg_group  = new();
    cg_flit   = new();
    cg_slot   = new();
    cg_replay = new();
    cg_fec    = new();
    for (int d = 0; d < 2; d++) begin
      link_prev[d]          = 0;
      naks_prev[d]          = 0;
      data_prev[d]          = 0;
      replay_starts_prev[d] = 0;
      replays_at_start[d]   = 0;
      replay_first[d]       = 8'd0;
      replaying[d]          = 1'b0;
      stuck_prev[d]         = '0;
      fec_runs_prev[d]      = 0;
      fec_held_prev[d]      = 1'b0;
      fec_up_prev[d]        = 1'b0;
      fec_retrain_prev[d]   = 1'b0;
      fec_lane_run_seen[d]  = 1'b0;
      for (int p = 0; p < 4; p++) begin
        ing_prev[d][p]         = 0;
        egr_prev[d][p]         = 0;
        ack_prev[d][p]         = 1'b0;
        open_group_pkts[d][p]  = 0;
        open_group_slots[d][p] = 0;
        span_flits[d][p]       = 0;
        span_starved[d][p]     = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Ingress packets, passed on to the model
  // ---------------------------------------------------------------------------
  virtual function void put(int unsigned die, int unsigned port, snz_tb_pkt pkt);
    pkt_len       = pkt.data.size();
    pkt_prcltype  = pkt.prcltype;
    pkt_end_error = pkt.end_error;
    cg_packet.sample();

    open_group_pkts[die][port]++;
    open_group_slots[die][port] += pkt.slots();
    if (pkt.group_end) begin
      group_pkts  = open_group_pkts[die][port];
      group_slots = open_group_slots[die][port];
      cg_group.sample();
      open_group_pkts[die][port]  = 0;
      open_group_slots[die][port] = 0;
    end
    if (next != null) next.put(die, port, pkt);
  endfunction

  function void hit_corner(int unsigned which);
    corner = which;
    cg_corner.sample();
  endfunction

  function void hit_race(int unsigned which);
    race = which;
    cg_race.sample();
  endfunction

  function void hit_error(int unsigned which);
    error_kind = which;
    cg_error.sample();
  endfunction

  function void hit_parity(int unsigned which);
    parity_pin = which;
    cg_parity.sample();
  endfunction

  function void hit_fec(int unsigned which);
    fec_kind = which;
    cg_fec.sample();
  endfunction

  // ---------------------------------------------------------------------------
  // Per clock
  // ---------------------------------------------------------------------------
  // Odd parity per byte, bits above the width read as zero
  function bit byte_parity_bad(bit [511:0] value, bit [63:0] chk, int unsigned width);
    for (int unsigned b = 0; b * 8 < width; b++) begin
      if (!(chk[b] ^ (^value[8*b+:8]))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A check bit equal to its signal, both known
  function bit same(logic value, logic chk);
    return !$isunknown({value, chk}) && (value == chk);
  endfunction

  function void ports(int unsigned d);
    for (int p = 0; p < int'(cfg.ports); p++) begin
      virtual snz_tb_cxs_if ing;
      virtual snz_tb_cxs_if egr;
      int unsigned          ing_now;
      int unsigned          egr_now;
      ing     = ing_vif[d][p];
      egr     = egr_vif[d][p];
      ing_now = dif[d].ing_state[2*p+:2];
      egr_now = dif[d].egr_state[2*p+:2];

      // Activation states
      if (ing_now != ing_prev[d][p]) begin
        port_egress = 1'b0;
        port_state  = ing_now;
        port_step   = 4 * ing_prev[d][p] + ing_now;
        cg_port.sample();
        if (ing_prev[d][p] == 1 && ing_now == 0) hit_race(4);
      end
      if (egr_now != egr_prev[d][p]) begin
        port_egress = 1'b1;
        port_state  = egr_now;
        port_step   = 4 * egr_prev[d][p] + egr_now;
        cg_port.sample();
        // Stream of this egress still has slots on the link
        if (egr_now == 3 && lmon[1-d].consumed[p] > lmon[d].freed_abs[p]) hit_corner(4);
      end

      // Requests that meet
      if (egr.crdgnt === 1'b1) begin
        if (egr_now == 1) begin
          hit_race(0);
          hit_corner(0);
        end
        if (egr_now == 3) hit_race(1);
        if (egr.valid === 1'b1) hit_race(2);
        if (egr.crdrtn === 1'b1) hit_race(3);
      end
      if (ing.crdgnt === 1'b1 && ing.activeack === 1'b1 && !ack_prev[d][p]) hit_race(5);
      if (ing.valid === 1'b1 && ing_now == 3) begin
        hit_race(6);
        hit_corner(4);
      end
      if (ing.valid === 1'b1 && ing.crdrtn === 1'b1) hit_race(7);
      ack_prev[d][p] = ing.activeack === 1'b1;

      // Check bits on the inputs, the wide ones only with a flit
      if (same(ing.valid, ing.validchk)) hit_parity(0);
      if (ing.valid === 1'b1) begin
        if (byte_parity_bad(ing.data, ing.datachk, 8 * cfg.cxs_bytes)) hit_parity(1);
        if (byte_parity_bad(512'(ing.cntl), 64'(ing.cntlchk), cfg.cntl_w)) hit_parity(2);
        if (same(^ing.prcltype, ing.prcltypechk)) hit_parity(3);
        if (same(ing.last, ing.lastchk)) hit_parity(4);
      end
      if (same(ing.crdrtn, ing.crdrtnchk)) hit_parity(5);
      if (same(ing.activereq, ing.activereqchk)) hit_parity(6);
      if (same(egr.crdgnt, egr.crdgntchk)) hit_parity(7);
      if (same(egr.activeack, egr.activeackchk)) hit_parity(8);
      if (same(egr.deacthint, egr.deacthintchk)) hit_parity(9);

      ing_prev[d][p] = ing_now;
      egr_prev[d][p] = egr_now;
    end
  endfunction

  function void errors(int unsigned d);
    bit [4:0] rx;
    bit [4:0] tx;
    rx = dif[d].rx_event;
    tx = dif[d].tx_event;
    if (rx[4]) hit_error(0);
    if (rx[3]) hit_error(1);
    if (rx[2]) hit_error(2);
    if (rx[1]) hit_error(3);
    if (rx[0]) hit_error(4);
    if (tx[3]) hit_error(5);
    if (tx[2]) hit_error(6);
    if (tx[1]) hit_error(7);
    if (tx[0]) hit_error(8);
    for (int p = 0; p < int'(cfg.ports); p++) begin
      bit [6:0] ing;
      bit [1:0] egr;
      ing = dif[d].ing_event[p];
      egr = dif[d].egr_event[p];
      if (ing[6]) hit_error(9);
      if (ing[5]) hit_error(10);
      if (ing[4]) hit_error(11);
      if (ing[3]) hit_error(12);
      if (ing[2:0] != 0) hit_error(13);
      if (egr[1]) hit_error(14);
      if (egr[0]) hit_error(15);
    end
    if (dif[d].fatal) hit_error(16);
  endfunction

  // Lanes of die d's transmitter
  function void lanes(int unsigned d);
    snz_tb_lane_monitor m;
    m = lmon[d];

    // Link state
    if (dif[d].link_state != link_prev[d]) begin
      link_state = dif[d].link_state;
      link_step  = 16 * link_prev[d] + link_state;
      cg_link.sample();
      link_prev[d] = link_state;
    end

    // A NAK from die d meets a far replay whose range, from its first flit
    // to the newest, crosses sequence 255 to 0
    if (m.naks != naks_prev[d]) begin
      snz_tb_lane_monitor far;
      far = lmon[1-d];
      if (far.in_replay && replay_first[1-d] > 8'(far.next_seq - 8'd1)) hit_corner(1);
      naks_prev[d] = m.naks;
    end

    // A lane stuck while this direction replays
    if ((pif[d].stuck & ~stuck_prev[d]) != 0 && m.in_replay) hit_corner(2);
    stuck_prev[d] = pif[d].stuck;

    // Replay length, from its first replayed flit to the end of the replay
    if (m.replay_starts != replay_starts_prev[d]) begin
      if (replaying[d]) begin
        replay_len = int'(m.replays - replays_at_start[d]);
        if (replay_len > 0) cg_replay.sample();
      end
      replays_at_start[d]   = m.replays - 1;
      replay_first[d]       = 8'(m.replay_next - 8'd1);
      replay_starts_prev[d] = m.replay_starts;
      replaying[d]          = 1'b1;
    end else if (replaying[d] && !m.in_replay) begin
      replay_len = int'(m.replays - replays_at_start[d]);
      cg_replay.sample();
      replaying[d] = 1'b0;
    end

    // New data flits: fill, slot map, and packets open across flits
    if (m.data_new != data_prev[d]) begin
      snz_tb_flit f;
      bit [3:0]   touched;
      f = m.store[8'(m.next_seq - 8'd1)];
      data_prev[d] = m.data_new;
      if (f != null) begin
        flit_fill = f.slot_count;
        cg_flit.sample();
        touched = '0;
        for (int i = 0; i < f.slot_count && i < 14; i++) begin
          int unsigned s;
          s              = snz_tb_flit::map_stream(f.map[i]);
          slot_start_end = {snz_tb_flit::map_end(f.map[i]), snz_tb_flit::map_start(f.map[i])};
          end_ptr        = snz_tb_flit::map_end(f.map[i]) ? snz_tb_flit::map_end_ptr(f.map[i]) : 0;
          cg_slot.sample();
          if (s < 4) touched[s] = 1'b1;
        end
        for (int s = 0; s < int'(cfg.ports); s++) begin
          if (touched[s]) span(d, s);
        end
      end
    end
  endfunction

  // A packet of stream s open after a flit counts the flits it spans, and
  // whether the far pool was full meanwhile, with the far egress in
  // continuous-data mode. A stream stops short of its pool by less than one
  // 32-slot group, so a pool within 31 slots of its size counts as full.
  function void span(int unsigned d, int unsigned s);
    snz_tb_lane_monitor m;
    bit                 starved;
    m       = lmon[d];
    starved = m.consumed[s] - lmon[1-d].freed_abs[s] >= longint'(cfg.pool_slots) - 31;
    if (span_pkt[d][s] != null) begin
      span_flits[d][s]++;
      span_starved[d][s] |= starved;
      if (span_flits[d][s] >= 3 && span_starved[d][s] && dif[1-d].cont_mode[s]) hit_corner(3);
    end
    if (m.open_pkt[s] != span_pkt[d][s]) begin
      span_pkt[d][s]     = m.open_pkt[s];
      span_flits[d][s]   = 1;
      span_starved[d][s] = starved;
    end
  endfunction

  // FEC link layers of die d
  function void fec(int unsigned d);
    virtual snz_tb_die_if f;
    int unsigned          runs;
    f = dif[d];

    // Codeword outcomes of counted flits
    if (f.fec_counted === 1'b1) begin
      for (int c = 0; c < 4; c++) begin
        if (f.fec_corrected[c] === 1'b1) hit_fec(c);
        if (f.fec_uncorrectable[c] === 1'b1) hit_fec(5 + c);
      end
      if (f.fec_corrected === 4'hf) hit_fec(4);
    end

    // NAK runs as flits take them
    if (f.fec_nak_take === 1'b1) hit_fec(f.fec_nak_count == 9'd1 ? 9 : 10);

    // Replay queue depth on each change
    runs = f.fec_replay_runs;
    if (runs != fec_runs_prev[d]) begin
      if (runs >= 2) hit_fec(11);
      if (runs == 16) hit_fec(12);
      fec_runs_prev[d] = runs;
    end

    if (f.fec_timer_replay === 1'b1) hit_fec(13);

    // Retrain or link down with held flits waiting
    if (f.fec_retrain === 1'b1 && !fec_retrain_prev[d] && fec_held_prev[d]) hit_fec(14);
    if (f.fec_link_up !== 1'b1 && fec_up_prev[d] && fec_held_prev[d]) hit_fec(15);

    // A lane correction run followed by the retrain it requests
    if (f.fec_lane_run === 1'b1) fec_lane_run_seen[d] = 1'b1;
    if (f.fec_retrain === 1'b1 && !fec_retrain_prev[d] && fec_lane_run_seen[d]) hit_fec(16);
    if (f.fec_retrain === 1'b1 || f.fec_link_up !== 1'b1) fec_lane_run_seen[d] = 1'b0;

    fec_held_prev[d]    = f.fec_held === 1'b1;
    fec_up_prev[d]      = f.fec_link_up === 1'b1;
    fec_retrain_prev[d] = f.fec_retrain === 1'b1;
  endfunction

  // A core reset returns the link and every port to their first state, and
  // is no transition of the state machines
  function void in_reset(int unsigned d);
    link_prev[d]         = 0;
    fec_runs_prev[d]     = 0;
    fec_held_prev[d]     = 1'b0;
    fec_up_prev[d]       = 1'b0;
    fec_retrain_prev[d]  = 1'b0;
    fec_lane_run_seen[d] = 1'b0;
    for (int p = 0; p < 4; p++) begin
      ing_prev[d][p] = 0;
      egr_prev[d][p] = 0;
      ack_prev[d][p] = 1'b0;
    end
  endfunction

  task run();
    forever begin
      @(posedge dif[0].clk);
      for (int d = 0; d < 2; d++) begin
        if (dif[d].rst_n !== 1'b1) begin
          in_reset(d);
          continue;
        end
        ports(d);
        errors(d);
        lanes(d);
        if (cfg.die_fec(d)) fec(d);
      end
    end
  endtask
endclass
