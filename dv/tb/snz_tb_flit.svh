// =============================================================================
// snz_tb_flit.svh
// Link flit codec and lane monitor
// =============================================================================

// -----------------------------------------------------------------------------
// Flit fields
// -----------------------------------------------------------------------------
class snz_tb_flit;
  bit [3:0]   slot_count;
  bit [7:0]   seq;
  bit [7:0]   ack;
  bit         nak;
  bit [10:0]  freed [4];
  bit [10:0]  map   [14];
  bit [4:0]   reserved;
  bit [127:0] slots [14];
  bit [31:0]  crc;

  // FEC mode: header extension and parity
  bit         seq_msb;
  bit         ack_msb;
  bit         nak_valid;
  bit [8:0]   nak_first;
  bit [8:0]   nak_count;
  bit [42:0]  ext_reserved;
  bit [63:0]  parity;

  // Slot map entry
  static function int unsigned map_stream(bit [10:0] entry);
    return entry[1:0];
  endfunction

  static function bit map_start(bit [10:0] entry);
    return entry[2];
  endfunction

  static function bit map_end(bit [10:0] entry);
    return entry[3];
  endfunction

  static function int unsigned map_end_ptr(bit [10:0] entry);
    return entry[5:4];
  endfunction

  static function bit map_end_error(bit [10:0] entry);
    return entry[6];
  endfunction

  static function bit map_group_end(bit [10:0] entry);
    return entry[7];
  endfunction

  static function bit [2:0] map_prcltype(bit [10:0] entry);
    return entry[10:8];
  endfunction

  static function bit [10:0] make_map(int unsigned stream, bit start, bit fin, int unsigned end_ptr,
                                      bit end_error, bit group_end, bit [2:0] prcltype);
    bit [10:0] entry;
    entry[1:0]  = 2'(stream);
    entry[2]    = start;
    entry[3]    = fin;
    entry[5:4]  = 2'(end_ptr);
    entry[6]    = end_error;
    entry[7]    = group_end;
    entry[10:8] = prcltype;
    return entry;
  endfunction

  function void unpack(bit [2047:0] bits);
    bit [223:0] hdr;
    hdr        = {bits[2015:1920], bits[127:0]};
    slot_count = hdr[3:0];
    seq        = hdr[11:4];
    ack        = hdr[19:12];
    nak        = hdr[20];
    for (int s = 0; s < 4; s++) freed[s] = hdr[21+11*s+:11];
    for (int i = 0; i < 14; i++) map[i] = hdr[65+11*i+:11];
    reserved = hdr[223:219];
    for (int i = 0; i < 14; i++) slots[i] = bits[128*(i+1)+:128];
    crc = bits[2047:2016];
  endfunction

  function bit [2047:0] pack();
    bit [223:0]  hdr;
    bit [2047:0] bits;
    hdr        = '0;
    hdr[3:0]   = slot_count;
    hdr[11:4]  = seq;
    hdr[19:12] = ack;
    hdr[20]    = nak;
    for (int s = 0; s < 4; s++) hdr[21+11*s+:11] = freed[s];
    for (int i = 0; i < 14; i++) hdr[65+11*i+:11] = map[i];
    hdr[223:219] = reserved;
    bits = '0;
    bits[127:0] = hdr[127:0];
    for (int i = 0; i < 14; i++) bits[128*(i+1)+:128] = slots[i];
    bits[2015:1920] = hdr[223:128];
    crc = snz_tb_crc32(bits[2015:0]);
    bits[2047:2016] = crc;
    return bits;
  endfunction

  function int unsigned seq9();
    return {seq_msb, seq};
  endfunction

  function int unsigned ack9();
    return {ack_msb, ack};
  endfunction

  // FEC mode: payload slot 13 holds the extension and the parity instead
  function void unpack_fec(bit [2047:0] bits);
    bit [63:0] ext;
    unpack(bits);
    ext          = bits[1855:1792];
    seq_msb      = ext[0];
    ack_msb      = ext[1];
    nak_valid    = ext[2];
    nak_first    = ext[11:3];
    nak_count    = ext[20:12];
    ext_reserved = ext[63:21];
    parity       = bits[1919:1856];
    slots[13]    = '0;
  endfunction

  // CRC with the parity bytes zero, then the parity, by the testbench's code
  function bit [2047:0] pack_fec();
    bit [2047:0] bits;
    bit [2047:0] coded;
    slots[13] = '0;
    bits      = pack();
    bits[1855:1792] = {ext_reserved, nak_count, nak_first, nak_valid, ack_msb, seq_msb};
    snz_tb_fec_encode(bits, coded);
    crc    = coded[2047:2016];
    parity = coded[1919:1856];
    return coded;
  endfunction

  // Fields fixed when a data flit is first built, kept for replay
  function bit same_content(snz_tb_flit other);
    if (slot_count != other.slot_count || seq != other.seq || seq_msb != other.seq_msb) return 1'b0;
    for (int i = 0; i < 14; i++) begin
      if (map[i] != other.map[i] || slots[i] != other.slots[i]) return 1'b0;
    end
    return 1'b1;
  endfunction
endclass

// Bitwise reflected CRC-32, an independent check of the DPI path
function automatic bit [31:0] crc32_reference(bit [2015:0] bits);
  bit [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int i = 0; i < 2016; i++) begin
    bit feedback;
    feedback = crc[0] ^ bits[i];
    crc      = crc >> 1;
    if (feedback) crc ^= 32'hEDB8_8320;
  end
  return ~crc;
endfunction

// -----------------------------------------------------------------------------
// Lane monitor on one transmitting adapter
// -----------------------------------------------------------------------------
class snz_tb_lane_monitor;
  snz_tb_cfg            cfg;
  virtual snz_tb_phy_if pif;
  virtual snz_tb_die_if dif;
  snz_tb_lane_monitor   partner;
  snz_tb_model          model;
  snz_tb_turn_check     turns;
  string                name;
  int unsigned          die;

  // Lane lock
  bit                   locked;
  int unsigned          used [$];
  bit [67:0]            used_mask;
  longint               phase;
  bit [2047:0]          window;
  bit                   window_marker;
  bit                   window_unused;
  longint               window_time;
  longint               locks;

  // Link state seen on the wire
  bit                   in_data;
  bit                   link_started;
  bit [7:0]             next_seq;
  snz_tb_flit           store [256];
  longint               t_sent [256];
  bit [7:0]             ack_tx;
  bit [10:0]            freed_raw [4];
  longint               freed_abs [4];
  longint               consumed [4];
  longint               max_outstanding [4];
  snz_tb_pkt            open_pkt [4];
  int                   group_stream;
  bit [7:0]             ack_good;
  int unsigned          sent_count [256];
  bit                   in_replay;
  bit [7:0]             replay_next;
  bit                   restart_pending;

  // Flits corrupted on their way through the PHY: a data flit given by its
  // sequence number and transmission (0 for the first), every n-th idle
  // flit, or every flit while corrupt_all is set
  int unsigned          rule_seq [$];
  int unsigned          rule_send [$];
  int unsigned          idle_every;
  longint               idle_seen;
  bit                   corrupt_all;
  bit                   corrupt_now;
  longint               corrupted;
  longint               corrupted_idle;
  longint               corrupted_data;

  // FEC mode: sequence state modulo 512, and the acknowledges that have
  // surely reached the partner's transmitter
  bit                   fec;
  int unsigned          fec_next;
  snz_tb_flit           fec_store [512];
  longint               fec_t_sent [512];
  int unsigned          fec_sent_count [512];
  int unsigned          fec_ack_tx;
  int unsigned          fec_ack_good;
  longint               fec_ack_time [$];
  int unsigned          fec_ack_value [$];
  int unsigned          fec_ack_settled;
  int unsigned          ack_slack = 96;
  int                   fec_replay_next;

  // FEC mode faults, placed as flips in the PHY on the flit's way through
  typedef enum int unsigned {
    FAULT_LOSE_DATA,
    FAULT_LOSE_NEXT,
    FAULT_SYMBOL,
    FAULT_TWO_SYMBOLS,
    FAULT_LANE
  } fault_e;

  typedef struct {
    fault_e            fault;
    snz_tb_flit_kind_e kind;
    int unsigned       seq;
    int unsigned       send;
    int unsigned       count;
    int unsigned       codeword;
    int unsigned       sym_a;
    int unsigned       sym_b;
    int unsigned       lane;
    bit [7:0]          value;
  } fault_t;

  // Outcome of a corrupted flit at the far decoder, by the testbench's code
  typedef enum int unsigned {
    OUTCOME_CLEAN,
    OUTCOME_CORRECTED,
    OUTCOME_UNCORRECTABLE,
    OUTCOME_BAD_CRC,
    OUTCOME_UNDETECTED
  } outcome_e;

  snz_tb_rng            fault_rng;
  fault_t               lose_q [$];
  fault_t               symbol_q [$];
  int unsigned          lose_ppm;
  bit                   lose_data_only;
  outcome_e             last_outcome;
  longint               last_fault_time;

  // FEC mode counts: flits made bad by kind and outcome, corrected symbols
  // placed in flits that stay good, and corrected symbols per logical lane
  // in every corrupted flit, good or bad
  longint               fec_bad_data;
  longint               fec_bad_idle;
  longint               fec_bad_new;
  longint               fec_bad_replay;
  longint               fec_bad_nak;
  longint               fec_bad_uncorrectable;
  longint               fec_bad_after_correction;
  longint               fec_corrected_inj;
  longint               fec_corrected_flits;
  longint               fec_corrected_lane [64];
  longint               nak_runs;
  int unsigned          nak_run_first [$];
  int unsigned          nak_run_count [$];
  longint               nak_run_time [$];

  // Counts
  longint               windows;
  longint               flits;
  longint               data_new;
  longint               replays;
  longint               idles;
  longint               slots_new;
  longint               bytes_new;
  longint               naks;
  bit [7:0]             nak_ack [$];
  longint               nak_time [$];
  longint               data_breaks;
  longint               replay_starts;
  longint               replay_restarts;
  bit [7:0]             restart_seq [$];
  longint               spills;
  longint               window_full_idles;
  longint               last_replay_time;
  longint               loop_count;
  longint               loop_sum;
  longint               loop_min;
  longint               loop_max;
  longint               replay_bursts;

  // Training pattern on every physical lane
  bit [31:0]            first_word [68];
  bit [31:0]            prev_word [68];
  int unsigned          prbs_min = 256;
  bit                   prbs_on;
  longint               prbs_start;
  longint               prbs_end;
  longint               prbs_runs;

  // Flits with a good CRC since the last link down, and flits whose last
  // beat is missing because the lanes left the data mode inside them
  bit                   session_data;
  longint               cut_flits;
  longint               cut_time;
  bit                   cut_pending;
  bit                   partial_marker;
  longint               partial_markers;
  bit                   active = 1'b1;

  function new(snz_tb_cfg c, virtual snz_tb_phy_if p, virtual snz_tb_die_if d, int unsigned die_index);
    cfg  = c;
    pif  = p;
    dif  = d;
    die  = die_index;
    name = $sformatf("lanes %s->%s", die_index == 0 ? "A" : "B", die_index == 0 ? "B" : "A");
    fec  = c.die_fec(die_index);
    fault_rng = new(c.seed, 400 + die_index);
    for (int l = 0; l < 64; l++) fec_corrected_lane[l] = 0;
    loop_min = 64'h7fff_ffff;
    for (int l = 0; l < MAX_LANES; l++) begin
      first_word[l] = prbs_first_word(l);
      prev_word[l]  = '0;
    end
    prbs_end = -1;
    clear_lock();
    clear_link();
  endfunction

  // First PRBS-31 word of a physical lane: seed bit j is lane bit j - 31
  static function bit [31:0] prbs_first_word(int unsigned lane);
    bit [62:0] bits;
    bits       = '0;
    bits[30:0] = 31'(32'h5A5A_5A5A ^ lane);
    for (int n = 31; n < 63; n++) bits[n] = bits[n-28] ^ bits[n-31];
    return bits[62:31];
  endfunction

  // Every bit n of the word is bit n - 28 xor bit n - 31 of the lane
  static function bit prbs_follows(bit [31:0] prev, bit [31:0] word);
    bit [63:0] bits;
    bits = {word, prev};
    return word != 0 && ((bits ^ (bits << 28) ^ (bits << 31)) >> 32) == 0;
  endfunction

  // PRBS runs start from the seed on every lane at once, last at least the
  // PRBS time and end on every lane at once
  function void check_training(longint now);
    int unsigned starts;
    int unsigned follows;
    starts  = 0;
    follows = 0;
    for (int l = 0; l < cfg.phys_lanes; l++) begin
      bit [31:0] word;
      word = pif.tx[l];
      if (word == first_word[l]) starts++;
      else if (prbs_follows(prev_word[l], word)) follows++;
      prev_word[l] = word;
    end

    if (!prbs_on) begin
      if (starts == cfg.phys_lanes) begin
        prbs_on    = 1'b1;
        prbs_start = now;
        prbs_runs++;
      end else if (follows + starts >= cfg.phys_lanes / 2 && follows != 0) begin
        snz_tb_log::fail($sformatf("%s: PRBS-31 on %0d lanes that did not start from the seeds", name, follows));
      end
    end else if (follows + starts != cfg.phys_lanes) begin
      prbs_on  = 1'b0;
      prbs_end = now;
      snz_tb_log::check(follows == 0,
                        $sformatf("%s: PRBS-31 broken on %0d of %0d lanes", name,
                                  cfg.phys_lanes - follows - starts, cfg.phys_lanes));
      // A link down ends the PRBS step at once, so a run that ends inside a
      // loss event may be short
      snz_tb_log::check(now - prbs_start >= prbs_min - 2 || (model != null && model.loss_window),
                        $sformatf("%s: PRBS run of %0d clocks, shorter than the PRBS time of %0d",
                                  name, now - prbs_start, prbs_min));
    end
  endfunction

  function void clear_lock();
    locked  = 1'b0;
    in_data = 1'b0;
    used.delete();
    used_mask = '0;
  endfunction

  function void clear_link();
    link_started = 1'b0;
    next_seq     = 8'd0;
    ack_tx       = 8'hFF;
    ack_good     = 8'hFF;
    group_stream = -1;
    in_replay    = 1'b0;
    for (int i = 0; i < 256; i++) begin
      store[i]      = null;
      sent_count[i] = 0;
    end
    fec_next        = 0;
    fec_ack_tx      = 511;
    fec_ack_good    = 511;
    fec_ack_settled = 511;
    fec_replay_next = -1;
    fec_ack_time.delete();
    fec_ack_value.delete();
    for (int i = 0; i < 512; i++) begin
      fec_store[i]      = null;
      fec_sent_count[i] = 0;
    end
    for (int s = 0; s < 4; s++) begin
      freed_raw[s]       = '0;
      freed_abs[s]       = 0;
      consumed[s]        = 0;
      max_outstanding[s] = 0;
      open_pkt[s]        = null;
    end
  endfunction

  // Clock in which the last lane word of a flit reaches the far adapter,
  // counted from the clock of its first beat here
  function longint rx_offset();
    longint worst;
    worst = 0;
    foreach (used[i]) begin
      longint lane_clocks;
      lane_clocks = (31 + longint'(pif.delay_bits[used[i]])) / 32;
      if (lane_clocks > worst) worst = lane_clocks;
    end
    return worst + cfg.beats - 1;
  endfunction

  function void sample();
    int unsigned markers;
    bit          marker_seen;
    bit [67:0]   marker_mask;
    longint      now;
    int unsigned beat;

    now = snz_tb_cycle;
    if (!dif.rst_n) begin
      clear_lock();
      clear_link();
      restart_pending = 1'b0;
      prbs_on         = 1'b0;
      session_data    = 1'b0;
      cut_pending     = 1'b0;
      return;
    end

    // Alignment markers set the lane map and the beat phase
    markers     = 0;
    marker_mask = '0;
    for (int l = 0; l < cfg.phys_lanes; l++) begin
      if (pif.tx[l] == ALIGN_MARKER) begin
        markers++;
        marker_mask[l] = 1'b1;
      end
    end
    // A payload word can equal the marker by chance, so a few matching lanes
    // are not taken as a marker clock
    if (markers < cfg.data_lanes / 2) begin
      markers     = 0;
      marker_mask = '0;
    end
    check_training(now);
    marker_seen = markers != 0;

    // With more failing lanes than spares the link goes down a few clocks
    // into alignment, and the markers of that map are not a lane map. Data
    // flits after such markers fail.
    if (markers != 0 && markers != cfg.data_lanes) begin
      partial_marker = 1'b1;
      partial_markers++;
      markers     = 0;
      marker_mask = '0;
    end
    if (markers != 0) begin
      partial_marker = 1'b0;
      if (!locked || marker_mask != used_mask) begin
        used.delete();
        for (int l = 0; l < cfg.phys_lanes; l++) if (marker_mask[l]) used.push_back(l);
        used_mask = marker_mask;
        locks++;
      end
      locked = 1'b1;
      phase  = now;
    end
    if (!locked) return;

    beat = int'((now - phase) % cfg.beats);
    if (beat == 0) begin
      window        = '0;
      window_marker = marker_seen;
      window_unused = 1'b0;
      window_time   = now;
    end
    if (marker_seen) window_marker = 1'b1;
    for (int l = 0; l < used.size() && l < cfg.data_lanes; l++) begin
      window[512*beat+32*l+:32] = pif.tx[used[l]];
    end
    for (int l = 0; l < cfg.phys_lanes; l++) begin
      if (!used_mask[l] && pif.tx[l] != '0) window_unused = 1'b1;
    end
    if (beat == cfg.beats - 1) evaluate();
  endfunction

  function void evaluate();
    bit [31:0]  crc;
    snz_tb_flit f;
    windows++;

    // Markers, PRBS (unused lanes active) or an idle lane set: no flit here.
    // After a link down or far reset the next session starts from scratch.
    if (window_marker || window_unused || window == '0) begin
      if (in_data && fec) fec_break();
      if (in_data) data_breaks++;
      in_data   = 1'b0;
      in_replay = 1'b0;
      if (restart_pending) begin
        clear_link();
        restart_pending = 1'b0;
      end
      return;
    end
    // A flit that ends in an all-zero beat was cut by a lane mode change,
    // which only a link down may do (the environment checks that)
    if (cfg.beats > 1 && window[2047:1536] == '0) begin
      if (in_data && fec) fec_break();
      if (in_data) data_breaks++;
      in_data     = 1'b0;
      in_replay   = 1'b0;
      cut_flits++;
      cut_time    = window_time;
      cut_pending = 1'b1;
      if (restart_pending) begin
        clear_link();
        restart_pending = 1'b0;
      end
      return;
    end
    if (fec) begin
      fec_evaluate();
      return;
    end
    crc = snz_tb_crc32(window[2015:0]);
    snz_tb_log::check(crc == window[2047:2016],
                      $sformatf("%s: CRC %08x on the wire, zlib gives %08x", name, window[2047:2016], crc));
    if (crc != window[2047:2016]) return;
    f = new();
    f.unpack(window);
    if (!link_started) begin
      link_started = 1'b1;
    end
    in_data      = 1'b1;
    session_data = 1'b1;
    snz_tb_log::check(!partial_marker,
                      $sformatf("%s: flits after alignment markers on fewer than %0d lanes", name, cfg.data_lanes));
    flits++;
    choose_corruption(f);
    check_header(f);
    take_acknowledge(f);
    take_freed(f);
    if (f.slot_count == 0) begin
      idles++;
      snz_tb_log::check(f.seq == next_seq,
                        $sformatf("%s: idle flit sequence %0d, next data flit is %0d", name, f.seq, next_seq));
      snz_tb_log::check(!in_replay,
                        $sformatf("%s: idle flit inside a replay, flit %0d still to be replayed", name, replay_next));
      in_replay = 1'b0;
      if (!restart_pending && 8'(next_seq - (partner.ack_good + 8'd1)) >= cfg.retry_depth) window_full_idles++;
    end else begin
      data_flit(f);
    end
  endfunction

  // Bits of one lane word that the PHY inverts, in a free request slot
  function bit flip_add(longint cycle, int unsigned lane, bit [31:0] mask);
    int slot;
    slot = -1;
    for (int unsigned i = 0; i < pif.flip_count; i++) begin
      if (pif.flip_cycle[i] + 600 < window_time) begin
        slot = i;
        break;
      end
    end
    if (slot < 0) begin
      if (pif.flip_count >= 1024) begin
        snz_tb_log::fail({name, ": more than 1024 corrupted flits in flight"});
        return 1'b0;
      end
      slot = pif.flip_count;
      pif.flip_count++;
    end
    pif.flip_cycle[slot] = cycle;
    pif.flip_lane[slot]  = lane;
    pif.flip_mask[slot]  = mask;
    return 1'b1;
  endfunction

  // A flipped bit in the first lane word of the flit, applied by the PHY
  function void corrupt_flit();
    if (!flip_add(window_time, used[0], 32'h0)) return;
    corrupt_now = 1'b1;
    corrupted++;
  endfunction

  function void choose_corruption(snz_tb_flit f);
    bit hit;
    corrupt_now = 1'b0;
    hit         = corrupt_all;
    if (f.slot_count == 0) begin
      idle_seen++;
      if (idle_every != 0 && idle_seen % idle_every == 0) hit = 1'b1;
      if (hit) corrupted_idle++;
    end else begin
      int unsigned send;
      send = f.seq == next_seq ? 0 : sent_count[f.seq];
      foreach (rule_seq[i]) begin
        if (rule_seq[i] == f.seq && rule_send[i] == send) begin
          hit = 1'b1;
          rule_seq.delete(i);
          rule_send.delete(i);
          break;
        end
      end
      if (hit) corrupted_data++;
    end
    if (hit) corrupt_flit();
  endfunction

  function void corrupt_seq(int unsigned seq, int unsigned send);
    rule_seq.push_back(seq);
    rule_send.push_back(send);
  endfunction

  function void check_header(snz_tb_flit f);
    snz_tb_log::check(f.reserved == 0, {name, ": reserved header bits set"});
    snz_tb_log::check(f.slot_count <= 14, $sformatf("%s: slot count %0d", name, f.slot_count));
    for (int i = 0; i < 14; i++) begin
      if (i >= f.slot_count) begin
        snz_tb_log::check(f.map[i] == 0 && f.slots[i] == 0,
                          $sformatf("%s: unused payload slot %0d not zero", name, i));
      end
    end
    for (int s = cfg.ports; s < 4; s++) begin
      snz_tb_log::check(f.freed[s] == 0, $sformatf("%s: freed count of absent stream %0d", name, s));
    end
    if (f.nak) naks++;
  endfunction

  function void take_acknowledge(snz_tb_flit f);
    bit [7:0] ahead;
    bit [7:0] unsent;
    if (f.nak) begin
      nak_ack.push_back(f.ack);
      nak_time.push_back(window_time);
    end
    if (restart_pending || partner.restart_pending) return;
    if (!corrupt_now) ack_good = f.ack;
    ahead  = f.ack - ack_tx;
    unsent = partner.next_seq - 8'd1 - f.ack;
    snz_tb_log::check(ahead <= cfg.retry_depth,
                      $sformatf("%s: acknowledge went back from %0d to %0d", name, ack_tx, f.ack));
    snz_tb_log::check(unsent <= cfg.retry_depth,
                      $sformatf("%s: acknowledge %0d for a flit not sent (next %0d)",
                                name, f.ack, partner.next_seq));
    if (ahead != 0 && ahead <= cfg.retry_depth && partner.store[f.ack] != null) begin
      longint loop;
      loop = snz_tb_cycle + rx_offset() - partner.t_sent[f.ack];
      loop_count++;
      loop_sum += loop;
      if (loop < loop_min) loop_min = loop;
      if (loop > loop_max) loop_max = loop;
    end
    ack_tx = f.ack;
  endfunction

  function void take_freed(snz_tb_flit f);
    if (restart_pending || partner.restart_pending) return;
    for (int s = 0; s < cfg.ports; s++) begin
      bit [10:0] delta;
      delta = f.freed[s] - freed_raw[s];
      snz_tb_log::check(delta < 1024, $sformatf("%s: freed count of stream %0d went back", name, s));
      if (delta < 1024) freed_abs[s] += delta;
      freed_raw[s] = f.freed[s];
      snz_tb_log::check(freed_abs[s] <= partner.consumed[s],
                        $sformatf("%s: stream %0d freed %0d slots, only %0d were sent",
                                  name, s, freed_abs[s], partner.consumed[s]));
    end
  endfunction

  function void data_flit(snz_tb_flit f);
    bit [7:0] behind;
    bit [7:0] in_window;
    behind = next_seq - f.seq;

    // A replay runs on consecutive flit cycles up to the newest flit, and a
    // NAK may restart it from another point
    if (f.seq != next_seq && behind >= 1 && behind <= cfg.retry_depth) begin
      if (!in_replay) begin
        replay_starts++;
      end else if (f.seq != replay_next) begin
        replay_restarts++;
        restart_seq.push_back(f.seq);
      end
      last_replay_time = window_time;
      in_replay        = f.seq != 8'(next_seq - 8'd1);
      replay_next      = f.seq + 8'd1;
      sent_count[f.seq]++;
    end else if (in_replay) begin
      snz_tb_log::fail($sformatf("%s: new data flit %0d inside a replay, flit %0d still to be replayed",
                                 name, f.seq, replay_next));
      in_replay = 1'b0;
    end

    if (f.seq == next_seq) begin
      // Acknowledges sent in flits that the PHY corrupted never arrive
      in_window = f.seq - (partner.ack_good + 8'd1);
      if (!restart_pending && !partner.restart_pending) begin
        snz_tb_log::check(in_window < cfg.retry_depth,
                          $sformatf("%s: data flit %0d beyond the retry window (far acknowledge %0d)",
                                    name, f.seq, partner.ack_good));
      end
      sent_count[f.seq] = 1;
      store[f.seq]  = f;
      t_sent[f.seq] = window_time;
      next_seq++;
      data_new++;
      slots_new += f.slot_count;
      unpack_slots(f);
      if (turns != null) turns.flit(f, window_time);
    end else if (behind >= 1 && behind <= cfg.retry_depth) begin
      replays++;
      if (f.slot_count == 14 && one_stream(f)) replay_bursts++;
      snz_tb_log::check(store[f.seq] != null && store[f.seq].same_content(f),
                        $sformatf("%s: replayed flit %0d differs from the original", name, f.seq));
    end else begin
      snz_tb_log::fail($sformatf("%s: data flit sequence %0d, next is %0d", name, f.seq, next_seq));
    end
  endfunction

  function bit one_stream(snz_tb_flit f);
    for (int i = 1; i < f.slot_count && i < 14; i++) begin
      if (snz_tb_flit::map_stream(f.map[i]) != snz_tb_flit::map_stream(f.map[0])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void unpack_slots(snz_tb_flit f);
    bit [3:0]    seen;
    int          last_stream;
    int unsigned count [4];
    last_stream = -1;
    seen        = '0;
    for (int s = 0; s < 4; s++) count[s] = 0;

    for (int i = 0; i < f.slot_count && i < 14; i++) begin
      bit [10:0]   entry;
      int unsigned stream;
      snz_tb_pkt   p;
      entry  = f.map[i];
      stream = snz_tb_flit::map_stream(entry);
      if (stream >= cfg.ports) begin
        snz_tb_log::fail($sformatf("%s: slot %0d of flit %0d names stream %0d", name, i, f.seq, stream));
        continue;
      end

      // One run per stream per flit
      if (int'(stream) != last_stream) begin
        snz_tb_log::check(!seen[stream],
                          $sformatf("%s: stream %0d has two runs in flit %0d", name, stream, f.seq));
        seen[stream] = 1'b1;
        last_stream  = stream;
      end
      count[stream]++;
      consumed[stream]++;

      // Groups stay together on the wire
      if (group_stream >= 0 && group_stream != int'(stream)) begin
        snz_tb_log::fail($sformatf("%s: stream %0d slot inside an open group of stream %0d (flit %0d)",
                                   name, stream, group_stream, f.seq));
      end
      group_stream = snz_tb_flit::map_group_end(entry) ? -1 : int'(stream);

      // Packet reassembly per stream
      if (snz_tb_flit::map_start(entry)) begin
        if (open_pkt[stream] != null) begin
          snz_tb_log::fail($sformatf("%s: stream %0d packet start while a packet is open", name, stream));
        end
        p          = new();
        p.prcltype = snz_tb_flit::map_prcltype(entry);
        p.t_wire   = window_time;
        p.dir      = die;
        p.port     = stream;
        open_pkt[stream] = p;
      end
      p = open_pkt[stream];
      if (p == null) begin
        snz_tb_log::fail($sformatf("%s: stream %0d continuation slot with no open packet", name, stream));
        continue;
      end
      snz_tb_log::check(snz_tb_flit::map_prcltype(entry) == p.prcltype,
                        $sformatf("%s: stream %0d CXSPRCLTYPE changes inside a packet", name, stream));
      if (snz_tb_flit::map_end(entry)) begin
        int unsigned words;
        words = snz_tb_flit::map_end_ptr(entry) + 1;
        for (int b = 0; b < 4 * words; b++) p.data.push_back(f.slots[i][8*b+:8]);
        bytes_new  += 4 * words;
        p.end_error = snz_tb_flit::map_end_error(entry);
        p.group_end = snz_tb_flit::map_group_end(entry);
        open_pkt[stream] = null;
        if (model != null) model.wire_check(die, stream, p, rx_offset());
      end else begin
        for (int b = 0; b < 16; b++) p.data.push_back(f.slots[i][8*b+:8]);
        bytes_new += 16;

        // Only a group end forced at 32 slots falls inside a packet, and the
        // model checks where
        if (snz_tb_flit::map_group_end(entry)) begin
          if (p.mid_slot != 0) snz_tb_log::fail($sformatf("%s: stream %0d two group ends inside a packet", name, stream));
          p.mid_slot = p.data.size() / 16;
        end
      end
    end

    if (group_stream >= 0) spills++;

    // Remote pool conservation, within one session of the link
    for (int s = 0; s < cfg.ports; s++) begin
      longint outstanding;
      if (count[s] == 0 || restart_pending || partner.restart_pending) continue;
      outstanding = consumed[s] - partner.freed_abs[s];
      if (outstanding > max_outstanding[s]) max_outstanding[s] = outstanding;
      snz_tb_log::check(outstanding <= cfg.pool_slots,
                        $sformatf("%s: stream %0d has %0d slots in a %0d-slot far pool",
                                  name, s, outstanding, cfg.pool_slots));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FEC mode
  // ---------------------------------------------------------------------------
  // Parity and CRC by the testbench's own code, then the header extension
  // and selective replay
  function void fec_evaluate();
    bit [2047:0] coded;
    snz_tb_flit  f;
    snz_tb_fec_encode(window, coded);
    snz_tb_log::check(coded[2047:2016] == window[2047:2016],
                      $sformatf("%s: CRC %08x on the wire, zlib with zero parity bytes gives %08x",
                                name, window[2047:2016], coded[2047:2016]));
    if (coded[2047:2016] != window[2047:2016]) return;
    snz_tb_log::check(coded[1919:1856] == window[1919:1856],
                      $sformatf("%s: parity %016x on the wire, the Reed-Solomon code gives %016x",
                                name, window[1919:1856], coded[1919:1856]));
    if (coded[1919:1856] != window[1919:1856]) return;
    f = new();
    f.unpack_fec(window);
    link_started = 1'b1;
    in_data      = 1'b1;
    session_data = 1'b1;
    snz_tb_log::check(!partial_marker,
                      $sformatf("%s: flits after alignment markers on fewer than %0d lanes", name, cfg.data_lanes));
    flits++;
    fec_choose_faults(f);
    fec_check_header(f);
    fec_take_acknowledge(f);
    take_freed(f);
    if (f.slot_count == 0) begin
      idles++;
      fec_replay_next = -1;
      snz_tb_log::check(f.seq9() == fec_next,
                        $sformatf("%s: idle flit sequence %0d, next data flit is %0d", name, f.seq9(), fec_next));
      if (!restart_pending && 9'(fec_next - (partner.fec_ack_good + 1)) >= cfg.retry_depth) window_full_idles++;
    end else begin
      fec_data_flit(f);
    end
  endfunction

  // The transmitter has stopped for a retrain, and acknowledges that reach
  // it from now on may be ignored, so only those settled by now are kept
  function void fec_break();
    while (fec_ack_time.size() != 0 && fec_ack_time[0] + ack_slack <= window_time) begin
      fec_ack_settled = fec_ack_value.pop_front();
      void'(fec_ack_time.pop_front());
    end
    fec_ack_time.delete();
    fec_ack_value.delete();
    fec_replay_next = -1;
  endfunction

  function void fec_check_header(snz_tb_flit f);
    snz_tb_log::check(f.reserved == 0, {name, ": reserved header bits set"});
    snz_tb_log::check(f.slot_count <= cfg.slot_limit, $sformatf("%s: slot count %0d", name, f.slot_count));
    for (int i = 0; i < 13; i++) begin
      if (i >= f.slot_count) begin
        snz_tb_log::check(f.map[i] == 0 && f.slots[i] == 0,
                          $sformatf("%s: unused payload slot %0d not zero", name, i));
      end
    end
    snz_tb_log::check(f.map[13] == 0, $sformatf("%s: slot map entry 13 is %0d", name, f.map[13]));
    for (int s = cfg.ports; s < 4; s++) begin
      snz_tb_log::check(f.freed[s] == 0, $sformatf("%s: freed count of absent stream %0d", name, s));
    end
    snz_tb_log::check(!f.nak, {name, ": header NAK bit set"});
    snz_tb_log::check(f.ext_reserved == 0, {name, ": reserved extension bits set"});
    if (!f.nak_valid) begin
      snz_tb_log::check(f.nak_first == 0 && f.nak_count == 0,
                        $sformatf("%s: NAK first %0d count %0d with NAK valid 0", name, f.nak_first, f.nak_count));
    end else begin
      snz_tb_log::check(f.nak_count >= 1 && f.nak_count <= cfg.retry_depth,
                        $sformatf("%s: NAK count %0d", name, f.nak_count));
      nak_runs++;
      nak_run_first.push_back(f.nak_first);
      nak_run_count.push_back(f.nak_count);
      nak_run_time.push_back(window_time);
    end
  endfunction

  function void fec_take_acknowledge(snz_tb_flit f);
    int unsigned ack;
    int unsigned ahead;
    int unsigned unsent;
    if (restart_pending || partner.restart_pending) return;
    ack    = f.ack9();
    ahead  = 9'(ack - fec_ack_tx);
    unsent = 9'(partner.fec_next - 1 - ack);
    snz_tb_log::check(ahead <= cfg.retry_depth,
                      $sformatf("%s: acknowledge went back from %0d to %0d", name, fec_ack_tx, ack));
    snz_tb_log::check(unsent <= cfg.retry_depth,
                      $sformatf("%s: acknowledge %0d for a flit not sent (next %0d)", name, ack, partner.fec_next));
    // The far transmitter's data stream has broken for a retrain, so its
    // receiver may already be realigning and drop this flit
    if (!corrupt_now) begin
      fec_ack_good = ack;
      if (partner.in_data) begin
        partner.fec_ack_time.push_back(window_time + rx_offset());
        partner.fec_ack_value.push_back(ack);
      end
    end
    if (ahead != 0 && ahead <= cfg.retry_depth && partner.fec_store[ack] != null) begin
      longint loop;
      loop = snz_tb_cycle + rx_offset() - partner.fec_t_sent[ack];
      loop_count++;
      loop_sum += loop;
      if (loop < loop_min) loop_min = loop;
      if (loop > loop_max) loop_max = loop;
    end
    fec_ack_tx = ack;
  endfunction

  // New data flits in order, and replays of sent flits that the far
  // transmitter cannot yet have seen acknowledged
  function void fec_data_flit(snz_tb_flit f);
    int unsigned seq;
    int unsigned behind;
    bit          checked;
    seq     = f.seq9();
    behind  = 9'(fec_next - seq);
    checked = !restart_pending && !partner.restart_pending;
    if (seq == fec_next) begin
      fec_replay_next = -1;
      if (checked) begin
        snz_tb_log::check(9'(seq - (partner.fec_ack_good + 1)) < cfg.retry_depth,
                          $sformatf("%s: data flit %0d beyond the retry window (far acknowledge %0d)",
                                    name, seq, partner.fec_ack_good));
      end
      fec_sent_count[seq] = 1;
      fec_store[seq]      = f;
      fec_t_sent[seq]     = window_time;
      store[f.seq]        = f;
      t_sent[f.seq]       = window_time;
      fec_next            = 9'(fec_next + 1);
      next_seq            = 8'(fec_next);
      data_new++;
      slots_new += f.slot_count;
      unpack_slots(f);
      if (turns != null) turns.flit(f, window_time);
    end else if (behind >= 1 && behind <= cfg.retry_depth) begin
      replays++;
      if (int'(seq) != fec_replay_next) replay_starts++;
      fec_replay_next  = 9'(seq + 1);
      last_replay_time = window_time;
      fec_sent_count[seq]++;
      snz_tb_log::check(fec_store[seq] != null && fec_store[seq].same_content(f),
                        $sformatf("%s: replayed flit %0d differs from its first send", name, seq));
      while (fec_ack_time.size() != 0 && fec_ack_time[0] + ack_slack <= window_time) begin
        fec_ack_settled = fec_ack_value.pop_front();
        void'(fec_ack_time.pop_front());
      end
      if (checked) begin
        snz_tb_log::check(9'(seq - (fec_ack_settled + 1)) < 9'(fec_next - (fec_ack_settled + 1)),
                          $sformatf("%s: replayed flit %0d was acknowledged (%0d) more than %0d clocks before",
                                    name, seq, fec_ack_settled, ack_slack));
      end
    end else begin
      fec_replay_next = -1;
      snz_tb_log::fail($sformatf("%s: data flit sequence %0d, next is %0d", name, seq, fec_next));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FEC mode faults
  // ---------------------------------------------------------------------------
  // Every request waits for a flit of its kind. All loss requests that match
  // a flit are taken by it and make it bad once. A flit that stays good
  // takes the oldest matching symbol request, one per flit.
  function bit need_fec(string what);
    snz_tb_log::check(fec, $sformatf("%s: %s needs a FEC build", name, what));
    return fec;
  endfunction

  function fault_t make_request(fault_e fault, snz_tb_flit_kind_e kind);
    fault_t request;
    request.fault    = fault;
    request.kind     = kind;
    request.seq      = 0;
    request.send     = 0;
    request.count    = 0;
    request.codeword = 0;
    request.sym_a    = 0;
    request.sym_b    = 0;
    request.lane     = 0;
    request.value    = '0;
    return request;
  endfunction

  function void lose_data(int unsigned seq, int unsigned send);
    fault_t request;
    if (!need_fec("lose_data")) return;
    if (seq >= 512) begin
      snz_tb_log::fail($sformatf("%s: lose_data of sequence %0d", name, seq));
      return;
    end
    request       = make_request(FAULT_LOSE_DATA, FLIT_ANY);
    request.seq   = seq;
    request.send  = send;
    lose_q.push_back(request);
  endfunction

  function void lose_next(snz_tb_flit_kind_e kind, int unsigned count);
    fault_t request;
    if (!need_fec("lose_next") || count == 0) return;
    request       = make_request(FAULT_LOSE_NEXT, kind);
    request.count = count;
    lose_q.push_back(request);
  endfunction

  function void lose_rate(int unsigned ppm, bit data_only);
    if (!need_fec("lose_rate")) return;
    lose_ppm       = ppm;
    lose_data_only = data_only;
  endfunction

  function void symbol_error(int unsigned codeword, int unsigned symbol, bit [7:0] value,
                             snz_tb_flit_kind_e kind);
    fault_t request;
    if (!need_fec("symbol_error")) return;
    if (codeword >= 4 || symbol >= 64 || value == 0) begin
      snz_tb_log::fail($sformatf("%s: symbol_error in codeword %0d symbol %0d of value %0d",
                                 name, codeword, symbol, value));
      return;
    end
    request          = make_request(FAULT_SYMBOL, kind);
    request.codeword = codeword;
    request.sym_a    = symbol;
    request.value    = value;
    symbol_q.push_back(request);
  endfunction

  function void two_symbols(int unsigned codeword, int unsigned sym_a, int unsigned sym_b,
                            snz_tb_flit_kind_e kind);
    fault_t request;
    if (!need_fec("two_symbols")) return;
    if (codeword >= 4 || sym_a >= 64 || sym_b >= 64 || sym_a == sym_b) begin
      snz_tb_log::fail($sformatf("%s: two_symbols in codeword %0d symbols %0d and %0d",
                                 name, codeword, sym_a, sym_b));
      return;
    end
    request          = make_request(FAULT_TWO_SYMBOLS, kind);
    request.codeword = codeword;
    request.sym_a    = sym_a;
    request.sym_b    = sym_b;
    symbol_q.push_back(request);
  endfunction

  function void lane_flit(int unsigned logical_lane, snz_tb_flit_kind_e kind);
    fault_t request;
    if (!need_fec("lane_flit")) return;
    if (logical_lane >= cfg.data_lanes) begin
      snz_tb_log::fail($sformatf("%s: lane_flit on logical lane %0d of %0d", name, logical_lane, cfg.data_lanes));
      return;
    end
    request       = make_request(FAULT_LANE, kind);
    request.lane  = logical_lane;
    symbol_q.push_back(request);
  endfunction

  // Requests still waiting for their flit
  function int unsigned faults_pending();
    return lose_q.size() + symbol_q.size();
  endfunction

  // A request never placed has tested nothing
  function void faults_final();
    snz_tb_log::check(faults_pending() == 0,
                      $sformatf("%s: %0d fault request(s) never placed", name, faults_pending()));
  endfunction

  function bit kind_match(snz_tb_flit_kind_e kind, snz_tb_flit f);
    bit is_new;
    is_new = f.slot_count != 0 && f.seq9() == fec_next;
    case (kind)
      FLIT_ANY:    return 1'b1;
      FLIT_DATA:   return is_new;
      FLIT_REPLAY: return f.slot_count != 0 && !is_new;
      FLIT_IDLE:   return f.slot_count == 0;
      FLIT_NAK:    return f.nak_valid;
      default:     return 1'b0;
    endcase
  endfunction

  // Logical lane of a flit byte (the beat is the byte's 512-bit quarter)
  function int unsigned byte_lane(int unsigned byte_index);
    return (byte_index % (4 * cfg.data_lanes)) / 4;
  endfunction

  static function bit [2047:0] symbol_pattern(int unsigned codeword, int unsigned symbol, bit [7:0] value);
    bit [2047:0] pattern;
    pattern = '0;
    pattern[8*(4*symbol+codeword)+:8] = value;
    return pattern;
  endfunction

  function bit [2047:0] lane_pattern(int unsigned logical_lane);
    bit [2047:0] pattern;
    pattern = '0;
    for (int k = 0; k < int'(cfg.beats); k++) pattern[512*k+32*logical_lane+:32] = '1;
    return pattern;
  endfunction

  // The far decoder's view of this flit with the pattern added, and the
  // logical lanes of the symbols it corrects
  function outcome_e classify(bit [2047:0] pattern, output int unsigned lanes [$]);
    bit [2047:0] damaged;
    bit [2047:0] fixed;
    bit [2047:0] original;
    bit [7:0]    status;
    bit [23:0]   positions;
    bit          uncorrectable;
    lanes.delete();
    damaged = window ^ pattern;
    snz_tb_fec_decode(damaged, fixed, status, positions);
    uncorrectable = 1'b0;
    for (int c = 0; c < 4; c++) begin
      if (status[2*c+:2] == FEC_CORRECTED) lanes.push_back(byte_lane(4 * positions[6*c+:6] + c));
      if (status[2*c+:2] == FEC_UNCORRECTABLE) uncorrectable = 1'b1;
    end
    if (uncorrectable) return OUTCOME_UNCORRECTABLE;
    fixed[1919:1856]    = '0;
    original            = window;
    original[1919:1856] = '0;
    if (snz_tb_crc32(fixed[2015:0]) != fixed[2047:2016]) return OUTCOME_BAD_CRC;
    if (fixed != original) return OUTCOME_UNDETECTED;
    return lanes.size() != 0 ? OUTCOME_CORRECTED : OUTCOME_CLEAN;
  endfunction

  // Two symbol errors in one codeword that the far adapter must find bad
  function bit bad_pattern(int codeword, int sym_a, int sym_b, output bit [2047:0] pattern);
    int unsigned lanes [$];
    outcome_e    outcome;
    repeat (32) begin
      int unsigned c;
      int unsigned a;
      int unsigned b;
      c = codeword >= 0 ? codeword : fault_rng.range(0, 3);
      a = sym_a >= 0 ? sym_a : fault_rng.range(0, 63);
      b = sym_b >= 0 ? sym_b : fault_rng.range(0, 62);
      if (sym_b < 0 && b >= a) b++;
      pattern = symbol_pattern(c, a, 8'(fault_rng.range(1, 255))) ^ symbol_pattern(c, b, 8'(fault_rng.range(1, 255)));
      outcome = classify(pattern, lanes);
      if (outcome == OUTCOME_UNCORRECTABLE || outcome == OUTCOME_BAD_CRC) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void fec_choose_faults(snz_tb_flit f);
    bit          bad;
    bit          is_data;
    int unsigned send;
    bit [2047:0] pattern;
    corrupt_now = 1'b0;
    is_data     = f.slot_count != 0;
    send        = is_data && f.seq9() != fec_next ? fec_sent_count[f.seq9()] : 0;
    bad         = 1'b0;

    // Losses
    for (int i = 0; i < lose_q.size(); i++) begin
      bit hit;
      if (lose_q[i].fault == FAULT_LOSE_DATA) begin
        hit = is_data && lose_q[i].seq == f.seq9() && lose_q[i].send == send;
      end else begin
        hit = kind_match(lose_q[i].kind, f);
      end
      if (!hit) continue;
      bad = 1'b1;
      if (lose_q[i].fault == FAULT_LOSE_NEXT && lose_q[i].count > 1) begin
        lose_q[i].count--;
      end else begin
        lose_q.delete(i);
        i--;
      end
    end
    if (lose_ppm != 0 && (is_data || !lose_data_only) && fault_rng.ppm(lose_ppm)) bad = 1'b1;
    if (bad) begin
      if (!bad_pattern(-1, -1, -1, pattern)) begin
        snz_tb_log::fail($sformatf("%s: no two-symbol error found that makes the flit bad", name));
        return;
      end
      place(f, pattern, 1'b1, 1'b0);
      return;
    end

    // One symbol request
    foreach (symbol_q[i]) begin
      fault_t request;
      if (!kind_match(symbol_q[i].kind, f)) continue;
      request = symbol_q[i];
      symbol_q.delete(i);
      case (request.fault)
        FAULT_SYMBOL: begin
          pattern = symbol_pattern(request.codeword, request.sym_a, request.value);
          place(f, pattern, 1'b0, 1'b1);
        end
        FAULT_TWO_SYMBOLS: begin
          if (!bad_pattern(request.codeword, request.sym_a, request.sym_b, pattern)) begin
            snz_tb_log::fail($sformatf("%s: two_symbols in codeword %0d symbols %0d and %0d never made a bad flit",
                                       name, request.codeword, request.sym_a, request.sym_b));
            return;
          end
          place(f, pattern, 1'b1, 1'b0);
        end
        default: begin
          place(f, lane_pattern(request.lane), 1'b0, 1'b0);
        end
      endcase
      break;
    end
  endfunction

  // Flips into the PHY, and the counts of what the far decoder will see. A
  // single symbol error must be corrected, and a loss must be bad.
  function void place(snz_tb_flit f, bit [2047:0] pattern, bit want_bad, bit want_good);
    int unsigned lanes [$];
    outcome_e    outcome;
    bit          bad;
    outcome = classify(pattern, lanes);
    bad     = outcome == OUTCOME_UNCORRECTABLE || outcome == OUTCOME_BAD_CRC;
    if (outcome == OUTCOME_UNDETECTED || outcome == OUTCOME_CLEAN || (want_bad && !bad) || (want_good && bad)) begin
      snz_tb_log::fail($sformatf("%s: fault on flit %0d would be %s at the far decoder", name, f.seq9(),
                                 outcome.name()));
      return;
    end
    for (int k = 0; k < int'(cfg.beats); k++) begin
      for (int l = 0; l < int'(cfg.data_lanes); l++) begin
        if (pattern[512*k+32*l+:32] != '0) begin
          if (!flip_add(window_time + k, used[l], pattern[512*k+32*l+:32])) return;
        end
      end
    end
    foreach (lanes[i]) fec_corrected_lane[lanes[i]]++;
    last_outcome    = outcome;
    last_fault_time = window_time;
    if (bad) begin
      corrupt_now = 1'b1;
      corrupted++;
      if (f.slot_count == 0) fec_bad_idle++;
      else fec_bad_data++;
      if (f.slot_count != 0 && f.seq9() == fec_next) fec_bad_new++;
      if (f.slot_count != 0 && f.seq9() != fec_next) fec_bad_replay++;
      if (f.nak_valid) fec_bad_nak++;
      if (outcome == OUTCOME_UNCORRECTABLE) fec_bad_uncorrectable++;
      else fec_bad_after_correction++;
    end else begin
      fec_corrected_inj += lanes.size();
      fec_corrected_flits++;
    end
  endfunction

  task run();
    forever begin
      @(posedge pif.clk);
      if (active) sample();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Behavioral flit transmitter for the monitor self-test
// -----------------------------------------------------------------------------
// Packs whole groups of each stream into flits, one run per stream per flit,
// acknowledges and frees at once through its partner, and drives the lanes
// with alignment markers first.
class snz_tb_flit_source;
  snz_tb_cfg            cfg;
  virtual snz_tb_phy_if pif;
  snz_tb_rng            rng;
  snz_tb_model          model;
  snz_tb_flit_source    partner;
  int unsigned          die;

  bit [10:0]            slot_map [4][$];
  bit [127:0]           slot_data [4][$];
  bit [8:0]             seq;
  longint               consumed [4];
  bit [8:0]             seq_done;
  bit [8:0]             seq_pending;
  longint               consumed_done [4];
  longint               consumed_pending [4];
  bit [67:0]            failing;
  int unsigned          lanes [$];
  int unsigned          align_clocks = 96;
  int                   stream_now   = -1;
  longint               sent;

  // Impairments for the negative checks
  bit                   corrupt_next;
  bit                   freeze_ack;
  bit                   freeze_freed;
  bit [8:0]             frozen_ack;
  longint               frozen_freed [4];

  // FEC mode: replays of sent flits, NAK runs to carry, and one spoiled
  // field in the next idle flit (or the next replay) for the negative checks
  typedef enum int unsigned {
    SPOIL_NONE,
    SPOIL_PARITY,
    SPOIL_CRC,
    SPOIL_EXT_RESERVED,
    SPOIL_NAK_FIELDS,
    SPOIL_NAK_COUNT,
    SPOIL_NAK_BIT,
    SPOIL_MAP13,
    SPOIL_REPLAY_CONTENT
  } spoil_e;

  bit                   fec;
  snz_tb_flit           sent_flits [512];
  int unsigned          replay_q [$];
  int unsigned          nak_first_q [$];
  int unsigned          nak_count_q [$];
  spoil_e               spoil;
  longint               replays_sent;

  function new(snz_tb_cfg c, virtual snz_tb_phy_if p, snz_tb_model m, int unsigned die_index);
    cfg   = c;
    pif   = p;
    model = m;
    die   = die_index;
    rng   = new(c.seed, 300 + die_index);
    fec   = c.die_fec(die_index);
    spoil = SPOIL_NONE;
    seq   = 0;
    seq_done    = 0;
    seq_pending = 0;
    for (int s = 0; s < 4; s++) begin
      consumed[s]         = 0;
      consumed_done[s]    = 0;
      consumed_pending[s] = 0;
    end
    set_failing('0);
  endfunction

  function void set_failing(bit [67:0] mask);
    failing = mask;
    lanes.delete();
    for (int l = 0; l < cfg.phys_lanes && lanes.size() < cfg.data_lanes; l++) begin
      if (!mask[l]) lanes.push_back(l);
    end
  endfunction

  function void add_packet(int unsigned stream, int unsigned len, bit group_last);
    snz_tb_pkt   p;
    int unsigned count;
    p = new();
    for (int unsigned b = 0; b < len; b++) p.data.push_back(8'(rng.next()));
    p.prcltype  = 3'(rng.next());
    p.end_error = rng.percent(20);
    p.group_end = group_last;
    p.id        = sent;
    p.data[0]   = 8'(sent);
    p.data[1]   = 8'(sent >> 8);
    sent++;
    model.put(die, stream, p);
    count = p.slots();
    for (int unsigned i = 0; i < count; i++) begin
      bit [127:0] data;
      bit         fin;
      data = '0;
      for (int unsigned b = 0; b < 16 && 16 * i + b < len; b++) data[8*b+:8] = p.data[16*i+b];
      fin = i + 1 == count;
      slot_map[stream].push_back(snz_tb_flit::make_map(stream, i == 0, fin, fin ? ((len - 16 * i) / 4 - 1) : 0,
                                                       fin ? p.end_error : 1'b0, fin ? group_last : 1'b0,
                                                       p.prcltype));
      slot_data[stream].push_back(data);
    end
  endfunction

  function bit [8:0] ack_value();
    if (freeze_ack) return frozen_ack;
    return 9'((partner.seq_done + cfg.seq_modulo - 1) % cfg.seq_modulo);
  endfunction

  // Fresh acknowledge, NAK run and freed counts of every flit sent
  function void fill_fresh(snz_tb_flit f);
    bit [8:0] ack;
    for (int s = 0; s < 4; s++) begin
      f.freed[s] = s < int'(cfg.ports) ? 11'(freeze_freed ? frozen_freed[s] : partner.consumed_done[s]) : '0;
    end
    ack       = ack_value();
    f.ack     = ack[7:0];
    f.ack_msb = ack[8];
    if (fec && nak_first_q.size() != 0) begin
      f.nak_valid = 1'b1;
      f.nak_first = 9'(nak_first_q.pop_front());
      f.nak_count = 9'(nak_count_q.pop_front());
    end
  endfunction

  function snz_tb_flit replay_flit(int unsigned number);
    snz_tb_flit f;
    snz_tb_flit first;
    f     = new();
    first = sent_flits[number];
    fill_fresh(f);
    f.slot_count = first.slot_count;
    f.seq        = first.seq;
    f.seq_msb    = first.seq_msb;
    for (int i = 0; i < 14; i++) begin
      f.map[i]   = first.map[i];
      f.slots[i] = first.slots[i];
    end
    if (spoil == SPOIL_REPLAY_CONTENT) begin
      f.slots[0][0] = ~f.slots[0][0];
      spoil         = SPOIL_NONE;
    end
    replays_sent++;
    return f;
  endfunction

  function void spoil_idle(snz_tb_flit f);
    case (spoil)
      SPOIL_EXT_RESERVED: f.ext_reserved[5] = 1'b1;
      SPOIL_NAK_FIELDS: begin
        f.nak_valid = 1'b0;
        f.nak_first = 9'd3;
      end
      SPOIL_NAK_COUNT: begin
        f.nak_valid = 1'b1;
        f.nak_count = '0;
      end
      SPOIL_NAK_BIT: f.nak = 1'b1;
      SPOIL_MAP13:   f.map[13] = 11'h004;
      default: ;
    endcase
  endfunction

  function snz_tb_flit build();
    snz_tb_flit  f;
    int unsigned used;
    int          first;
    if (fec && replay_q.size() != 0) return replay_flit(replay_q.pop_front());
    f = new();
    fill_fresh(f);
    used = 0;

    // Finish a spilled group first, then whole groups round robin
    first = stream_now >= 0 ? stream_now : int'(rng.range(0, cfg.ports - 1));
    for (int k = 0; k < int'(cfg.ports) && used < cfg.slot_limit; k++) begin
      int s;
      s = (first + k) % cfg.ports;
      while (used < cfg.slot_limit && slot_map[s].size() != 0) begin
        bit [10:0] entry;
        entry = slot_map[s].pop_front();
        f.map[used]   = entry;
        f.slots[used] = slot_data[s].pop_front();
        used++;
        consumed[s]++;
        stream_now = snz_tb_flit::map_group_end(entry) ? -1 : s;
        if (snz_tb_flit::map_group_end(entry)) break;
      end
      if (stream_now >= 0) break;
    end
    f.slot_count = 4'(used);
    f.seq        = seq[7:0];
    f.seq_msb    = seq[8];
    if (used != 0) begin
      sent_flits[seq] = f;
      seq = 9'((seq + 1) % cfg.seq_modulo);
    end else if (spoil != SPOIL_NONE && spoil != SPOIL_REPLAY_CONTENT) begin
      spoil_idle(f);
    end
    return f;
  endfunction

  task run();
    longint      count;
    bit [2047:0] bits;
    count = 0;
    forever begin
      @(negedge pif.clk);

      // What the far monitor has seen whole by now
      seq_done = seq_pending;
      for (int s = 0; s < 4; s++) consumed_done[s] = consumed_pending[s];
      pif.tx = '0;
      if (count < align_clocks) begin
        if (count % 32 == 0) foreach (lanes[i]) pif.tx[lanes[i]] = ALIGN_MARKER;
      end else begin
        int unsigned beat;
        beat = int'((count - align_clocks) % cfg.beats);
        if (beat == 0) begin
          snz_tb_flit f;
          f = build();
          if (fec) begin
            bits = f.pack_fec();
            if (f.slot_count == 0 && spoil == SPOIL_PARITY) bits[1856+rng.range(0, 63)] ^= 1'b1;
            if (f.slot_count == 0 && spoil == SPOIL_CRC) bits[2016+rng.range(0, 31)] ^= 1'b1;
            if (f.slot_count == 0 && spoil != SPOIL_REPLAY_CONTENT) spoil = SPOIL_NONE;
          end else begin
            bits = f.pack();
          end
          if (corrupt_next) begin
            bits[rng.range(0, 2047)] ^= 1'b1;
            corrupt_next = 1'b0;
          end
        end
        foreach (lanes[i]) pif.tx[lanes[i]] = bits[512*beat+32*i+:32];
        if (beat == cfg.beats - 1) begin
          seq_pending = seq;
          for (int s = 0; s < 4; s++) consumed_pending[s] = consumed[s];
        end
      end
      count++;
    end
  endtask
endclass
