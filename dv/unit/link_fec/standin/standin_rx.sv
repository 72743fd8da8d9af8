// =============================================================================
// standin_rx.sv
// Behavioural receive link layer that checks the bench's own checks
// =============================================================================

// Section 13.6 written plainly, with the ports of snz_link_rx_fec. It is
// never part of the product, and +PLANT= selects a fault as in standin_tx.sv.
module snz_link_rx_fec
  import snz_pkg::*;
  import snz_fec_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 256
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_link_up,
  input  logic                                 i_link_active,
  input  logic                                 i_retrain,
  input  logic [15:0]                          i_nak_timeout,
  input  logic [15:0]                          i_bad_threshold,
  input  logic                                 i_flit_valid,
  input  logic [FLIT_W-1:0]                    i_flit,
  input  logic [CODEWORDS-1:0]                 i_corrected,
  input  logic [CODEWORDS-1:0]                 i_uncorrectable,
  input  logic [CODEWORDS-1:0][SYMBOL_W-1:0]   i_lane,
  output logic                                 o_acc_valid,
  output payload_t                             o_acc,
  output logic [FEC_SEQ_W-1:0]                 o_local_ack,
  output logic                                 o_nak_valid,
  output nak_run_t                             o_nak,
  input  logic                                 i_nak_take,
  output logic                                 o_far_valid,
  output fec_far_info_t                        o_far,
  output rx_event_t                            o_event,
  output fec_rx_event_t                        o_fec_event,
  output logic                                 o_synced,
  output logic                                 o_bad_run
);
  import "DPI-C" function int unsigned snz_tb_crc32(input bit [2015:0] bits);
  localparam int unsigned SMALL = RETRY_DEPTH == 64;
  typedef logic [8:0] sq_t;
  typedef struct {
    logic [FLIT_W-1:0] flit;
    logic [3:0] corr;
    logic [3:0] unc;
    logic [3:0][5:0] lane;
  } in_t;
  in_t pipe [$];
  bit  pv [$];
  payload_t held_data [RETRY_DEPTH];
  bit held [RETRY_DEPTH];
  sq_t e, h;
  nak_run_t nq[$];
  int nak_timer, bad_row, last_del;
  bit synced, run_on, retrain_d;
  string plant;
  initial if (!$value$plusargs("PLANT=%s", plant)) plant = "";

  assign o_nak_valid = nq.size() != 0;
  assign o_nak = nq.size() != 0 ? nq[0] : '0;
  assign o_local_ack = plant == "rx_ack_h" ? h - 1 : e - 1;
  assign o_synced = synced;

  function automatic void push_run(sq_t f, sq_t c);
    if ((!i_retrain || plant == "rx_queue_in_retrain") && nq.size() < NAK_RUNS)
      nq.push_back('{count: c, first: f});
  endfunction

  always @(posedge i_clk) begin
    in_t x;
    bit xv;
    payload_t acc;
    bit accv;
    rx_event_t ev;
    fec_rx_event_t fev;
    bit farv;
    fec_far_info_t far;
    bit badrun;
    bit keep_stale;
    keep_stale = 0;
    ev = '0;
    fev = '0;
    accv = 0;
    farv = 0;
    far = '0;
    badrun = 0;
    acc = '0;
    if (i_nak_take && nq.size() != 0) void'(nq.pop_front());
    if (!i_rst_n || !i_link_up) begin
      pipe.delete();
      pv.delete();
      e = 0;
      h = 0;
      nq.delete();
      nak_timer = 0;
      bad_row = 0;
      synced = 0;
      run_on = 0;
      retrain_d = 0;
      last_del = 0;
      for (int i = 0; i < RETRY_DEPTH; i++) held[i] = 0;
    end else begin
      pv.push_back(i_flit_valid);
      pipe.push_back('{i_flit, i_corrected, i_uncorrectable, i_lane});
      xv = 0;
      if (pv.size() > 4) begin
        xv = pv.pop_front();
        x = pipe.pop_front();
      end
      if (i_retrain && !retrain_d) begin
        nq.delete();
        nak_timer = 0;
      end
      retrain_d = i_retrain;
      if (i_retrain) begin
        synced = 0;
        bad_row = 0;
        run_on = 0;
      end
      last_del++;
      if (xv) begin
        logic [FLIT_W-1:0] z;
        bit good, counted;
        logic [HDR_W-1:0] hd;
        z = x.flit;
        z[1919:1856] = '0;
        good = x.unc == 0 && snz_tb_crc32(z[2015:0]) == z[2047:2016];
        if (good && !i_retrain) synced = 1;
        counted = (synced || plant == "rx_count_before_sync") && !i_retrain;
        if (counted) begin
          fev.counted = 1;
          fev.corrected_flit = good && x.corr != 0;
          fev.uncorrectable_flit = x.unc != 0;
          fev.bad_after_correction = x.unc == 0 && !good;
          fev.symbol_valid = x.corr;
          for (int c = 0; c < 4; c++)
          fev.symbol_lane[c] = x.corr[c] ? x.lane[c] ^ (plant == "rx_lane" ? 6'd1 : 6'd0) : '0;
          ev.crc_error = !good;
          if (good) begin
            bad_row = 0;
            run_on = 0;
          end else begin
            bad_row++;
            if (i_bad_threshold != 0 && bad_row >= i_bad_threshold && !run_on) begin
              run_on = 1;
              badrun = 1;
            end
          end
        end
        if (good) begin
          sq_t seq, nn, d;
          bit data;
          hd = {z[2015:1920], z[127:0]};
          farv = 1;
          far.ack = {z[1793], hd[19:12]};
          far.nak_valid = z[1794];
          far.nak = z[1794] ? nak_run_t'({z[1812:1804], z[1803:1795]}) : '0;
          for (int t = 0; t < MAX_STREAMS; t++) far.freed[t] = hd[21+11*t+:11];
          data = hd[3:0] != 0;
          if (hd[3:0] > 13) ev.fatal = 1;
          seq = {z[1792], hd[11:4]};
          nn = data ? seq + 1 : seq;
          if (9'(nn - e) >= 1 && 9'(nn - e) <= RETRY_DEPTH && 9'(nn - e) > 9'(h - e)) begin
            sq_t last;
            last = data ? nn - 1 : nn;
            if (last != h) begin
              ev.seq_error = 1;
              if (plant == "rx_found_from_e") push_run(e, last - e);
              else push_run(h, last - h);
            end
            h = nn;
          end
          if (data) begin
            d = seq - e;
            if (plant == "rx_deliver_at_held" && d == 0 && held[seq % RETRY_DEPTH]) begin
              keep_stale = 1;
              accv = 1;
              for (int k = 0; k < 13; k++) begin
                acc.slots[k] = z[128*(k+1)+:128];
                acc.slot_map[k] = slot_map_t'(hd[65+11*k+:11]);
              end
              acc.slot_count = hd[3:0];
            end else if (held[seq % RETRY_DEPTH] && d < RETRY_DEPTH)
              ev.duplicate = plant != "rx_dup_not_counted";
            else if (d == 0) begin
              accv = 1;
              for (int k = 0; k < 13; k++) begin
                acc.slots[k] = z[128*(k+1)+:128];
                acc.slot_map[k] = slot_map_t'(hd[65+11*k+:11]);
              end
              acc.slot_count = hd[3:0];
            end else if (d < RETRY_DEPTH) begin
              held[seq % RETRY_DEPTH] = 1;
              for (int k = 0; k < 13; k++) begin
                held_data[seq % RETRY_DEPTH].slots[k] = z[128*(k+1)+:128];
                held_data[seq % RETRY_DEPTH].slot_map[k] = slot_map_t'(hd[65+11*k+:11]);
              end
              held_data[seq % RETRY_DEPTH].slot_count = hd[3:0];
            end else ev.duplicate = plant != "rx_dup_not_counted";
          end
        end
      end
      if (!accv && held[e % RETRY_DEPTH] && last_del >= (SMALL ? 4 : 1)) begin
        accv = 1;
        acc = held_data[e % RETRY_DEPTH];
      end
      if (accv) begin
        if (!keep_stale) held[e % RETRY_DEPTH] = 0;
        e = e + 1;
        nak_timer = 0;
        last_del = 0;
      end
      // NAK timer
      if (h != e && !held[e % RETRY_DEPTH] && i_link_active && !i_retrain) begin
        nak_timer++;
        if (nak_timer >= i_nak_timeout) begin
          sq_t c;
          nak_timer = 0;
          c = 1;
          while (9'(e + c) != h && !held[(e + c) % RETRY_DEPTH]) c++;
          if (plant == "rx_timer_takes_held" && 9'(e + c) != h) c++;
          push_run(e, c);
        end
      end else nak_timer = 0;
    end
    o_acc_valid <= accv;
    o_acc <= acc;
    o_far_valid <= farv;
    o_far <= far;
    o_event <= ev;
    o_fec_event <= fev;
    o_bad_run <= badrun;
  end
endmodule
