// =============================================================================
// standin_tx.sv
// Behavioural transmit link layer that checks the bench's own checks
// =============================================================================

// Section 13.6 written plainly, with the ports of snz_link_tx_fec. It is
// never part of the product. The bench runs against it to show that its
// checks pass on a link that follows the specification, and that each fault
// selected with +PLANT= makes them fail.
module snz_link_tx_fec
  import snz_pkg::*;
  import snz_fec_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 256
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_link_up,
  input  logic                                 i_retrain,
  input  logic [15:0]                          i_replay_timeout,
  input  logic                                 i_pay_valid,
  input  payload_t                             i_pay,
  output logic                                 o_pay_ready,
  input  logic [FEC_SEQ_W-1:0]                 i_local_ack,
  input  logic                                 i_nak_valid,
  input  nak_run_t                             i_nak,
  output logic                                 o_nak_take,
  input  logic [MAX_STREAMS-1:0][FREED_W-1:0]  i_local_freed,
  input  logic                                 i_far_valid,
  input  fec_far_info_t                        i_far,
  input  logic                                 i_tick,
  output logic                                 o_cover_valid,
  output logic [CRC_COVER_W-1:0]               o_cover,
  output logic                                 o_flit_valid,
  output logic [FLIT_W-1:0]                    o_flit,
  output tx_event_t                            o_event,
  output fec_tx_event_t                        o_fec_event
);
  import "DPI-C" function int unsigned snz_tb_crc32(input bit [2015:0] bits);
  typedef logic [8:0] sq_t;
  payload_t buffer[RETRY_DEPTH];
  sq_t n, far_ack;
  nak_run_t queue [$];
  int timer;
  bit timer_due, head_seen, progress, retrain_d;
  logic [3:0] v;
  logic [FLIT_W-1:0] f [4];
  bit running, want_new, replay_sel;
  sq_t u, rsel;
  string plant;
  initial if (!$value$plusargs("PLANT=%s", plant)) plant = "";

  always_comb begin
    running = i_link_up && !i_retrain;
    want_new = running && i_tick && !timer_due && queue.size() == 0
               && (plant == "tx_window_wide" ? 9'(n - far_ack - 1) <= RETRY_DEPTH
                                              : 9'(n - far_ack - 1) < RETRY_DEPTH);
    o_pay_ready = want_new;
    o_nak_take  = running && i_tick && i_nak_valid;
  end

  function automatic logic [FLIT_W-1:0] build(payload_t p, sq_t seq);
    logic [FLIT_W-1:0] x;
    logic [HDR_W-1:0] h;
    h = '0;
    h[3:0] = p.slot_count;
    h[11:4] = seq[7:0];
    h[19:12] = i_local_ack[7:0];
    for (int t = 0; t < MAX_STREAMS; t++) h[21+11*t+:11] = i_local_freed[t];
    for (int k = 0; k < 13; k++) h[65+11*k+:11] = p.slot_map[k];
    x = '0;
    x[127:0] = h[127:0];
    x[2015:1920] = h[223:128];
    for (int k = 0; k < 13; k++) x[128*(k+1)+:128] = p.slots[k];
    x[1792] = seq[8];
    x[1793] = i_local_ack[8];
    if (o_nak_take) begin
      x[1794] = 1'b1;
      x[1803:1795] = i_nak.first;
      x[1812:1804] = i_nak.count;
    end
    return x;
  endfunction

  always @(posedge i_clk) begin
    tx_event_t ev;
    fec_tx_event_t fev;
    ev = '0;
    fev = '0;
    f[3] = f[2];
    f[2] = f[1];
    f[1] = f[0];
    v = {v[2:0], 1'b0};
    if (!i_rst_n || !i_link_up) begin
      n = 0;
      far_ack = 9'd511;
      queue.delete();
      timer = 0;
      timer_due = 0;
      head_seen = 0;
      progress = 0;
      retrain_d = 0;
    end else begin
      u = far_ack + 1;
      // pipeline
      if (running && i_tick) begin
        payload_t p;
        sq_t seq;
        // drop acknowledged numbers at the head
        while (plant != "tx_no_skip" && queue.size() != 0 && 9'(queue[0].first - u) >= 9'(n - u)) begin
          sq_t skip;
          skip = u - queue[0].first;
          if (skip >= queue[0].count) void'(queue.pop_front());
          else begin
            queue[0].first = u;
            queue[0].count -= skip;
          end
        end
        if (timer_due) begin
          timer_due = 0;
          if (n != u) begin
            p = buffer[u % RETRY_DEPTH];
            seq = u;
            fev.flit_replayed = 1;
          end else begin
            p = '0;
            seq = n;
          end
        end else if (queue.size() != 0) begin
          seq = queue[0].first;
          p = buffer[seq % RETRY_DEPTH];
          fev.flit_replayed = 1;
          queue[0].first += 1;
          queue[0].count -= 1;
          if (queue[0].count == 0) void'(queue.pop_front());
        end else if (want_new && i_pay_valid) begin
          p = i_pay;
          seq = n;
          buffer[n % RETRY_DEPTH] = i_pay;
          n = n + 1;
          ev.data_flit = 1;
        end else begin
          p = '0;
          seq = plant == "tx_idle_plus_one" ? n + 1 : n;
        end
        if (o_nak_take) fev.nak_sent = 1;
        f[0] = build(p, seq);
        v[0] = 1;
      end
      // far fields
      if (i_far_valid) begin
        sq_t adv;
        adv = i_far.ack - far_ack;
        if (adv != 0 && adv <= 9'(n - 1 - far_ack)) begin
          far_ack = i_far.ack;
          timer = 0;
          progress = 1;
        end
        if (i_far.nak_valid) begin
          fev.nak_received = 1;
          if (!i_retrain) begin
            sq_t k, fu, uf, fst;
            int cnt;
            u = far_ack + 1;
            k = n - u;
            fu = i_far.nak.first - u;
            uf = u - i_far.nak.first;
            cnt = 0;
            if (fu < k && plant == "tx_go_back_n") begin
              fst = i_far.nak.first;
              cnt = k - fu;
            end else if (fu < k) begin
              fst = i_far.nak.first;
              cnt = (int'(i_far.nak.count) < int'(k - fu)) ? i_far.nak.count : k - fu;
            end else if (uf < i_far.nak.count) begin
              fst = u;
              cnt = (int'(i_far.nak.count - uf) < int'(k)) ? i_far.nak.count - uf : k;
            end
            if (cnt > 0) begin
              if (queue.size() < REPLAY_RUNS) begin
                queue.push_back('{count: 9'(cnt), first: fst});
                fev.replays += 1;
                if (fst == u) begin
                  ev.replay_start = 1;
                  ev.no_progress = head_seen && !progress;
                  head_seen = 1;
                  progress = 0;
                  timer = 0;
                end
              end else fev.nak_dropped = 1;
            end
          end
        end
      end
      u = far_ack + 1;
      // retrain
      if (i_retrain) begin
        queue.delete();
        timer = 0;
        timer_due = 0;
      end else if (retrain_d && plant != "tx_no_retrain_replay") begin
        if (n != u) begin
          queue.push_front('{count: 9'(n - u), first: u});
          fev.replays += 1;
          ev.replay_start = 1;
          head_seen = 1;
          progress = 0;
        end
      end
      retrain_d = i_retrain;
      // timer
      if (!i_retrain && n != u) begin
        timer++;
        if (timer >= i_replay_timeout) begin
          timer = 0;
          timer_due = 1;
          ev.timer_expiry = 1;
          fev.replays += 1;
          ev.replay_start = 1;
          ev.no_progress = head_seen && !progress;
          head_seen = 1;
          progress = 0;
        end
      end else timer = 0;
    end
    f[3][2047:2016] = snz_tb_crc32(f[3][2015:0]);
    o_cover_valid <= v[0];
    o_cover <= f[0][CRC_COVER_W-1:0];
    o_flit_valid <= v[3];
    o_flit <= f[3];
    o_event <= ev;
    o_fec_event <= fev;
  end
endmodule
