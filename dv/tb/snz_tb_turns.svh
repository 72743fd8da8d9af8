// =============================================================================
// snz_tb_turns.svh
// Packer turns on the lanes against the quantum rule
// =============================================================================

// -----------------------------------------------------------------------------
// Turn checker of one direction
// -----------------------------------------------------------------------------
// A run is a sequence of consecutive payload slots of one stream in the new
// data flits. Each run is held to the deficit rules of the packer with the
// quanta that the port may have been given, which follow from the QUANTUM
// writes and their APB times. Every port keeps the set of deficits that its
// turns so far allow, carried from one turn to the next, so a turn sized by
// one quantum and charged with another leaves a deficit that the following
// turns do not accept.
//
// A run is one turn unless every other port may have had nothing eligible
// at one of its group ends, and a turn ends with deficit left only if its
// port may have had nothing eligible. Both are decided from the ingress
// arrival of the next group and the freed counts on the far lanes, at the
// earliest clock in which the packer can have chosen the flit in question.
// Where neither is certain, the model lets the turn end there as well.
class snz_tb_turn_check extends snz_tb_sink;
  snz_tb_cfg          cfg;
  snz_tb_sink         next;
  snz_tb_lane_monitor lmon;
  snz_tb_lane_monitor far;
  string              name = "review_quantum_write";

  // Clocks between the choice of a payload and its first lane word. A
  // payload chosen in clock s is in the output register at s + 2, and the
  // link layer and the lane unit add at least 4 more, so early_gap is short
  // of the least latency. The packer holds at most two payloads when it
  // chooses, so flit n is chosen only after flit n - 3 has gone to the link
  // layer, which puts it on the lanes 6 clocks later in the large build and
  // at most 10 in the small build, where it waits for beat 0. An ingress
  // group reaches the queue view within 2 clocks of its last CXS flit, and
  // a freed count within about 10 clocks of its last far lane word.
  // late_gap, ingress_gap and freed_gap carry a margin over these figures.
  int unsigned        early_gap   = 6;
  int unsigned        late_gap;
  int unsigned        ingress_gap = 6;
  int unsigned        freed_gap   = 16;

  // Collection and judgment
  bit                 collecting;
  bit                 judging;
  longint             flit_time [$];
  longint             wire_slots [4];
  longint             session_base [4];
  longint             ingress_slots [4];
  longint             group_slots_at [4][$];
  longint             group_time [4][$];
  longint             freed_history [4][4096];
  longint             history_start;

  // QUANTUM writes: value k of a port holds from write k on
  int unsigned        quantum [4][$];
  longint             write_start [$];
  longint             write_done [$];

  // Run in progress, with the flits of the first and last slot of each group
  int                 run_port = -1;
  longint             run_first;
  longint             run_last;
  longint             run_slots;
  bit                 run_judged;
  int unsigned        open_group;
  longint             open_flit;
  int unsigned        group_length [$];
  longint             group_first [$];
  longint             group_last [$];

  // Deficits still possible at the end of the last turn, bit k for -k
  bit [31:0]          carries [4];

  // After a disagreement the next turn of the port is not checked. It is
  // tried against the deficit left by the quantum that the rule allows and
  // by the quantum that sized the failing turn.
  bit                 diagnosing [4];
  int                 charged_allowed [4][$];
  int                 charged_sized [4][$];

  // Results
  longint             turns;
  longint             exact;
  longint             single_quantum;
  longint             new_quantum;
  longint             straddling;
  longint             straddle_old;
  longint             straddle_new;
  longint             straddle_either;
  longint             open_ends;
  longint             open_joins;
  longint             unchecked;
  longint             disagreements;

  function new(snz_tb_cfg c, snz_tb_lane_monitor near_lanes, snz_tb_lane_monitor far_lanes);
    cfg      = c;
    lmon     = near_lanes;
    far      = far_lanes;
    late_gap = c.is_small ? 12 : 8;
    for (int p = 0; p < 4; p++) carries[p] = '1;
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  // Ingress packets of die A: the clock in which each group became whole
  virtual function void put(int unsigned die, int unsigned port, snz_tb_pkt pkt);
    if (collecting && die == 0) begin
      ingress_slots[port] += pkt.slots();
      if (pkt.group_end) begin
        group_slots_at[port].push_back(ingress_slots[port]);
        group_time[port].push_back(pkt.t_last);
      end
    end
    if (next != null) next.put(die, port, pkt);
  endfunction

  // Write k of QUANTUM, announced before PSEL rises and therefore open
  // until the clock of PREADY is known. Runs are judged as they leave, and
  // one that began during a write can leave before its PREADY.
  function void write_begin(bit [31:0] value);
    write_start.push_back(snz_tb_cycle);
    write_done.push_back(longint'(64'h7FFF_FFFF_FFFF_FFFF) - 1);
    for (int p = 0; p < 4; p++) quantum[p].push_back(value[8*p+:8]);
  endfunction

  function void write_end(longint started, longint done);
    write_start[write_start.size()-1] = started;
    write_done[write_done.size()-1]   = done;
  endfunction

  // Called before the first packet of the traffic
  function void start(bit [31:0] value);
    collecting    = 1'b1;
    history_start = snz_tb_cycle;
    for (int p = 0; p < 4; p++) session_base[p] = lmon.consumed[p];
    write_begin(value);
    write_end(-1, -1);
  endfunction

  // Freed counts of the far receiver as they left its lanes, every clock
  task run();
    forever begin
      @(posedge lmon.pif.clk);
      for (int p = 0; p < 4; p++) freed_history[p][snz_tb_cycle % 4096] = far.freed_abs[p];
    end
  endtask

  // New data flit on the lanes, after the lane monitor has taken its slots
  function void flit(snz_tb_flit f, longint time_seen);
    longint n;
    if (!collecting) return;
    n = flit_time.size();
    flit_time.push_back(time_seen);
    for (int i = 0; i < f.slot_count && i < 14; i++) begin
      int unsigned stream;
      stream = snz_tb_flit::map_stream(f.map[i]);
      if (int'(stream) != run_port) begin
        if (run_port >= 0) end_run();
        run_port   = stream;
        run_first  = n;
        run_slots  = 0;
        open_group = 0;
        run_judged = judging;
        group_length.delete();
        group_first.delete();
        group_last.delete();
      end
      if (open_group == 0) open_flit = n;
      run_last = n;
      run_slots++;
      open_group++;
      wire_slots[stream]++;
      if (snz_tb_flit::map_group_end(f.map[i])) begin
        group_length.push_back(open_group);
        group_first.push_back(open_flit);
        group_last.push_back(n);
        open_group = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  function longint chosen_before(longint n);
    return flit_time[n] - early_gap;
  endfunction

  function longint chosen_after(longint n);
    if (n < 3) return -1;
    return flit_time[n-3] - late_gap;
  endfunction

  // Quanta of the writes that may be in force when a turn whose first slot
  // is in flit n begins: the last write completed before the earliest
  // choice, up to the last started before the latest. A turn chosen in the
  // clock after PREADY is counted as inside the write.
  function void quanta_at(int unsigned p, longint n, ref int unsigned values [$], output int first_write,
                          output int last_write);
    longint earliest;
    longint latest;
    earliest    = chosen_after(n);
    latest      = chosen_before(n);
    first_write = 0;
    last_write  = 0;
    for (int k = 1; k < write_start.size(); k++) begin
      if (write_done[k] + 1 < earliest) first_write = k;
      if (write_start[k] <= latest) last_write = k;
    end
    values.delete();
    for (int k = first_write; k <= last_write; k++) begin
      bit seen;
      seen = 1'b0;
      foreach (values[i]) if (values[i] == quantum[p][k]) seen = 1'b1;
      if (!seen) values.push_back(quantum[p][k]);
    end
  endfunction

  // The group after the first sent slots of port p was whole in the ingress
  // queue by clock t, and the far pool had room for it, counting only the
  // freed slots reported on the far lanes early enough to reach the packer
  function bit eligible(int unsigned p, longint sent, longint t);
    longint length;
    longint reported;
    longint lag;
    int     index;
    index = -1;
    foreach (group_slots_at[p][i]) begin
      if (group_slots_at[p][i] > sent) begin
        index = i;
        break;
      end
    end
    if (index < 0 || t < 0 || group_time[p][index] + ingress_gap > t) return 1'b0;
    length = group_slots_at[p][index] - sent;
    lag    = far.rx_offset() + freed_gap;
    if (t - lag < history_start || snz_tb_cycle - (t - lag) >= 4000) return 1'b0;
    reported = freed_history[p][(t - lag) % 4096];
    return longint'(cfg.pool_slots) - (session_base[p] + sent - reported) >= (length > 14 ? 32 : length);
  endfunction

  // Some other port could take a turn at once in clock t
  function bit other_eligible(int unsigned p, longint t);
    for (int r = 0; r < int'(cfg.ports); r++) begin
      if (r != int'(p) && eligible(r, wire_slots[r], t)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One run
  // ---------------------------------------------------------------------------
  function void end_run();
    int unsigned p;
    longint      sent;
    int unsigned values [$];
    int          first_write;
    int          last_write;
    int          old_value;
    int          new_value;
    int          level [$];
    int          origin [$];
    bit [31:0]   left;
    bit          used_old;
    bit          used_new;
    bit          certain;
    bit          could_end;
    string       text;
    string       ending;

    p = run_port;
    for (int r = 0; r < int'(cfg.ports); r++) begin
      longint done;
      done = wire_slots[r] - (r == int'(p) ? run_slots : 0);
      while (group_slots_at[r].size() != 0 && group_slots_at[r][0] <= done) begin
        void'(group_slots_at[r].pop_front());
        void'(group_time[r].pop_front());
      end
    end
    if (!run_judged || !judging || open_group != 0 || run_first < 3) begin
      if (run_judged && judging) unchecked++;
      carries[p] = '1;
      return;
    end
    sent    = wire_slots[p] - run_slots;
    certain = 1'b1;
    if (diagnosing[p]) begin
      diagnose(p);
      unchecked++;
      carries[p]    = '1;
      diagnosing[p] = 1'b0;
      return;
    end

    // Deficit after the quantum of the first turn, tagged with that quantum
    quanta_at(p, run_first, values, first_write, last_write);
    old_value = quantum[p][first_write];
    new_value = quantum[p][last_write];
    text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    for (int k = 0; k < 32; k++) begin
      if (!carries[p][k]) continue;
      foreach (values[i]) add_level(level, origin, int'(values[i]) - k, values[i]);
    end

    // A group starts only on a positive deficit. At each group end the turn
    // goes on while its deficit is positive, and it ends there if the
    // deficit is spent or the port may have nothing eligible. The run then
    // continues with a new turn only if every other port may have nothing.
    foreach (group_length[j]) begin
      int          next_level [$];
      int          next_origin [$];
      longint      t;
      bit          others;
      bit          own;
      int unsigned later [$];
      int          later_first;
      int          later_last;
      next_level.delete();
      next_origin.delete();
      later.delete();
      foreach (level[i]) begin
        if (level[i] > 0) add_level(next_level, next_origin, level[i] - int'(group_length[j]), origin[i]);
      end
      sent += group_length[j];
      level  = next_level;
      origin = next_origin;
      if (j == group_length.size() - 1) break;

      t      = chosen_after(group_last[j]);
      others = other_eligible(p, t);
      own    = eligible(p, sent, t);
      if (others) continue;
      certain = 1'b0;
      open_joins++;
      quanta_at(p, group_first[j+1], later, later_first, later_last);
      next_level  = level;
      next_origin = origin;
      foreach (level[i]) begin
        if (level[i] > 0 && own) continue;
        foreach (later[q]) add_level(next_level, next_origin, (level[i] > 0 ? 0 : level[i]) + int'(later[q]), origin[i]);
      end
      level  = next_level;
      origin = next_origin;
    end

    // The last turn of the run ends with its deficit spent, or forfeits a
    // positive deficit if the port may have had nothing eligible
    could_end = !eligible(p, sent, chosen_after(run_last));
    if (could_end) begin
      certain = 1'b0;
      open_ends++;
    end
    left     = '0;
    used_old = 1'b0;
    used_new = 1'b0;
    foreach (level[i]) begin
      if (level[i] <= 0 && level[i] > -32) left[-level[i]] = 1'b1;
      else if (level[i] > 0 && could_end) left[0] = 1'b1;
      else continue;
      if (origin[i] == old_value) used_old = 1'b1;
      if (origin[i] == new_value) used_new = 1'b1;
    end

    turns++;
    if (certain) exact++;
    if (values.size() == 1) begin
      single_quantum++;
      if (first_write != 0 && quantum[p][first_write] != quantum[p][first_write-1]) new_quantum++;
    end else begin
      straddling++;
      if (used_old && used_new) straddle_either++;
      else if (used_new) straddle_new++;
      else if (used_old) straddle_old++;
    end

    ending = certain ? "one turn ending on its deficit" : "a turn may also end inside the run or with deficit left";
    snz_tb_log::check(left != 0,
                      $sformatf("%s: port %0d run of %0d slots in %0d groups (flits %0d to %0d, on the lanes from clock %0d, first chosen in clocks %0d to %0d) fits no quantum of%s with a deficit of %0d to %0d carried in (%s)",
                                name, p, run_slots, group_length.size(), run_first, run_last, flit_time[run_first],
                                chosen_after(run_first), chosen_before(run_first), text, -int'(highest(carries[p])),
                                -int'(lowest(carries[p])), ending));
    if (left == 0) begin
      disagreements++;
      explain(p, values, first_write, could_end);
      left = '1;
    end
    carries[p] = left;
  endfunction

  // ---------------------------------------------------------------------------
  // Diagnosis
  // ---------------------------------------------------------------------------
  // Deficit at the end of the run as one turn started at the given level,
  // and whether every group found a positive deficit
  function int run_end(int start, output bit fits);
    int level;
    level = start;
    fits  = start > 0;
    foreach (group_length[j]) begin
      if (level <= 0) fits = 1'b0;
      level -= int'(group_length[j]);
    end
    return level;
  endfunction

  // The quanta that size the run as one turn from one of the deficits
  function void sizing(int deficits [$], bit could_end, ref int unsigned found [$]);
    found.delete();
    for (int q = 1; q < 256; q++) begin
      foreach (deficits[i]) begin
        bit fits;
        int level;
        level = run_end(deficits[i] + q, fits);
        if (fits && (level <= 0 || could_end)) begin
          found.push_back(q);
          break;
        end
      end
    end
  endfunction

  function void explain(int unsigned p, int unsigned values [$], int first_write, bit could_end);
    int          deficits [$];
    int unsigned found [$];
    string       text;
    for (int k = 0; k < 32; k++) if (carries[p][k]) deficits.push_back(-k);
    sizing(deficits, could_end, found);
    text = "";
    foreach (found[i]) begin
      if (i == 0 || found[i] != found[i-1] + 1) text = {text, $sformatf(" %0d", found[i])};
      else if (i == found.size() - 1 || found[i+1] != found[i] + 1) text = {text, $sformatf("-%0d", found[i])};
    end
    snz_tb_log::info($sformatf("%s: port %0d run of %0d slots is sized by quanta%s. Write %0d of QUANTUM ran from clock %0d to %0d and took port %0d from %0d to %0d",
                               name, p, run_slots, text, first_write, write_start[first_write],
                               write_done[first_write], p, first_write > 0 ? quantum[p][first_write-1] : 0,
                               quantum[p][first_write]));
    charged_allowed[p].delete();
    charged_sized[p].delete();
    foreach (deficits[i]) begin
      foreach (values[v]) charged_allowed[p].push_back(deficits[i] + int'(values[v]) - int'(run_slots));
      foreach (found[f]) begin
        if (deficits[i] + int'(found[f]) - int'(run_slots) <= 0) begin
          charged_sized[p].push_back(deficits[i] + int'(found[f]) - int'(run_slots));
        end
      end
    end
    diagnosing[p] = 1'b1;
  endfunction

  // The run after a disagreement, as one turn with the quanta that the
  // rule allows
  function void diagnose(int unsigned p);
    int unsigned values [$];
    int          first_write;
    int          last_write;
    bit          after_allowed;
    bit          after_sized;
    quanta_at(p, run_first, values, first_write, last_write);
    after_allowed = 1'b0;
    after_sized   = 1'b0;
    foreach (values[v]) begin
      foreach (charged_allowed[p][i]) begin
        bit fits;
        int level;
        level = run_end(charged_allowed[p][i] + int'(values[v]), fits);
        if (fits && level <= 0) after_allowed = 1'b1;
      end
      foreach (charged_sized[p][i]) begin
        bit fits;
        int level;
        level = run_end(charged_sized[p][i] + int'(values[v]), fits);
        if (fits && level <= 0) after_sized = 1'b1;
      end
    end
    snz_tb_log::info($sformatf("%s: port %0d next run of %0d slots %s the deficit left by charging the allowed quantum, and %s the deficit left by the quantum that sized the failing run",
                               name, p, run_slots, verdict(after_allowed), verdict(after_sized)));
  endfunction

  static function void add_level(ref int level [$], ref int origin [$], input int value, input int from);
    foreach (level[i]) if (level[i] == value && origin[i] == from) return;
    level.push_back(value);
    origin.push_back(from);
  endfunction

  static function string verdict(bit fits);
    string text;
    text = "does not fit";
    if (fits) text = "fits";
    return text;
  endfunction

  static function int unsigned lowest(bit [31:0] set);
    for (int k = 0; k < 32; k++) if (set[k]) return k;
    return 0;
  endfunction

  static function int unsigned highest(bit [31:0] set);
    for (int k = 31; k >= 0; k--) if (set[k]) return k;
    return 0;
  endfunction

  function void report(longint writes);
    $display("MEASURE %s: %0d turns checked, %0d exact (one turn ending on its deficit), %0d with one possible quantum, %0d held to the new value of a completed write, %0d beginning during a write (%0d fit only the old value, %0d only the new, %0d either), %0d runs with an open end, %0d with an open join, %0d runs not checked, %0d disagreements, %0d writes",
             name, turns, exact, single_quantum, new_quantum, straddling, straddle_old, straddle_new,
             straddle_either, open_ends, open_joins, unchecked, disagreements, writes);
  endfunction
endclass
