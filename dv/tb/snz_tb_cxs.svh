// =============================================================================
// snz_tb_cxs.svh
// CXS upstream driver, downstream responder and monitor
// =============================================================================

typedef class snz_tb_cxs_monitor;

// -----------------------------------------------------------------------------
// Packet ended by its ingress port with one end-error slot
// -----------------------------------------------------------------------------
// The closing slot has end pointer 3 and undefined data, so its 16 bytes are
// carried but never compared.
class snz_tb_closed_pkt extends snz_tb_pkt;
  int unsigned undefined_bytes;
endclass

// -----------------------------------------------------------------------------
// Upstream driver on an ingress port
// -----------------------------------------------------------------------------
class snz_tb_cxs_driver;
  snz_tb_cfg            cfg;
  virtual snz_tb_cxs_if vif;
  virtual snz_tb_die_if dif;
  snz_tb_rng            rng;
  string                name;
  int unsigned          die;
  int unsigned          port;

  // Traffic
  int unsigned          len_min        = 4;
  int unsigned          len_max        = 512;
  int unsigned          group_pkts_max = 1;
  int unsigned          early_last_pct = 0;
  bit [2:0]             prcltype_base  = 3'd0;
  bit [2:0]             prcltype_mask  = 3'd0;
  int unsigned          end_error_pct  = 0;
  int unsigned          gap_pct        = 0;
  int unsigned          gap_max        = 0;
  longint               pkt_limit      = 0;

  // Group sizes in slots. Over-long groups break the interface limit of 32
  // slots on purpose, and half of them put a packet end on the 32nd slot.
  int unsigned          group_slots    = 0;
  int unsigned          long_group_pct = 0;

  // Link control
  int unsigned          return_ppm     = 0;
  int unsigned          idle_deact     = 0;
  int unsigned          skew_pct       = 0;

  // State
  snz_tb_pkt            queue[$];
  snz_tb_pkt            cur;
  int unsigned          cur_off;
  longint               generated;
  longint               flits_sent;
  longint               returns_sent;
  longint               activations;
  longint               dropped;
  int                   credits;
  bit                   req;
  bit                   req_pin;
  bit                   chk_pin;
  bit                   ack;
  bit                   hint;
  bit                   grant;
  bit                   req_lag;
  int unsigned          gap_left;
  int unsigned          idle_count;
  int unsigned          reset_clocks;
  int unsigned          stream_id;
  snz_tb_pkt            started[$];
  bit                   keep_started   = 1'b1;
  bit                   enabled        = 1'b1;

  // Sends nothing more once a packet is partly sent
  bit                   hold_mid;

  // Check bits inverted on the next flit (data side, or the next clock
  // without CXSVALID when flip_idle is set), on the next clock (CXSVALID,
  // CXSCRDRTN), or for as long as the bit is set (CXSACTIVEREQ)
  bit [63:0]            flip_datachk;
  bit [4:0]             flip_cntlchk;
  bit                   flip_prcltypechk;
  bit                   flip_lastchk;
  bit                   flip_idle;
  bit                   flip_validchk;
  bit                   flip_crdrtnchk;
  bit                   flip_activereqchk;
  longint               flips_done;
  longint               flip_time;

  // Port tests: stay in RUN and keep sending under CXSDEACTHINT, leave RUN
  // and stay in STOP, send the open packet on in DEACTIVATE, leave RUN
  // inside a packet, return credits in DEACTIVATE at a set rate
  bit                   ignore_hint;
  bit                   hold_stop;
  bit                   deact_send;
  int unsigned          deact_mid_pct  = 0;
  int unsigned          return_pct     = 100;
  longint               deact_flits;
  longint               skews [2];

  // Raw CXS flits sent ahead of the packets, marked for the monitor. A raw
  // flit sent inside a packet abandons that packet, and it carries CXSLAST
  // while raw_last is set.
  bit [511:0]           raw_data [$];
  bit [35:0]            raw_cntl [$];
  bit                   raw_last;
  longint               raw_sent;

  // A raw flit or one CXSCRDRTN sent in STOP, where no credit is held
  bit                   raw_in_stop;
  bit                   return_in_stop;

  // Pins driven in reset, and CXSACTIVEREQ raised in the first clock after
  bit                   drive_in_reset;
  bit                   req_at_reset_end;
  bit                   in_reset;

  // Credit rule breaks, off until armed. With no credit held and no packet
  // open in RUN, one flit of a whole marked packet (or one CXSCRDRTN) goes
  // in the next clock with a grant on the pins, or, with break_before set,
  // in clock break_from if that clock has no grant. The flit is a raw flit,
  // so the model expects it dropped.
  bit                   break_armed;
  bit                   break_return;
  bit                   break_before;
  longint               break_from;
  longint               breaks_sent;

  function new(snz_tb_cfg c, virtual snz_tb_cxs_if v, virtual snz_tb_die_if d,
               int unsigned die_index, int unsigned port_index);
    cfg  = c;
    vif  = v;
    dif  = d;
    die  = die_index;
    port = port_index;
    name = $sformatf("die %s ingress %0d", die_index == 0 ? "A" : "B", port_index);
    rng  = new(c.seed, 100 + 10 * die_index + port_index);
    clear();
  endfunction

  function void clear();
    credits      = 0;
    req          = 1'b0;
    req_pin      = 1'b0;
    chk_pin      = 1'b1;
    ack          = 1'b0;
    hint         = 1'b0;
    req_lag      = 1'b0;
    gap_left     = 0;
    idle_count   = 0;
  endfunction

  function bit has_work();
    return cur != null || queue.size() != 0 || generated < pkt_limit;
  endfunction

  // A gap between packets counts as idle
  function bit busy();
    return cur != null || (queue.size() != 0 && gap_left == 0);
  endfunction

  function snz_tb_pkt add_packet(int unsigned len);
    snz_tb_pkt p;
    p = new();
    for (int unsigned b = 0; b < len; b++) begin
      p.data.push_back(8'(rng.next()));
    end
    p.data[0]   = stream_id[7:0];
    p.data[1]   = stream_id[15:8];
    p.data[2]   = 8'(16 * die + port);
    p.id        = stream_id;
    p.dir       = die;
    p.port      = port;
    p.prcltype  = prcltype_base | (3'(rng.next()) & prcltype_mask);
    p.end_error = rng.percent(end_error_pct);
    stream_id++;
    generated++;
    queue.push_back(p);
    return p;
  endfunction

  // Packets that fill exactly the given number of slots
  function snz_tb_pkt fill_slots(int unsigned count);
    snz_tb_pkt   last_pkt;
    int unsigned left;
    left = count;
    while (left != 0 && generated < pkt_limit) begin
      int unsigned most;
      int unsigned slots;
      int unsigned len;
      most = len_max / 16;
      if (most > left) most = left;
      if (most == 0) most = 1;
      slots = rng.range(1, most);
      len   = 16 * slots - 4 * rng.range(0, 3);
      if (len < len_min) len = len_min;
      last_pkt = add_packet(len);
      left -= slots;
    end
    return last_pkt;
  endfunction

  // Groups of whole packets, at most 32 slots each unless set otherwise
  function void make_group();
    int unsigned count;
    int unsigned used;
    snz_tb_pkt   last_pkt;
    if (group_slots != 0) begin
      last_pkt = fill_slots(group_slots);
    end else if (long_group_pct != 0 && rng.percent(long_group_pct)) begin
      int unsigned total;
      total = rng.range(33, 80);
      if (rng.percent(50)) begin
        last_pkt = fill_slots(32);
        if (generated < pkt_limit) last_pkt = fill_slots(total - 32);
      end else begin
        last_pkt = fill_slots(total);
      end
    end else begin
      count = rng.range(1, group_pkts_max);
      used  = 0;
      for (int unsigned i = 0; i < count && generated < pkt_limit; i++) begin
        int unsigned top;
        int unsigned len;
        snz_tb_pkt   p;
        top = (32 - used) * 16;
        if (top > len_max) top = len_max;
        if (top < len_min) break;
        len      = 4 * rng.range(len_min / 4, top / 4);
        p        = add_packet(len);
        used    += p.slots();
        last_pkt = p;
      end
    end
    if (last_pkt != null) begin
      last_pkt.group_last = 1'b1;
      last_pkt.last_early = rng.percent(early_last_pct);
    end
  endfunction

  function void set_field(ref bit [35:0] cntl, input int unsigned pos, input int unsigned width,
                          input int unsigned value);
    for (int unsigned k = 0; k < width; k++) cntl[pos+k] = value[k];
  endfunction

  function void copy_bytes(ref bit [511:0] data, input snz_tb_pkt p, input int unsigned from,
                           input int unsigned to_byte, input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      data[8*(to_byte+i)+:8] = p.data[from+i];
    end
  endfunction

  // One CXS flit following the placement rules, 0 if nothing can go
  function bit build_flit(output bit [511:0] data, output bit [35:0] cntl,
                          output bit [2:0] prc, output bit last);
    int unsigned bytes;
    int unsigned pos;
    int unsigned nstart;
    int unsigned nend;
    bit          have_prc;
    bit          closed;

    bytes    = cfg.cxs_bytes;
    pos      = 0;
    nstart   = 0;
    nend     = 0;
    have_prc = 1'b0;
    closed   = 1'b0;
    cntl     = '0;
    last     = 1'b0;
    for (int i = 0; i < 16; i++) data[32*i+:32] = rng.next();
    prc = 3'(rng.next());

    // Continuing packet
    if (cur != null) begin
      int unsigned take;
      take = cur.data.size() - cur_off;
      if (take > bytes) take = bytes;
      copy_bytes(data, cur, cur_off, 0, take);
      prc      = cur.prcltype;
      have_prc = 1'b1;
      if (cur_off + take == cur.data.size()) begin
        cntl[cfg.end_pos(0)]       = 1'b1;
        cntl[cfg.end_error_pos(0)] = cur.end_error;
        set_field(cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w, take / 4 - 1);
        nend = 1;
        pos  = take;
        if (cur.group_last && !cur.last_done) begin
          last   = 1'b1;
          closed = 1'b1;
        end
        cur = null;
      end else begin
        cur_off += take;
        if (cur.group_last && cur.last_early && !cur.last_done) begin
          last          = 1'b1;
          cur.last_done = 1'b1;
        end
        return 1'b1;
      end
    end else if (gap_left != 0) begin
      gap_left--;
      return 1'b0;
    end

    // New packets
    while (!closed && nstart < cfg.pkts_per_flit && queue.size() != 0) begin
      int unsigned slot;
      int unsigned start_byte;
      int unsigned take;
      snz_tb_pkt   p;
      slot = (pos + 15) / 16;
      if (slot >= cfg.cxs_slots) break;
      p = queue[0];
      if (have_prc && p.prcltype != prc) break;
      void'(queue.pop_front());
      if (keep_started) started.push_back(p);
      cntl[cfg.start_pos(nstart)] = 1'b1;
      set_field(cntl, cfg.start_ptr_pos(nstart), cfg.start_ptr_w, slot);
      nstart++;
      prc        = p.prcltype;
      have_prc   = 1'b1;
      start_byte = slot * 16;
      take       = bytes - start_byte;
      if (take > p.data.size()) take = p.data.size();
      copy_bytes(data, p, 0, start_byte, take);
      if (take == p.data.size()) begin
        cntl[cfg.end_pos(nend)]       = 1'b1;
        cntl[cfg.end_error_pos(nend)] = p.end_error;
        set_field(cntl, cfg.end_ptr_pos(nend), cfg.end_ptr_w, (start_byte + take) / 4 - 1);
        nend++;
        pos = start_byte + take;
        if (p.group_last) begin
          last   = 1'b1;
          closed = 1'b1;
        end
      end else begin
        cur     = p;
        cur_off = take;
        pos     = bytes;
        if (p.group_last && p.last_early) begin
          last        = 1'b1;
          p.last_done = 1'b1;
        end
      end
    end

    if (nstart == 0 && nend == 0) return 1'b0;
    if (cur == null && gap_pct != 0 && rng.percent(gap_pct)) gap_left = rng.range(1, gap_max);
    return 1'b1;
  endfunction

  // Sample at the rising edge
  function void sample();
    bit ack_now;
    if (!dif.rst_n) begin
      reset_clocks++;
      return;
    end
    ack_now = vif.activeack;
    grant   = vif.crdgnt;
    hint    = vif.deacthint;
    if (cfg.cxs_check) begin
      snz_tb_log::check(vif.crdgntchk == ~vif.crdgnt, {name, ": CXSCRDGNTCHK parity"});
      snz_tb_log::check(vif.activeackchk == ~vif.activeack, {name, ": CXSACTIVEACKCHK parity"});
      snz_tb_log::check(vif.deacthintchk == ~vif.deacthint, {name, ": CXSDEACTHINTCHK parity"});
    end
    if (grant) begin
      snz_tb_log::check(ack_now, {name, ": CXSCRDGNT without CXSACTIVEACK"});
    end
    if (ack_now && !ack) begin
      snz_tb_log::check(req_pin, {name, ": CXSACTIVEACK rose without CXSACTIVEREQ"});
    end
    if (!ack_now && ack) begin
      snz_tb_log::check(!req_pin, {name, ": CXSACTIVEACK fell in RUN"});
      snz_tb_log::check(credits == 0 && !grant,
                        $sformatf("%s: CXSACTIVEACK fell with %0d credits out", name, credits));
    end
    ack = ack_now;
    if (grant) credits++;
    snz_tb_log::check(credits <= 15, $sformatf("%s: %0d credits granted, more than 15", name, credits));
    if (ack && req && (!hint || ignore_hint)) begin
      while (queue.size() < 8 && generated < pkt_limit) make_group();
    end
  endfunction

  // Drive after the falling edge
  function void drive();
    bit [511:0] data;
    bit [35:0]  cntl;
    bit [2:0]   prc;
    bit         last;
    bit         valid;
    bit         rtn;
    bit         req_before;
    bit         raw;

    valid = 1'b0;
    raw   = 1'b0;
    rtn   = 1'b0;
    data  = vif.data;
    cntl  = vif.cntl;
    prc   = vif.prcltype;
    last  = vif.last;

    // An upstream in reset loses the packet it was sending and its queue
    if (!dif.rst_n) begin
      clear();
      if (cur != null) dropped++;
      cur = null;
      dropped += queue.size();
      queue.delete();
      in_reset = 1'b1;
    end else begin
      req_before = req;
      if (in_reset && req_at_reset_end) begin
        req = 1'b1;
        activations++;
      end
      in_reset = 1'b0;
      if (req && ack) begin
        if ((hint && !ignore_hint) || hold_stop) begin
          req = 1'b0;
        end else begin
          if (break_armed && credits == 0 && cur == null) break_send(data, cntl, prc, last, valid, rtn, raw);
          if (credits > 0 && raw_data.size() != 0) begin
            data  = raw_data.pop_front();
            cntl  = raw_cntl.pop_front();
            last  = raw_last;
            valid = 1'b1;
            raw   = 1'b1;
            credits--;
            flits_sent++;
            raw_sent++;
            if (cur != null) dropped++;
            cur = null;
          end else if (credits > 0 && !(hold_mid && cur != null) && build_flit(data, cntl, prc, last)) begin
            valid = 1'b1;
            credits--;
            flits_sent++;
            if (cur != null && deact_mid_pct != 0 && rng.percent(deact_mid_pct)) req = 1'b0;
          end
          if (!valid && credits > 0 && rng.ppm(return_ppm)) begin
            rtn = 1'b1;
            credits--;
          end
          if (!valid && !busy()) idle_count++;
          else idle_count = 0;
          if (idle_deact != 0 && idle_count >= idle_deact && !busy()) begin
            req        = 1'b0;
            idle_count = 0;
          end
        end
      end else if (!req && ack) begin
        if (deact_send && credits > 0 && cur != null && build_flit(data, cntl, prc, last)) begin
          valid = 1'b1;
          credits--;
          flits_sent++;
          deact_flits++;
        end else if (credits > 0 && rng.percent(return_pct)) begin
          rtn = 1'b1;
          credits--;
          returns_sent++;
        end
      end else if (!req && !ack && raw_in_stop && raw_data.size() != 0) begin
        data  = raw_data.pop_front();
        cntl  = raw_cntl.pop_front();
        last  = 1'b0;
        valid = 1'b1;
        raw   = 1'b1;
        raw_sent++;
      end else if (!req && !ack && return_in_stop) begin
        rtn            = 1'b1;
        return_in_stop = 1'b0;
      end else if (!req && !ack) begin
        if (!hint && !hold_stop && has_work()) begin
          req = 1'b1;
          activations++;
        end
      end

      // Request and its check bit, optionally a clock apart
      if (req != req_before && skew_pct != 0 && rng.percent(skew_pct)) begin
        if (rng.percent(50)) begin
          req_pin = req;
          skews[0]++;
        end else begin
          chk_pin = ~req;
          skews[1]++;
        end
        req_lag = 1'b1;
      end else begin
        req_pin = req;
        chk_pin = ~req;
        req_lag = 1'b0;
      end
    end

    vif.valid        = valid;
    vif.validchk     = ~valid;
    vif.data         = data;
    vif.datachk      = odd_parity(data, 8 * cfg.cxs_bytes);
    vif.cntl         = cntl;
    vif.cntlchk      = 5'(odd_parity({476'b0, cntl}, cfg.cntl_w));
    vif.prcltype     = prc;
    vif.prcltypechk  = ~^prc;
    vif.last         = last;
    vif.lastchk      = ~last;
    vif.crdrtn       = rtn;
    vif.crdrtnchk    = ~rtn;
    vif.activereq    = req_pin;
    vif.activereqchk = chk_pin;
    vif.tb_raw       = raw;
    inject(valid);

    // Request, flit and return with good parity while the port is in reset
    if (!dif.rst_n && drive_in_reset) begin
      vif.valid        = 1'b1;
      vif.validchk     = 1'b0;
      vif.cntl         = 36'h1;
      vif.cntlchk      = 5'(odd_parity(512'h1, cfg.cntl_w));
      vif.crdrtn       = 1'b1;
      vif.crdrtnchk    = 1'b0;
      vif.activereq    = 1'b1;
      vif.activereqchk = 1'b0;
    end
  endfunction

  // One flit or return without a credit, in the clock chosen against the
  // grant that the port drives in this clock
  function void break_send(inout bit [511:0] data, inout bit [35:0] cntl, inout bit [2:0] prc,
                           inout bit last, inout bit valid, inout bit rtn, inout bit raw);
    bit grant_now;
    grant_now = vif.crdgnt === 1'b1;
    if (break_before) begin
      if (snz_tb_cycle < break_from) return;
      break_armed = 1'b0;
      if (grant_now || snz_tb_cycle != break_from) return;
    end else begin
      if (!grant_now) return;
      break_armed = 1'b0;
    end
    breaks_sent++;
    if (break_return) begin
      rtn = 1'b1;
      return;
    end
    for (int i = 0; i < 16; i++) data[32*i+:32] = rng.next();
    data[15:0]             = 16'hF000 | 16'(breaks_sent[11:0]);
    data[23:16]            = 8'(16 * die + port);
    cntl                   = '0;
    cntl[cfg.start_pos(0)] = 1'b1;
    cntl[cfg.end_pos(0)]   = 1'b1;
    set_field(cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w, 3);
    prc                    = 3'd0;
    last                   = 1'b1;
    valid                  = 1'b1;
    raw                    = 1'b1;
  endfunction

  function void inject(bit valid);
    bit data_side;
    data_side = flip_datachk != 0 || flip_cntlchk != 0 || flip_prcltypechk || flip_lastchk;
    if (data_side && valid != flip_idle) begin
      vif.datachk      ^= flip_datachk;
      vif.cntlchk      ^= flip_cntlchk;
      vif.prcltypechk  ^= flip_prcltypechk;
      vif.lastchk      ^= flip_lastchk;
      flip_datachk     = '0;
      flip_cntlchk     = '0;
      flip_prcltypechk = 1'b0;
      flip_lastchk     = 1'b0;
      flips_done++;
      flip_time = snz_tb_cycle;
    end
    if (flip_validchk || flip_crdrtnchk) begin
      vif.validchk  ^= flip_validchk;
      vif.crdrtnchk ^= flip_crdrtnchk;
      flip_validchk  = 1'b0;
      flip_crdrtnchk = 1'b0;
      flips_done++;
      flip_time = snz_tb_cycle;
    end
    if (flip_activereqchk) vif.activereqchk ^= 1'b1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (enabled) sample();
      @(negedge vif.clk);
      if (enabled) drive();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Downstream responder on an egress port
// -----------------------------------------------------------------------------
class snz_tb_cxs_responder;
  snz_tb_cfg            cfg;
  virtual snz_tb_cxs_if vif;
  virtual snz_tb_die_if dif;
  snz_tb_rng            rng;
  string                name;

  // Backpressure and link control
  int unsigned          max_credit     = 15;
  int unsigned          grant_pct      = 100;
  int unsigned          ack_delay_max  = 3;
  int unsigned          hint_ppm       = 0;
  int unsigned          race_grant_pct = 0;
  bit                   cont_check     = 1'b0;
  bit                   req_skew_ok    = 1'b0;

  // No grant until another egress has delivered this many packets
  snz_tb_cxs_monitor    gate_monitor;
  longint               gate_packets   = 0;

  // No grant while the monitor of this port sees a packet open
  snz_tb_cxs_monitor    watch;
  bit                   hold_mid;

  // Port tests: check bits inverted on the next clock, grants in ACTIVATE
  // ahead of CXSACTIVEACK, CXSDEACTHINT held, one grant outside the credit
  // account, and pins driven in reset
  bit                   flip_crdgntchk;
  bit                   flip_activeackchk;
  bit                   flip_deacthintchk;
  longint               flips_done;
  int unsigned          early_grants;
  int unsigned          early_now;
  longint               early_given;
  bit                   hint_hold;
  bit                   stray_grant;
  longint               stray_done;
  bit                   drive_in_reset;

  // State
  bit                   ack;
  bit                   grant;
  bit                   hint;
  bit                   req_prev;
  bit [1:0]             req_pair_prev;
  int unsigned          req_pair_stable;
  bit                   saw_return;
  int                   outstanding;
  int unsigned          ack_wait;
  int unsigned          deact_clocks;
  int unsigned          reset_clocks;
  bit                   group_open;
  longint               flits;
  longint               returns;
  longint               grants;
  longint               gaps;
  longint               group_flits;
  int                   held_history [3];
  bit                   valid_history [3];

  function new(snz_tb_cfg c, virtual snz_tb_cxs_if v, virtual snz_tb_die_if d,
               int unsigned die_index, int unsigned port_index);
    cfg  = c;
    vif  = v;
    dif  = d;
    name = $sformatf("die %s egress %0d", die_index == 0 ? "A" : "B", port_index);
    rng  = new(c.seed, 200 + 10 * die_index + port_index);
    clear();
  endfunction

  function void clear();
    ack          = 1'b0;
    grant        = 1'b0;
    hint         = 1'b0;
    req_prev     = 1'b0;
    saw_return   = 1'b0;
    outstanding  = 0;
    ack_wait     = 0;
    deact_clocks = 0;
    group_open   = 1'b0;
    for (int i = 0; i < 3; i++) begin
      held_history[i]  = 0;
      valid_history[i] = 1'b0;
    end
  endfunction

  function void sample();
    bit req;
    bit valid;
    bit rtn;
    int consume;

    // The self-test upstream may skew the pair by a clock on purpose
    if ({vif.activereq, vif.activereqchk} == req_pair_prev) req_pair_stable++;
    else req_pair_stable = 0;
    req_pair_prev = {vif.activereq, vif.activereqchk};

    if (!dif.rst_n) begin
      reset_clocks++;
      if (reset_clocks > 2) begin
        snz_tb_log::check(!vif.valid, {name, ": CXSVALID driven in reset"});
        snz_tb_log::check(!vif.activereq, {name, ": CXSACTIVEREQ driven in reset"});
      end
      return;
    end
    reset_clocks = 0;
    req   = vif.activereq;
    valid = vif.valid;
    rtn   = vif.crdrtn;
    if (cfg.cxs_check) begin
      if (!req_skew_ok || req_pair_stable >= 1) begin
        snz_tb_log::check(vif.activereqchk == ~req, {name, ": CXSACTIVEREQCHK parity"});
      end
      snz_tb_log::check(vif.crdrtnchk == ~rtn, {name, ": CXSCRDRTNCHK parity"});
    end

    consume = int'(valid) + int'(rtn);
    snz_tb_log::check(outstanding >= consume,
                      $sformatf("%s: %0d flit(s)/return(s) with %0d credit(s)", name, consume, outstanding));
    if (valid) snz_tb_log::check(req && ack, {name, ": CXSVALID outside RUN"});
    if (rtn) snz_tb_log::check(ack, {name, ": CXSCRDRTN in STOP or ACTIVATE"});

    // Continuous data: a started group takes every credited cycle. A flit
    // formed in clock c is on the pins in c + 2, so a flit missing now had a
    // credit at formation if the count held three samples ago, less the two
    // flits seen since, was above zero.
    if (cont_check && group_open && !valid
        && held_history[2] - int'(valid_history[1]) - int'(valid_history[0]) > 0) begin
      gaps++;
      snz_tb_log::fail($sformatf("%s: gap inside a continuous-data group with %0d credit(s) held",
                                 name, held_history[2] - int'(valid_history[1]) - int'(valid_history[0])));
    end
    if (valid) begin
      if (group_open) group_flits++;
      group_open = !vif.last;
      flits++;
    end
    if (rtn) returns++;
    if (rtn && !req) saw_return = 1'b1;

    outstanding -= consume;
    if (outstanding < 0) outstanding = 0;
    if (grant) outstanding++;
    held_history[2]  = held_history[1];
    held_history[1]  = held_history[0];
    held_history[0]  = outstanding;
    valid_history[1] = valid_history[0];
    valid_history[0] = valid;

    if (req && !req_prev) snz_tb_log::check(!ack, {name, ": CXSACTIVEREQ rose in DEACTIVATE"});
    if (!req && req_prev) snz_tb_log::check(ack, {name, ": CXSACTIVEREQ fell in ACTIVATE"});
    req_prev = req;
  endfunction

  function void drive();
    grant = 1'b0;
    if (!dif.rst_n) begin
      clear();
    end else begin
      if (!ack) begin
        if (req_prev && early_now < early_grants && outstanding < int'(max_credit)) begin
          grant = 1'b1;
          early_now++;
          early_given++;
        end else if (req_prev) begin
          if (ack_wait == 0) ack_wait = rng.range(1, ack_delay_max + 1);
          ack_wait--;
          if (ack_wait == 0) ack = 1'b1;
        end else begin
          ack_wait  = 0;
          early_now = 0;
        end
      end else begin
        early_now = 0;
      end

      if (ack && req_prev) begin
        deact_clocks = 0;
        saw_return   = 1'b0;
        if (outstanding < int'(max_credit) && rng.percent(grant_pct)
            && (gate_monitor == null || gate_monitor.packets >= gate_packets)
            && !(hold_mid && watch != null && watch.cur != null)) begin
          grant = 1'b1;
        end
      end else if (ack && !req_prev) begin
        if (deact_clocks == 0 && !saw_return && outstanding < int'(max_credit)
            && rng.percent(race_grant_pct)) begin
          grant = 1'b1;
        end else if (outstanding == 0) begin
          ack = 1'b0;
        end
        deact_clocks++;
      end

      if (hint_hold) begin
        hint = 1'b1;
      end else if (hint) begin
        if (rng.percent(3)) hint = 1'b0;
      end else if (ack && req_prev && rng.ppm(hint_ppm)) begin
        hint = 1'b1;
      end
      if (grant) grants++;
    end

    vif.crdgnt       = grant;
    vif.crdgntchk    = ~grant;
    vif.activeack    = ack;
    vif.activeackchk = ~ack;
    vif.deacthint    = hint;
    vif.deacthintchk = ~hint;

    // Error injection
    if (dif.rst_n && stray_grant && !grant) begin
      vif.crdgnt    = 1'b1;
      vif.crdgntchk = 1'b0;
      stray_grant   = 1'b0;
      stray_done++;
    end
    if (flip_crdgntchk || flip_activeackchk || flip_deacthintchk) begin
      vif.crdgntchk    ^= flip_crdgntchk;
      vif.activeackchk ^= flip_activeackchk;
      vif.deacthintchk ^= flip_deacthintchk;
      flip_crdgntchk    = 1'b0;
      flip_activeackchk = 1'b0;
      flip_deacthintchk = 1'b0;
      flips_done++;
    end
    if (!dif.rst_n && drive_in_reset) begin
      vif.crdgnt       = 1'b1;
      vif.crdgntchk    = 1'b0;
      vif.activeack    = 1'b1;
      vif.activeackchk = 1'b0;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
      @(negedge vif.clk);
      drive();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Passive monitor, rebuilds packets from CXSDATA and CXSCNTL
// -----------------------------------------------------------------------------
class snz_tb_cxs_monitor;
  snz_tb_cfg            cfg;
  virtual snz_tb_cxs_if vif;
  virtual snz_tb_die_if dif;
  snz_tb_sink           sink;
  string                name;
  int unsigned          die;
  int unsigned          port;
  bit                   egress_rules;
  bit                   long_groups_ok;

  // Port tests: at an ingress with parity_action set, a data-side parity
  // error gives ENDERROR to every packet with a byte in the flit and a
  // control-side one is counted, not failed. A raw flit from the driver is
  // not decoded and ends the packet left open.
  bit                   enabled = 1'b1;
  bit                   parity_action;
  bit                   poison;
  bit                   cur_poisoned;
  longint               data_parity_flits;
  longint               ctrl_parity_clocks;
  snz_tb_pkt            raw_closed [$];

  snz_tb_pkt            cur;
  bit                   cur_group;
  int unsigned          group_slots;
  longint               flits;
  longint               packets;
  longint               bytes;
  int unsigned          reset_clocks;

  function new(snz_tb_cfg c, virtual snz_tb_cxs_if v, virtual snz_tb_die_if d,
               int unsigned die_index, int unsigned port_index, bit is_egress);
    cfg          = c;
    vif          = v;
    dif          = d;
    die          = die_index;
    port         = port_index;
    egress_rules = is_egress;
    name = $sformatf("die %s ingress %0d", die_index == 0 ? "A" : "B", port_index);
    if (is_egress) name = $sformatf("die %s egress %0d", die_index == 0 ? "A" : "B", port_index);
  endfunction

  function int unsigned field(bit [35:0] cntl, int unsigned pos, int unsigned width);
    int unsigned value;
    value = 0;
    for (int unsigned k = 0; k < width; k++) value |= int'(cntl[pos+k]) << k;
    return value;
  endfunction

  bit [63:0]            byte_used;

  function void append(snz_tb_pkt p, bit [511:0] data, int unsigned from, int unsigned to_byte);
    for (int unsigned i = from; i < to_byte; i++) begin
      p.data.push_back(data[8*i+:8]);
      byte_used[i] = 1'b1;
    end
  endfunction

  function void decode();
    bit [511:0]  data;
    bit [35:0]   cntl;
    bit [2:0]    prc;
    bit          last;
    int unsigned n_pkt;
    int unsigned nstart;
    int unsigned nend;
    int unsigned pos;
    int unsigned end_index;
    bit          open_at_end;
    snz_tb_pkt   done[$];

    data        = vif.data;
    cntl        = vif.cntl;
    prc         = vif.prcltype;
    last        = vif.last;
    n_pkt       = cfg.pkts_per_flit;
    nstart      = 0;
    nend        = 0;
    pos         = 0;
    end_index   = 0;
    open_at_end = 1'b0;
    byte_used   = '0;
    flits++;

    // START and END are used from bit 0 upward
    for (int unsigned n = 0; n < n_pkt; n++) begin
      if (cntl[cfg.start_pos(n)]) begin
        snz_tb_log::check(nstart == n, {name, ": START bits not contiguous from bit 0"});
        nstart++;
      end
      if (cntl[cfg.end_pos(n)]) begin
        snz_tb_log::check(nend == n, {name, ": END bits not contiguous from bit 0"});
        nend++;
      end
      if (cntl[cfg.end_error_pos(n)]) begin
        snz_tb_log::check(cntl[cfg.end_pos(n)], {name, ": ENDERROR without END"});
      end
    end

    // Continuing packet
    if (cur != null) begin
      if (egress_rules) begin
        snz_tb_log::check(prc == cur.prcltype,
                          {name, ": CXSPRCLTYPE differs from the packet that continues"});
      end
      if (nend != 0) begin
        int unsigned end_byte;
        end_byte      = 4 * (field(cntl, cfg.end_ptr_pos(0), cfg.end_ptr_w) + 1);
        append(cur, data, 0, end_byte);
        cur.end_error = cntl[cfg.end_error_pos(0)] | cur_poisoned;
        cur.t_last    = snz_tb_cycle;
        if (cur_group) cur.group_end = 1'b1;
        done.push_back(cur);
        cur       = null;
        end_index = 1;
        pos       = end_byte;
      end else begin
        append(cur, data, 0, cfg.cxs_bytes);
        snz_tb_log::check(nstart == 0, {name, ": START in a flit filled by a continuing packet"});
        nstart      = 0;
        open_at_end = 1'b1;
      end
    end else if (nend != 0 && nstart == 0) begin
      snz_tb_log::fail({name, ": END without an open packet"});
    end

    // Packets started here
    for (int unsigned n = 0; n < nstart && !open_at_end; n++) begin
      int unsigned expect_slot;
      int unsigned slot;
      int unsigned start_byte;
      snz_tb_pkt   p;
      expect_slot = (pos + 15) / 16;
      slot        = field(cntl, cfg.start_ptr_pos(n), cfg.start_ptr_w);
      snz_tb_log::check(slot == expect_slot,
                        $sformatf("%s: START%0dPTR %0d, first free 16-byte boundary is slot %0d",
                                  name, n, slot, expect_slot));
      start_byte  = 16 * slot;
      p           = new();
      p.prcltype  = prc;
      p.dir       = die;
      p.port      = port;
      p.t_first   = snz_tb_cycle;
      if (end_index < nend) begin
        int unsigned end_byte;
        end_byte = 4 * (field(cntl, cfg.end_ptr_pos(end_index), cfg.end_ptr_w) + 1);
        if (end_byte <= start_byte) begin
          snz_tb_log::fail($sformatf("%s: END%0dPTR before START%0dPTR", name, end_index, n));
          end_byte = start_byte + 4;
        end
        append(p, data, start_byte, end_byte);
        p.end_error = cntl[cfg.end_error_pos(end_index)];
        p.t_last    = snz_tb_cycle;
        end_index++;
        pos = end_byte;
        done.push_back(p);
      end else begin
        snz_tb_log::check(n + 1 == nstart, {name, ": START after a packet left open"});
        append(p, data, start_byte, cfg.cxs_bytes);
        cur          = p;
        cur_group    = 1'b0;
        cur_poisoned = 1'b0;
        open_at_end = 1'b1;
      end
    end
    snz_tb_log::check(end_index == nend, {name, ": more END bits than packets in the flit"});
    if (done.size() == 0 && !open_at_end) snz_tb_log::fail({name, ": flit without packet bytes"});

    // Egress drives zeros past each packet end and in unused slots
    if (egress_rules) begin
      int first_dirty;
      first_dirty = -1;
      for (int unsigned i = 0; i < cfg.cxs_bytes; i++) begin
        if (!byte_used[i] && data[8*i+:8] != 8'h00 && first_dirty < 0) first_dirty = i;
      end
      snz_tb_log::check(first_dirty < 0,
                        $sformatf("%s: nonzero CXSDATA byte %0d outside every packet (%s)", name, first_dirty,
                                  first_dirty >= 0 && byte_used[first_dirty/16*16+:16] != 0 ?
                                  "past a packet end in its slot" : "in an unused slot"));
    end

    // CXSLAST closes the group at the last used slot. At the egress a group
    // end forced inside a packet cuts the packet, so CXSLAST inside a packet
    // is recorded here and fails in the model.
    if (last) begin
      if (open_at_end) begin
        cur_group = 1'b1;
        if (egress_rules) begin
          if (cur.mid_slot != 0) snz_tb_log::fail({name, ": CXSLAST twice inside one packet"});
          cur.mid_slot = cur.data.size() / 16;
        end
      end else if (done.size() != 0) begin
        done[done.size()-1].group_end = 1'b1;
      end
    end

    if (poison) begin
      foreach (done[i]) done[i].end_error = 1'b1;
      if (cur != null) cur_poisoned = 1'b1;
    end

    foreach (done[i]) begin
      packets++;
      bytes += done[i].data.size();
      if (!egress_rules) begin
        group_slots += done[i].slots();
        snz_tb_log::check(group_slots <= 32 || long_groups_ok,
                          $sformatf("%s: upstream group of %0d slots", name, group_slots));
        if (done[i].group_end) group_slots = 0;
      end
      if (sink != null) sink.put(die, port, done[i]);
    end
  endfunction

  // Quarantine entry or clear of an ingress: a packet open on the pins is
  // ended by one end-error slot with a group end, after the bytes already
  // taken. The upstream group count restarts with the port.
  function void close_open();
    snz_tb_closed_pkt closed;
    group_slots = 0;
    if (egress_rules || cur == null) return;
    closed                 = new();
    closed.data            = cur.data;
    for (int i = 0; i < 16; i++) closed.data.push_back(8'h00);
    closed.undefined_bytes = 16;
    closed.prcltype        = cur.prcltype;
    closed.end_error       = 1'b1;
    closed.group_end       = 1'b1;
    closed.dir             = cur.dir;
    closed.port            = cur.port;
    closed.t_first         = cur.t_first;
    closed.t_last          = snz_tb_cycle;
    cur                    = null;
    packets++;
    bytes += closed.data.size();
    snz_tb_log::info($sformatf("%s: open packet of %0d bytes ended by one end-error slot", name,
                               closed.data.size() - 16));
    if (sink != null) sink.put(die, port, closed);
  endfunction

  function void sample();
    if (!dif.rst_n) begin
      cur         = null;
      group_slots = 0;
      reset_clocks++;
      return;
    end
    poison = 1'b0;
    if (parity_action && !egress_rules) begin
      if (vif.validchk == vif.valid || vif.crdrtnchk == vif.crdrtn) ctrl_parity_clocks++;
    end else if (cfg.cxs_check) begin
      snz_tb_log::check(vif.validchk == ~vif.valid, {name, ": CXSVALIDCHK parity"});
    end
    if (!vif.valid) return;
    if (!egress_rules && vif.tb_raw === 1'b1) begin
      if (cur != null) raw_closed.push_back(cur);
      cur         = null;
      group_slots = 0;
      return;
    end
    if (parity_action && !egress_rules) begin
      bit [63:0] data_mask;
      bit [4:0]  cntl_mask;
      data_mask = cfg.cxs_bytes == 64 ? '1 : 64'hFFFF_FFFF;
      cntl_mask = cfg.cntl_w == 36 ? 5'h1F : 5'h03;
      poison = (vif.datachk & data_mask) != (odd_parity(vif.data, 8 * cfg.cxs_bytes) & data_mask)
               || (vif.cntlchk & cntl_mask) != (5'(odd_parity({476'b0, vif.cntl}, cfg.cntl_w)) & cntl_mask)
               || vif.prcltypechk != ~^vif.prcltype || vif.lastchk != ~vif.last;
      if (poison) data_parity_flits++;
    end else if (cfg.cxs_check) begin
      bit [63:0] data_chk;
      bit [4:0]  cntl_chk;
      bit [63:0] data_mask;
      bit [4:0]  cntl_mask;
      data_chk = odd_parity(vif.data, 8 * cfg.cxs_bytes);
      cntl_chk = 5'(odd_parity({476'b0, vif.cntl}, cfg.cntl_w));
      data_mask = cfg.cxs_bytes == 64 ? '1 : 64'hFFFF_FFFF;
      cntl_mask = cfg.cntl_w == 36 ? 5'h1F : 5'h03;
      snz_tb_log::check((vif.datachk & data_mask) == (data_chk & data_mask), {name, ": CXSDATACHK parity"});
      snz_tb_log::check((vif.cntlchk & cntl_mask) == (cntl_chk & cntl_mask), {name, ": CXSCNTLCHK parity"});
      snz_tb_log::check(vif.prcltypechk == ~^vif.prcltype, {name, ": CXSPRCLTYPECHK parity"});
      snz_tb_log::check(vif.lastchk == ~vif.last, {name, ": CXSLASTCHK parity"});
    end
    decode();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (enabled) sample();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Credits outstanding at the pins of an ingress port
// -----------------------------------------------------------------------------
// A grant on the pins in clock t backs flits and returns from clock t + 1 on.
// A flit takes a credit ahead of a return in the same clock, and one that
// finds none is recorded with the grants of its own clock and the next.
class snz_tb_credit_monitor;
  virtual snz_tb_cxs_if vif;
  virtual snz_tb_die_if dif;
  string                name;
  bit                   enabled = 1'b1;

  int                   outstanding;
  int                   most;
  longint               grants;
  longint               flits;
  longint               returns;
  longint               last_grant;

  // Flits and returns without a credit
  longint               bad_cycle [$];
  bit                   bad_return [$];
  bit                   bad_grant_same [$];
  bit                   bad_grant_next [$];
  bit                   next_pending;

  function new(virtual snz_tb_cxs_if v, virtual snz_tb_die_if d, string port_name);
    vif  = v;
    dif  = d;
    name = port_name;
  endfunction

  function void bad(bit is_return, bit grant);
    bad_cycle.push_back(snz_tb_cycle);
    bad_return.push_back(is_return);
    bad_grant_same.push_back(grant);
    bad_grant_next.push_back(1'b0);
    next_pending = 1'b1;
    snz_tb_log::info($sformatf("%s: %s without a credit, grant %0d in the same clock", name,
                               is_return ? "CXSCRDRTN" : "flit", grant));
  endfunction

  // Flits and returns without a credit from entry first on, by kind and by
  // the clock of the grant
  function int unsigned count_bad(int unsigned first, bit is_return, bit same, bit next);
    int unsigned total;
    total = 0;
    for (int unsigned i = first; i < bad_cycle.size(); i++) begin
      if (bad_return[i] == is_return && bad_grant_same[i] == same && bad_grant_next[i] == next) total++;
    end
    return total;
  endfunction

  function void sample();
    bit grant;
    bit has_bad;
    if (!dif.rst_n) begin
      outstanding  = 0;
      next_pending = 1'b0;
      return;
    end
    grant = vif.crdgnt === 1'b1;
    if (next_pending) begin
      bad_grant_next[bad_grant_next.size()-1] = grant;
      next_pending = 1'b0;
    end
    has_bad = 1'b0;
    if (vif.valid === 1'b1) begin
      flits++;
      if (outstanding > 0) outstanding--;
      else begin
        bad(1'b0, grant);
        has_bad = 1'b1;
      end
    end
    if (vif.crdrtn === 1'b1) begin
      returns++;
      if (outstanding > 0) outstanding--;
      else if (!has_bad) bad(1'b1, grant);
    end
    if (grant) begin
      grants++;
      outstanding++;
      last_grant = snz_tb_cycle;
    end
    if (outstanding > most) most = outstanding;
    snz_tb_log::check(outstanding <= 15, $sformatf("%s: %0d credits outstanding at the pins, more than 15", name,
                                                   outstanding));
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (enabled) sample();
    end
  endtask
endclass
