// =============================================================================
// snz_cxs_ingress_decode.sv
// CXSCNTL decode into tagged slots
// =============================================================================

module snz_cxs_ingress_decode
  import snz_pkg::*;
#(
  parameter int unsigned CXS_DATA_W = 512,
  parameter int unsigned CXS_CNTL_W = 36,
  parameter int unsigned CXS_SLOTS  = CXS_DATA_W / SLOT_W,
  parameter int unsigned PUSH_W     = $clog2(CXS_SLOTS + 1)
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Registered CXS flit
  input  logic                          i_valid,
  input  logic [CXS_DATA_W-1:0]         i_data,
  input  logic [CXS_CNTL_W-1:0]         i_cntl,
  input  logic [PRCLTYPE_W-1:0]         i_prcltype,
  input  logic                          i_last,
  input  logic                          i_data_err,

  // Port control
  input  logic                          i_parse,
  input  logic                          i_accept,
  input  logic                          i_flush,
  input  logic                          i_port_reset,
  input  logic                          i_quarantine_enter,
  input  logic                          i_room,

  // Slots towards the queue
  output logic [PUSH_W-1:0]             o_push_count,
  output slot_t [CXS_SLOTS-1:0]         o_push_slots,
  output logic                          o_inject_pending,
  output logic                          o_seal,
  output logic                          o_open,

  // Events
  output logic                          o_placement,
  output logic                          o_group_overflow,
  output logic [PUSH_W-1:0]             o_dropped_starts
);

  // ---------------------------------------------------------------------------
  // CXSCNTL layout
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned PKTS          = CXS_SLOTS;
  localparam int unsigned WORDS         = CXS_DATA_W / 32;
  localparam int unsigned WORDS_PER_SLOT = SLOT_W / 32;
  localparam int unsigned SPTR_W        = $clog2(CXS_SLOTS);
  localparam int unsigned EPTR_W        = $clog2(WORDS);
  localparam int unsigned START_LSB     = 0;
  localparam int unsigned START_PTR_LSB = PKTS;
  localparam int unsigned END_LSB       = PKTS + PKTS * SPTR_W;
  localparam int unsigned END_ERR_LSB   = END_LSB + PKTS;
  localparam int unsigned END_PTR_LSB   = END_ERR_LSB + PKTS;
  localparam int unsigned CNTL_USED_W   = END_PTR_LSB + PKTS * EPTR_W;
  localparam int unsigned IDX_W         = $clog2(PKTS + 2);
  localparam int unsigned GCNT_W        = $clog2(MAX_GROUP_SLOTS);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Decoded fields
  // ---------------------------------------------------------------------------
  logic [PKTS-1:0]                   start_bits;
  logic [PKTS-1:0]                   end_bits;
  logic [PKTS-1:0]                   end_err_bits;
  logic [PKTS-1:0][SPTR_W-1:0]       start_ptr;
  logic [PKTS-1:0][EPTR_W-1:0]       end_ptr;
  logic [PKTS-1:0][SPTR_W-1:0]       end_slot;
  logic [IDX_W-1:0]                  start_num;
  logic [IDX_W-1:0]                  end_num;
  logic                              cont;

  // ---------------------------------------------------------------------------
  // Slot classification
  // ---------------------------------------------------------------------------
  logic                              violation;
  logic                              last_open;
  logic [PUSH_W-1:0]                 used_num;
  logic [PUSH_W-1:0]                 first_kept;
  logic [PUSH_W-1:0]                 keep_num;
  slot_t [CXS_SLOTS-1:0]             slot_in;
  logic [CXS_SLOTS-1:0]              natural_end;
  logic [CXS_SLOTS-1:0]              in_cont;
  slot_t [CXS_SLOTS-1:0]             push_slots;
  logic [PUSH_W-1:0]                 push_count;
  logic                              forced_end;
  logic                              inject;
  logic                              abandon;
  logic                              close_now;
  logic                              close_drop;
  logic                              seal;

  // ---------------------------------------------------------------------------
  // Stream state
  // ---------------------------------------------------------------------------
  logic                              open_r;
  logic                              open_nxt;
  logic                              lost_r;
  logic                              lost_nxt;
  logic                              keep_r;
  logic                              keep_nxt;
  logic                              poison_r;
  logic                              poison_nxt;
  logic [PRCLTYPE_W-1:0]             prcl_r;
  logic [PRCLTYPE_W-1:0]             prcl_nxt;
  logic                              last_pending_r;
  logic                              last_pending_nxt;
  logic [GCNT_W-1:0]                 gcnt_r;
  logic [GCNT_W-1:0]                 gcnt_nxt;
  logic                              inject_pending_r;
  logic                              inject_pending_nxt;

  // ---------------------------------------------------------------------------
  // Field extraction
  // ---------------------------------------------------------------------------
  always_comb begin
    start_bits   = i_cntl[START_LSB+:PKTS];
    end_bits     = i_cntl[END_LSB+:PKTS];
    end_err_bits = i_cntl[END_ERR_LSB+:PKTS];
    start_num    = '0;
    end_num      = '0;
    for (int n = 0; n < PKTS; n++) begin
      start_ptr[n] = i_cntl[START_PTR_LSB+n*SPTR_W+:SPTR_W];
      end_ptr[n]   = i_cntl[END_PTR_LSB+n*EPTR_W+:EPTR_W];
      end_slot[n]  = SPTR_W'(end_ptr[n] >> $clog2(WORDS_PER_SLOT));
      start_num    = start_num + IDX_W'(start_bits[n]);
      end_num      = end_num + IDX_W'(end_bits[n]);
    end
  end

  // A lost decoder infers the continuation from the flit itself. A first
  // start past slot 0, or an END with no START, can only follow an open packet.
  always_comb begin
    if (!lost_r) begin
      cont = open_r;
    end else if (start_num == '0) begin
      cont = (end_num != '0);
    end else begin
      cont = (start_ptr[0] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Placement checks
  // ---------------------------------------------------------------------------
  always_comb begin
    int unsigned prev;
    prev      = 0;
    violation = 1'b0;

    // START and END used from bit 0 up
    for (int n = 1; n < PKTS; n++) begin
      if (start_bits[n] && !start_bits[n-1]) violation = 1'b1;
      if (end_bits[n] && !end_bits[n-1]) violation = 1'b1;
    end

    // More ends than packets
    if (int'(end_num) > int'(cont) + int'(start_num)) violation = 1'b1;

    // Each start follows the previous end at the next slot boundary
    for (int k = 0; k < PKTS; k++) begin
      if (k < int'(start_num)) begin
        if (k == 0 && !cont) begin
          if (start_ptr[0] != '0) violation = 1'b1;
        end else begin
          prev = k + int'(cont) - 1;
          if (prev >= int'(end_num)) begin
            violation = 1'b1;
          end else if (int'(start_ptr[k]) != int'(end_slot[prev]) + 1) begin
            violation = 1'b1;
          end
        end
      end
    end

    // Each end lies at or after its own start
    for (int n = 0; n < PKTS; n++) begin
      if (n < int'(end_num) && n >= int'(cont) && (n - int'(cont)) < int'(start_num)) begin
        if (end_slot[n] < start_ptr[n-int'(cont)]) violation = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot tags
  // ---------------------------------------------------------------------------
  always_comb begin
    last_open = (int'(cont) + int'(start_num)) > int'(end_num);
    if (last_open) begin
      used_num = PUSH_W'(CXS_SLOTS);
    end else if (end_num != '0) begin
      used_num = PUSH_W'(end_slot[end_num-IDX_W'(1)]) + PUSH_W'(1);
    end else begin
      used_num = '0;
    end

    for (int p = 0; p < CXS_SLOTS; p++) begin
      slot_in[p]                = '0;
      slot_in[p].data           = i_data[p*SLOT_W+:SLOT_W];
      in_cont[p]                   = cont && (start_num == '0 || p < int'(start_ptr[0]));
      slot_in[p].tag.prcltype   = in_cont[p] ? prcl_r : i_prcltype;
      natural_end[p]               = 1'b0;
      for (int k = 0; k < PKTS; k++) begin
        if (k < int'(start_num) && int'(start_ptr[k]) == p) slot_in[p].tag.pkt_start = 1'b1;
      end
      for (int n = 0; n < PKTS; n++) begin
        if (n < int'(end_num) && int'(end_slot[n]) == p) begin
          slot_in[p].tag.pkt_end   = 1'b1;
          slot_in[p].tag.end_ptr   = end_ptr[n][END_PTR_W-1:0];
          slot_in[p].tag.end_error = end_err_bits[n] || i_data_err || (n == 0 && cont && poison_r);
        end
      end

      // Group ends from CXSLAST, here or pending on the open packet
      if (slot_in[p].tag.pkt_end) begin
        natural_end[p] = (in_cont[p] && last_pending_r) || (i_last && p == int'(used_num) - 1);
      end
    end

    // Only a continuation can be dropped, so kept slots are a suffix
    if (cont && !keep_r) begin
      first_kept = (start_num != '0) ? PUSH_W'(start_ptr[0]) : PUSH_W'(CXS_SLOTS);
    end else begin
      first_kept = '0;
    end
    keep_num = (i_accept && used_num > first_kept) ? used_num - first_kept : '0;
  end

  // ---------------------------------------------------------------------------
  // Push selection
  // ---------------------------------------------------------------------------
  always_comb begin
    logic seen_end;
    push_slots = '0;
    push_count = '0;
    forced_end = 1'b0;
    inject     = 1'b0;
    seen_end   = 1'b0;

    if ((inject_pending_r || close_drop) && i_room && !i_flush) begin
      // Closing slot of an abandoned packet, data undefined
      inject                          = inject_pending_r;
      push_count                      = PUSH_W'(1);
      push_slots[0].tag.pkt_end       = 1'b1;
      push_slots[0].tag.end_ptr       = END_PTR_W'(WORDS_PER_SLOT - 1);
      push_slots[0].tag.end_error     = 1'b1;
      push_slots[0].tag.group_end     = 1'b1;
      push_slots[0].tag.prcltype      = prcl_r;
    end else if (i_valid && i_parse && violation) begin
      // The open packet ends here with error, the rest of the flit is dropped
      if (cont && keep_r && i_accept) begin
        push_count                    = PUSH_W'(1);
        push_slots[0].data            = slot_in[0].data;
        push_slots[0].tag.pkt_end     = 1'b1;
        push_slots[0].tag.end_ptr     = END_PTR_W'(WORDS_PER_SLOT - 1);
        push_slots[0].tag.end_error   = 1'b1;
        push_slots[0].tag.group_end   = 1'b1;
        push_slots[0].tag.prcltype    = prcl_r;
      end
    end else if (i_valid && i_parse) begin
      push_count = keep_num;
      for (int i = 0; i < CXS_SLOTS; i++) begin
        if (i < int'(keep_num)) begin
          push_slots[i] = slot_in[int'(first_kept)+i];
          push_slots[i].tag.group_end = natural_end[int'(first_kept)+i];

          // Forced end of an over-long group
          if (!seen_end && !natural_end[int'(first_kept)+i]
              && int'(gcnt_r) + i + 1 == MAX_GROUP_SLOTS) begin
            push_slots[i].tag.group_end = 1'b1;
            forced_end                  = 1'b1;
          end
          if (push_slots[i].tag.group_end) seen_end = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abandoned packets and groups
  // ---------------------------------------------------------------------------
  // A dropped flit, a violation, a quarantine or a port reset leaves the
  // queued packet and group without their ends. An open packet gets a closing
  // slot, pushed now by a violation or a dropped flit when there is room, and
  // otherwise later by the injection. A group with no open packet is sealed on
  // its last queued slot, which the packer cannot have taken because it moves
  // whole groups only.
  //
  // A flit dropped for want of a credit can be followed at once by a flit on
  // a credit granted meanwhile, so its closing slot must not wait for the
  // injection, which would take the push of that flit.
  assign abandon    = i_quarantine_enter || i_port_reset || (i_valid && (!i_parse || violation));
  assign close_now  = i_valid && i_parse && violation && cont && keep_r && i_accept;
  assign close_drop = i_valid && !i_parse && !i_quarantine_enter && !i_port_reset
                      && open_r && keep_r;
  assign seal       = abandon && !(open_r && keep_r) && (gcnt_r != '0) && !inject_pending_r
                      && !i_flush;

  // ---------------------------------------------------------------------------
  // Stream state update
  // ---------------------------------------------------------------------------
  always_comb begin
    int unsigned run;
    open_nxt           = open_r;
    lost_nxt           = lost_r;
    keep_nxt           = keep_r;
    poison_nxt         = poison_r;
    prcl_nxt           = prcl_r;
    last_pending_nxt   = last_pending_r;
    inject_pending_nxt = (inject_pending_r && !inject)
                         || (abandon && open_r && keep_r && !close_now
                             && !(close_drop && i_room && !i_flush));

    // Group length after the pushed slots
    run = int'(gcnt_r);
    for (int i = 0; i < CXS_SLOTS; i++) begin
      if (i < int'(push_count)) begin
        run = push_slots[i].tag.group_end ? 0 : run + 1;
      end
    end
    gcnt_nxt = seal ? '0 : GCNT_W'(run);

    if (i_valid && !i_parse) begin
      open_nxt         = 1'b0;
      lost_nxt         = 1'b1;
      keep_nxt         = 1'b0;
      last_pending_nxt = 1'b0;
    end else if (i_valid && violation) begin
      open_nxt         = 1'b0;
      lost_nxt         = 1'b1;
      keep_nxt         = 1'b0;
      poison_nxt       = 1'b0;
      last_pending_nxt = 1'b0;
    end else if (i_valid) begin
      open_nxt   = last_open;
      lost_nxt   = lost_r && start_num == '0 && end_num == '0;
      if (start_num != '0) prcl_nxt = i_prcltype;
      if (!last_open) begin
        keep_nxt         = 1'b0;
        poison_nxt       = 1'b0;
        last_pending_nxt = 1'b0;
      end else if (start_num == '0) begin
        keep_nxt         = keep_r && i_accept;
        poison_nxt       = poison_r || i_data_err;
        last_pending_nxt = keep_r && i_accept && (last_pending_r || i_last);
      end else begin
        keep_nxt         = i_accept;
        poison_nxt       = i_data_err;
        last_pending_nxt = i_accept && i_last;
      end
    end

    // A quarantine entry leaves the stream in an unknown place. A port reset
    // is a reset of the attached transmitter too, so no packet is open after
    // it and the decoder is in step, as after i_rst_n.
    if (i_quarantine_enter || i_port_reset) begin
      open_nxt         = 1'b0;
      lost_nxt         = !i_port_reset;
      keep_nxt         = 1'b0;
      poison_nxt       = 1'b0;
      last_pending_nxt = 1'b0;
    end

    if (i_flush) begin
      keep_nxt           = 1'b0;
      last_pending_nxt   = 1'b0;
      gcnt_nxt           = '0;
      inject_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r           <= 1'b0;
      lost_r           <= 1'b0;
      keep_r           <= 1'b0;
      poison_r         <= 1'b0;
      prcl_r           <= '0;
      last_pending_r   <= 1'b0;
      gcnt_r           <= '0;
      inject_pending_r <= 1'b0;
    end else begin
      open_r           <= open_nxt;
      lost_r           <= lost_nxt;
      keep_r           <= keep_nxt;
      poison_r         <= poison_nxt;
      prcl_r           <= prcl_nxt;
      last_pending_r   <= last_pending_nxt;
      gcnt_r           <= gcnt_nxt;
      inject_pending_r <= inject_pending_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    int unsigned starts;
    starts = 0;
    for (int n = 0; n < PKTS; n++) starts += int'(start_bits[n]);
    o_dropped_starts = '0;
    if (i_valid && (!i_parse || violation || !i_accept)) o_dropped_starts = PUSH_W'(starts);
  end

  assign o_push_count     = push_count;
  assign o_push_slots     = push_slots;
  assign o_inject_pending = inject_pending_r;
  assign o_seal           = seal;
  assign o_open           = open_r && keep_r;
  assign o_placement      = i_valid && i_parse && violation;
  assign o_group_overflow = forced_end;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (CNTL_USED_W != CXS_CNTL_W) begin : g_cntl_width_check
    $error("CXSCNTL width does not match the field layout");
  end

`ifndef SYNTHESIS
  snz_decode_push_max_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(push_count) <= CXS_SLOTS);

  snz_decode_inject_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inject |-> !(i_valid && i_parse && i_accept));

  snz_decode_group_limit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(gcnt_r) < MAX_GROUP_SLOTS);

  snz_decode_lost_closed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r |-> !keep_r);

  // A seal never meets a push, so it always marks the last queued slot
  snz_decode_seal_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seal |-> push_count == '0);

  // A group is never left open behind an abandoned stream
  snz_decode_abandon_closes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    abandon && !i_flush |=> (gcnt_r == '0) || inject_pending_r);
`endif

endmodule
