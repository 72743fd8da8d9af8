// =============================================================================
// snz_tb_model.svh
// Transaction-level reference model and scoreboard
// =============================================================================

// -----------------------------------------------------------------------------
// Minimum, mean and maximum of a measured figure
// -----------------------------------------------------------------------------
class snz_tb_stat;
  string  name;
  longint count;
  longint sum;
  longint low;
  longint high;

  function new(string stat_name);
    name = stat_name;
    clear();
  endfunction

  function void clear();
    count = 0;
    sum   = 0;
    low   = 64'h7fff_ffff_ffff;
    high  = -64'h7fff_ffff_ffff;
  endfunction

  function void add(longint value);
    count++;
    sum += value;
    if (value < low) low = value;
    if (value > high) high = value;
  endfunction

  function string show();
    if (count == 0) return $sformatf("%s: no samples", name);
    return $sformatf("%s: min %0d mean %0.2f max %0d clocks (%0d samples)",
                     name, low, real'(sum) / real'(count), high, count);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reference model
// -----------------------------------------------------------------------------
// Stream p leaves die d at ingress p and must arrive at egress p of the other
// die: the same packets in the same order, byte for byte, with CXSPRCLTYPE,
// ENDERROR and the group ends that CXSLAST gave at the ingress. A group that
// reaches 32 slots is ended there by the ingress. A quarantine entry or clear
// ends a packet open at the ingress with one end-error slot, whose data is
// not compared, or else seals an open group on its last packet. Packets in
// flight at a link down or core reset may be lost or arrive closed with
// ENDERROR, and are counted, but every other packet must arrive exactly.
class snz_tb_model extends snz_tb_sink;
  snz_tb_cfg  cfg;
  snz_tb_pkt  egress_q [2][4][$];
  snz_tb_pkt  wire_q [2][4][$];
  longint     predicted [2][4];
  longint     delivered [2][4];
  longint     wired [2][4];
  longint     last_progress;

  // Forced group ends
  int unsigned group_count [2][4];
  longint     forced_at_end [2][4];
  longint     forced_inside [2][4];
  longint     cut_packets [2][4];

  // Groups sealed and packets closed by a port reset or quarantine
  snz_tb_pkt  last_put [2][4];
  longint     sealed [2][4];
  longint     closed_by_port [2][4];

  // Losses at a link down or core reset
  bit         loss_window;
  longint     loss_begin_time;
  longint     loss_window_end;
  longint     loss_events;
  longint     lost [2][4];
  longint     truncated [2][4];
  longint     lost_wire [2][4];
  bit         last_truncated;
  bit         measure;

  // Packets closed with ENDERROR before the link down that explains them
  // has been seen. The egress closes an open packet a few clocks after the
  // link goes down, which can be ahead of the testbench noticing it.
  longint     provisional_time [$];
  string      provisional_what [$];
  longint     provisional_window = 64;
  snz_tb_stat lat_in_single;
  snz_tb_stat lat_out_single;
  snz_tb_stat lat_in_multi;
  snz_tb_stat lat_out_multi;

  // Stimulus fingerprint, so that runs of two seeds can be compared
  longint     stimulus_packets;
  longint     stimulus_bytes;
  bit [31:0]  stimulus_hash = 32'h811C_9DC5;
  string      first_packet = "none";

  function new(snz_tb_cfg c);
    cfg            = c;
    lat_in_single  = new("CXS ingress to lane output, one-flit groups");
    lat_out_single = new("lane input to CXS egress, one-flit groups");
    lat_in_multi   = new("CXS ingress to lane output, multi-flit groups");
    lat_out_multi  = new("lane input to CXS egress, multi-flit groups");
  endfunction

  virtual function void put(int unsigned die, int unsigned port, snz_tb_pkt pkt);
    int unsigned slots;
    bit          counted;
    pkt.dir  = die;
    pkt.port = port;

    if (stimulus_packets == 0) begin
      first_packet = $sformatf("%s, %0d bytes, CXSPRCLTYPE %0d, bytes", stream_name(die, port),
                               pkt.data.size(), pkt.prcltype);
      for (int i = 0; i < 8 && i < pkt.data.size(); i++) begin
        first_packet = {first_packet, $sformatf(" %02x", pkt.data[i])};
      end
    end
    stimulus_packets++;
    stimulus_bytes += pkt.data.size();
    foreach (pkt.data[i]) stimulus_hash = (stimulus_hash ^ 32'(pkt.data[i])) * 32'h0100_0193;

    // The ingress ends a group on its 32nd slot. A packet that started
    // before the latest loss event and ends after it belongs to the group
    // count that the loss cleared.
    slots = pkt.slots();
    pkt.wire_group_end = pkt.group_end;
    pkt.mid_slot       = 0;
    counted = loss_events == 0 || pkt.t_first >= loss_begin_time;
    if (!counted) begin
      pkt.mid_slot = 0;
    end else if (group_count[die][port] + slots < 32) begin
      group_count[die][port] += slots;
    end else if (group_count[die][port] + slots == 32) begin
      if (!pkt.group_end) forced_at_end[die][port]++;
      pkt.wire_group_end     = 1'b1;
      group_count[die][port] = 0;
    end else begin
      pkt.mid_slot           = 32 - group_count[die][port];
      group_count[die][port] = slots - pkt.mid_slot;
      forced_inside[die][port]++;
    end
    if (pkt.group_end && counted) group_count[die][port] = 0;
    last_put[die][port] = pkt;
    if (undefined_bytes(pkt) != 0) closed_by_port[die][port]++;

    if (loss_window || pkt.t_first < loss_window_end) pkt.at_risk = 1'b1;
    egress_q[die][port].push_back(pkt);
    wire_q[die][port].push_back(pkt);
    predicted[die][port]++;
  endfunction

  // Quarantine entry or clear of ingress p on die d with no packet open: a
  // group left open ends on its last queued slot, and the next packet
  // starts a new group
  function void seal_group(int unsigned die, int unsigned port, string what);
    if (group_count[die][port] == 0 || last_put[die][port] == null) return;
    last_put[die][port].wire_group_end = 1'b1;
    sealed[die][port]++;
    snz_tb_log::info($sformatf("%s: %s open group of %0d slots sealed on the packet with tag %0d", what,
                               stream_name(die, port), group_count[die][port], last_put[die][port].tag_id()));
    group_count[die][port] = 0;
  endfunction

  function string stream_name(int unsigned dir, int unsigned port);
    return $sformatf("stream %s->%s %0d", dir == 0 ? "A" : "B", dir == 0 ? "B" : "A", port);
  endfunction

  // Start of a loss event: every packet not yet delivered may be lost, and so
  // may every packet that starts at an ingress until the link is up again
  function void loss_begin(string what);
    loss_events++;
    loss_window     = 1'b1;
    loss_begin_time = snz_tb_cycle;
    while (provisional_time.size() != 0) begin
      if (snz_tb_cycle - provisional_time[0] > provisional_window) break;
      snz_tb_log::info($sformatf("%s, accepted as closed at this loss", provisional_what[0]));
      void'(provisional_time.pop_front());
      void'(provisional_what.pop_front());
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) begin
        foreach (egress_q[d][p][i]) egress_q[d][p][i].at_risk = 1'b1;
        foreach (wire_q[d][p][i]) wire_q[d][p][i].at_risk = 1'b1;
        group_count[d][p] = 0;
      end
    end
    snz_tb_log::info($sformatf("loss event %0d: %s, %0d packet(s) in flight", loss_events, what, pending_all()));
  endfunction

  function void provisional_check();
    while (provisional_time.size() != 0 && snz_tb_cycle - provisional_time[0] > provisional_window) begin
      snz_tb_log::fail($sformatf("%s, with no link down within %0d clocks", provisional_what[0], provisional_window));
      void'(provisional_time.pop_front());
      void'(provisional_what.pop_front());
    end
  endfunction

  function void loss_end();
    loss_window     = 1'b0;
    loss_window_end = snz_tb_cycle;
  endfunction

  function longint pending_all();
    longint total;
    total = 0;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) total += egress_q[d][p].size();
    end
    return total;
  endfunction

  // Bytes at the end of a packet closed by its port, which are not compared
  function int unsigned undefined_bytes(snz_tb_pkt p);
    snz_tb_closed_pkt closed;
    if ($cast(closed, p)) return closed.undefined_bytes;
    return 0;
  endfunction

  // Expected group end at the egress
  function bit egress_group_end(snz_tb_pkt p);
    return p.wire_group_end || p.mid_slot != 0;
  endfunction

  // A group end forced inside a packet cuts it at the egress: the slots up
  // to the forced end, then ENDERROR and CXSLAST, and the rest dropped
  function snz_tb_pkt cut_at_group_end(snz_tb_pkt p);
    snz_tb_pkt cut;
    cut = new();
    for (int unsigned i = 0; i < 16 * p.mid_slot; i++) cut.data.push_back(p.data[i]);
    cut.prcltype       = p.prcltype;
    cut.end_error      = 1'b1;
    cut.group_end      = 1'b1;
    cut.wire_group_end = 1'b1;
    cut.id             = p.id;
    return cut;
  endfunction

  function void compare(snz_tb_pkt expect_pkt, snz_tb_pkt got, string where, bit on_wire);
    string diff;
    bit    group_end;
    diff = "";
    if (expect_pkt.data.size() != got.data.size()) begin
      diff = $sformatf("%s length", diff);
    end else begin
      for (int i = 0; i < got.data.size() - int'(undefined_bytes(expect_pkt)); i++) begin
        if (expect_pkt.data[i] != got.data[i]) begin
          diff = $sformatf("%s byte %0d (%02x, expected %02x)", diff, i, got.data[i], expect_pkt.data[i]);
          break;
        end
      end
    end
    if (expect_pkt.prcltype != got.prcltype) diff = {diff, " CXSPRCLTYPE"};
    if (expect_pkt.end_error != got.end_error) diff = {diff, " ENDERROR"};
    group_end = on_wire ? expect_pkt.wire_group_end : egress_group_end(expect_pkt);
    if (group_end != got.group_end) diff = {diff, $sformatf(" group end (%0d, expected %0d)", got.group_end, group_end)};
    if (expect_pkt.mid_slot != got.mid_slot) begin
      diff = {diff, $sformatf(" group end inside the packet (after slot %0d, expected %0d, 0 for none)",
                              got.mid_slot, expect_pkt.mid_slot)};
    end
    snz_tb_log::check(diff == "",
                      $sformatf("%s: packet differs in%s. Expected %s, observed %s",
                                where, diff, expect_pkt.describe(), got.describe()));
  endfunction

  function bit same_data(snz_tb_pkt expect_pkt, snz_tb_pkt got);
    if (expect_pkt.data.size() != got.data.size()) return 1'b0;
    for (int i = 0; i < got.data.size() - int'(undefined_bytes(expect_pkt)); i++) begin
      if (got.data[i] != expect_pkt.data[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A packet closed with ENDERROR at a loss: a prefix of the original,
  // then the four zero bytes of the closing flit
  function bit truncated_ok(snz_tb_pkt expect_pkt, snz_tb_pkt got);
    return expect_pkt.at_risk && truncated_shape(expect_pkt, got);
  endfunction

  function bit truncated_shape(snz_tb_pkt expect_pkt, snz_tb_pkt got);
    int unsigned keep;
    if (!got.end_error || got.data.size() < 4) return 1'b0;
    keep = got.data.size() - 4;
    if (keep > expect_pkt.data.size()) return 1'b0;
    for (int unsigned i = 0; i < keep; i++) if (got.data[i] != expect_pkt.data[i]) return 1'b0;
    for (int unsigned i = keep; i < got.data.size(); i++) if (got.data[i] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // In-order match, a later tag tells a loss from a corruption. Packets
  // skipped over are counted as lost when every one of them was in flight at
  // a loss event, and fail otherwise.
  function snz_tb_pkt match(ref snz_tb_pkt q[$], input snz_tb_pkt got, input string where,
                            input bit on_wire, output longint skipped);
    snz_tb_pkt expect_pkt;
    skipped        = 0;
    last_truncated = 1'b0;
    if (q.size() == 0) begin
      snz_tb_log::fail($sformatf("%s: unexpected packet (%s)", where, got.describe()));
      return null;
    end
    if (got.data.size() >= 4 && q[0].tag_id() != got.tag_id()) begin
      for (int k = 1; k < q.size() && k < 4096; k++) begin
        if (q[k].tag_id() == got.tag_id()
            && (q[k].data.size() == got.data.size() || truncated_ok(q[k], got)
                || (!on_wire && q[k].mid_slot != 0 && got.data.size() == 16 * q[k].mid_slot))) begin
          bit all_at_risk;
          all_at_risk = 1'b1;
          for (int i = 0; i < k; i++) all_at_risk &= q[i].at_risk;
          if (!all_at_risk) begin
            snz_tb_log::fail($sformatf("%s: %0d packet(s) missing before id %0d (first missing id %0d)",
                                       where, k, q[k].id, q[0].id));
          end else begin
            skipped = k;
          end
          repeat (k) void'(q.pop_front());
          break;
        end
      end
    end
    expect_pkt = q.pop_front();
    got.id     = expect_pkt.id;
    if (!on_wire && expect_pkt.mid_slot != 0 && got.data.size() == 16 * expect_pkt.mid_slot) begin
      cut_packets[expect_pkt.dir][expect_pkt.port]++;
      compare(cut_at_group_end(expect_pkt), got, where, on_wire);
      return expect_pkt;
    end
    if (!on_wire && !expect_pkt.at_risk && truncated_shape(expect_pkt, got) && !same_data(expect_pkt, got)) begin
      last_truncated = 1'b1;
      provisional_time.push_back(snz_tb_cycle);
      provisional_what.push_back($sformatf("%s: packet id %0d closed with ENDERROR after %0d bytes", where,
                                           expect_pkt.id, got.data.size() - 4));
      return expect_pkt;
    end
    if (!on_wire && truncated_ok(expect_pkt, got) && !same_data(expect_pkt, got)) begin
      last_truncated = 1'b1;
      snz_tb_log::info($sformatf("%s: packet id %0d in flight at a loss arrived closed with ENDERROR after %0d bytes",
                                 where, expect_pkt.id, got.data.size() - 4));
      return expect_pkt;
    end
    if (!on_wire && expect_pkt.mid_slot != 0) begin
      compare(cut_at_group_end(expect_pkt), got, where, on_wire);
      return expect_pkt;
    end
    compare(expect_pkt, got, where, on_wire);
    return expect_pkt;
  endfunction

  function void wire_check(int unsigned dir, int unsigned stream, snz_tb_pkt got, longint rx_off);
    snz_tb_pkt expect_pkt;
    longint    skipped;
    expect_pkt = match(wire_q[dir][stream], got, {stream_name(dir, stream), " on the lanes"}, 1'b1, skipped);
    lost_wire[dir][stream] += skipped;
    if (expect_pkt == null) return;
    expect_pkt.t_wire = got.t_wire;
    expect_pkt.t_rx   = got.t_wire + rx_off;
    expect_pkt.wired  = 1'b1;
    wired[dir][stream]++;
    if (measure) begin
      if (expect_pkt.t_last == expect_pkt.t_first) lat_in_single.add(expect_pkt.t_wire - expect_pkt.t_first);
      else lat_in_multi.add(expect_pkt.t_wire - expect_pkt.t_first);
    end
  endfunction

  // Packets still owed, leaving out those that a loss event may have taken
  function longint pending_stream(int unsigned d, int unsigned p);
    longint total;
    total = 0;
    foreach (egress_q[d][p][i]) if (!egress_q[d][p][i].at_risk) total++;
    return total;
  endfunction

  function longint pending();
    longint total;
    total = 0;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) total += pending_stream(d, p);
    end
    return total;
  endfunction

  // Packets of a stream taken by loss events, once the link is at rest
  function longint lost_total(int unsigned d, int unsigned p);
    longint owed;
    owed = 0;
    foreach (egress_q[d][p][i]) if (egress_q[d][p][i].at_risk) owed++;
    return lost[d][p] + owed;
  endfunction

  function longint pending_wire();
    longint total;
    total = 0;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < cfg.ports; p++) total += wire_q[d][p].size();
    end
    return total;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Scoreboard at the egress ports
// -----------------------------------------------------------------------------
class snz_tb_scoreboard extends snz_tb_sink;
  snz_tb_model model;

  function new(snz_tb_model m);
    model = m;
  endfunction

  virtual function void put(int unsigned die, int unsigned port, snz_tb_pkt pkt);
    int unsigned dir;
    snz_tb_pkt   expect_pkt;
    longint      skipped;
    dir        = 1 - die;
    expect_pkt = model.match(model.egress_q[dir][port], pkt,
                             {model.stream_name(dir, port), " at the egress"}, 1'b0, skipped);
    model.lost[dir][port] += skipped;
    if (expect_pkt == null) return;
    model.last_progress = snz_tb_cycle;
    if (model.last_truncated) begin
      model.truncated[dir][port]++;
      return;
    end
    model.delivered[dir][port]++;
    model.last_progress = snz_tb_cycle;
    if (model.measure && expect_pkt.wired) begin
      if (expect_pkt.t_last == expect_pkt.t_first) model.lat_out_single.add(pkt.t_first - expect_pkt.t_rx);
      else model.lat_out_multi.add(pkt.t_first - expect_pkt.t_rx);
    end
  endfunction
endclass
