// =============================================================================
// snz_cxs_egress.sv
// CXS transmitter port
// =============================================================================

module snz_cxs_egress
  import snz_pkg::*;
#(
  parameter int unsigned CXS_DATA_W = 512,
  parameter int unsigned CXS_CNTL_W = 36,
  parameter bit          CXS_CHECK  = 1'b1,
  parameter int unsigned CXS_SLOTS  = CXS_DATA_W / SLOT_W,
  parameter int unsigned POP_W      = $clog2(CXS_SLOTS + 1)
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // CXS transmit pins
  output logic                                 o_cxsvalid,
  output logic                                 o_cxsvalidchk,
  output logic [CXS_DATA_W-1:0]                o_cxsdata,
  output logic [CXS_DATA_W/8-1:0]              o_cxsdatachk,
  output logic [CXS_CNTL_W-1:0]                o_cxscntl,
  output logic [chk_w(CXS_CNTL_W)-1:0]         o_cxscntlchk,
  output logic [PRCLTYPE_W-1:0]                o_cxsprcltype,
  output logic                                 o_cxsprcltypechk,
  output logic                                 o_cxslast,
  output logic                                 o_cxslastchk,
  output logic                                 o_cxscrdrtn,
  output logic                                 o_cxscrdrtnchk,
  output logic                                 o_cxsactivereq,
  output logic                                 o_cxsactivereqchk,
  input  logic                                 i_cxscrdgnt,
  input  logic                                 i_cxscrdgntchk,
  input  logic                                 i_cxsactiveack,
  input  logic                                 i_cxsactiveackchk,
  input  logic                                 i_cxsdeacthint,
  input  logic                                 i_cxsdeacthintchk,

  // Link state and control
  input  logic                                 i_link_active,
  input  logic                                 i_cont_mode,
  input  logic                                 i_deact_req,
  input  logic                                 i_quarantine_clear,

  // Stream buffer head
  input  slot_t [CXS_SLOTS-1:0]                i_str_slots,
  input  logic [POP_W-1:0]                     i_str_count,
  input  logic                                 i_str_group_ready,
  output logic [POP_W-1:0]                     o_str_pop,

  // Status
  output cxs_state_e                           o_state,
  output logic                                 o_quarantined,
  output egr_event_t                           o_event
);

  // ---------------------------------------------------------------------------
  // Widths and CXSCNTL layout
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned PKTS           = CXS_SLOTS;
  localparam int unsigned WORDS_PER_SLOT = SLOT_BYTES / 4;
  localparam int unsigned SLOT_IDX_W     = $clog2(CXS_SLOTS);
  localparam int unsigned WORD_IDX_W     = $clog2(CXS_SLOTS * WORDS_PER_SLOT);
  localparam int unsigned START_LSB      = 0;
  localparam int unsigned START_PTR_LSB  = START_LSB + PKTS;
  localparam int unsigned END_LSB        = START_PTR_LSB + PKTS * SLOT_IDX_W;
  localparam int unsigned END_ERROR_LSB  = END_LSB + PKTS;
  localparam int unsigned END_PTR_LSB    = END_ERROR_LSB + PKTS;
  localparam int unsigned CNTL_USED_W    = END_PTR_LSB + PKTS * WORD_IDX_W;
  localparam int unsigned DATA_CHK_W     = CXS_DATA_W / 8;
  localparam int unsigned CNTL_CHK_W     = chk_w(CXS_CNTL_W);
  localparam int unsigned CREDIT_W       = $clog2(CXS_MAX_CREDIT + 1);
  localparam int unsigned LOSS_W         = $clog2(2 * PKTS + 2);
  localparam int unsigned BACKLOG_W      = LOSS_W + 1;
  // verilog_format: on

  if ((CNTL_USED_W != CXS_CNTL_W) || (CXS_SLOTS * SLOT_W != CXS_DATA_W)
      || ((1 << SLOT_IDX_W) != CXS_SLOTS)) begin : g_bad_build
    $error("CXSCNTL width or slot count does not match the CXS data width");
  end

  // ---------------------------------------------------------------------------
  // Port reset and input checks
  // ---------------------------------------------------------------------------
  cxs_state_e             state_r;
  cxs_state_e             state_nxt;
  logic                   quarantine_r;
  logic                   port_reset;
  logic                   check_error;

  // A quarantine clear resets the port like i_rst_n, and the attached
  // receiver is reset with it, so its check bits are ignored meanwhile.
  assign port_reset  = !i_rst_n || i_quarantine_clear;
  assign check_error = CXS_CHECK && !port_reset && !quarantine_r
                       && ((i_cxscrdgnt == i_cxscrdgntchk)
                           || (i_cxsactiveack == i_cxsactiveackchk)
                           || (i_cxsdeacthint == i_cxsdeacthintchk));

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      quarantine_r <= 1'b0;
    end else if (check_error) begin
      quarantine_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Port control registers
  // ---------------------------------------------------------------------------
  logic                   link_active_r;
  logic                   link_fall;
  logic                   leave_r;
  logic                   leave;
  logic                   cont_r;
  logic                   wake_r;
  logic                   drop_r;
  logic                   pkt_open_r;
  logic                   grp_open_r;
  logic [PRCLTYPE_W-1:0]  open_type_r;

  assign link_fall = link_active_r && !i_link_active;
  assign leave     = leave_r || quarantine_r || !i_link_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_active_r <= 1'b0;
    end else begin
      link_active_r <= i_link_active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      leave_r <= 1'b0;
    end else begin
      leave_r <= i_cxsdeacthint || i_deact_req;
    end
  end

  // Continuous-data mode changes only in STOP
  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      cont_r <= 1'b0;
    end else if (state_r == CXS_STOP) begin
      cont_r <= i_cont_mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream head view
  // ---------------------------------------------------------------------------
  logic [CXS_SLOTS-1:0]   head_valid;
  logic [CXS_SLOTS-1:0]   head_start;
  logic [CXS_SLOTS-1:0]   head_end;
  logic [CXS_SLOTS-1:0]   head_group_end;
  logic [CXS_SLOTS-1:0]   head_type_change;
  logic [CXS_SLOTS-1:0]   head_cut;
  logic [CXS_SLOTS-1:0]   head_close;

  always_comb begin
    for (int i = 0; i < CXS_SLOTS; i++) begin
      head_valid[i]       = POP_W'(i) < i_str_count;
      head_start[i]       = i_str_slots[i].tag.pkt_start;
      head_end[i]         = i_str_slots[i].tag.pkt_end;
      head_group_end[i]   = i_str_slots[i].tag.group_end;
      head_type_change[i] = (i != 0) && head_start[i]
                            && (i_str_slots[i].tag.prcltype != i_str_slots[0].tag.prcltype);

      // A group end that the far ingress forced inside a packet cannot be
      // shown on CXS, so the packet is ended there with ENDERROR and its
      // remaining slots are dropped.
      head_cut[i]   = head_group_end[i] && !head_end[i];
      head_close[i] = head_end[i] || head_cut[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Run of slots for the next flit
  // ---------------------------------------------------------------------------
  // The run is decoded per slot rather than as a chain over the slots,
  // because the pop follows it into the unpacker within the same clock.
  logic [CXS_SLOTS-1:0]   run_used;
  logic [CXS_SLOTS-1:0]   run_last;
  logic [CXS_SLOTS-1:0]   run_fit;
  logic [POP_W-1:0]       run_len;
  logic                   run_legal;
  logic                   run_group_end;
  logic                   run_cut;
  logic                   run_open;
  logic [POP_W-1:0]       lead_nonstart;

  // Slot in the run, and last slot of the run
  always_comb begin
    for (int i = 0; i < CXS_SLOTS; i++) begin
      run_used[i] = head_valid[i];
      for (int j = 0; j <= i; j++) begin
        run_used[i] = run_used[i] && !head_type_change[j];
      end
      for (int j = 0; j < i; j++) begin
        run_used[i] = run_used[i] && !head_group_end[j];
      end
    end
    for (int i = 0; i < CXS_SLOTS; i++) begin
      if (i == CXS_SLOTS - 1) begin
        run_last[i] = run_used[i];
      end else begin
        run_last[i] = run_used[i] && (head_group_end[i] || !head_valid[i+1]
                                      || head_type_change[i+1]);
      end
    end
  end

  // A run may end only where a packet ends or closes, unless it fills the flit
  always_comb begin
    run_len = '0;
    for (int i = 0; i < CXS_SLOTS; i++) begin
      run_fit[i] = run_last[i] && ((i == CXS_SLOTS - 1) || head_close[i]);
      run_len    = run_len | (run_last[i] ? POP_W'(i + 1) : '0);
    end
  end

  assign run_legal     = |run_fit;
  assign run_group_end = |(run_last & head_group_end);
  assign run_cut       = |(run_last & head_cut);
  assign run_open      = !(|(run_last & head_close));

  // Slots in front of the first packet start
  always_comb begin
    logic seen;
    seen          = 1'b0;
    lead_nonstart = '0;
    for (int i = 0; i < CXS_SLOTS; i++) begin
      if (!seen && head_valid[i] && !head_start[i]) begin
        lead_nonstart = POP_W'(i + 1);
      end else begin
        seen = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Send decision
  // ---------------------------------------------------------------------------
  logic [CREDIT_W-1:0]    credit_r;
  logic                   port_live;
  logic                   drop_done;
  logic                   stream_ok;
  logic                   close_due;
  logic                   group_ok;
  logic                   start_ok;
  logic                   form_ready;
  logic                   form_data;
  logic                   form_close;
  logic                   form;

  assign port_live  = (state_r == CXS_RUN) && !quarantine_r && (credit_r != '0);
  assign drop_done  = drop_r && !link_fall && !pkt_open_r && head_valid[0] && head_start[0];
  assign stream_ok  = !link_fall && (!drop_r || drop_done);
  assign close_due  = pkt_open_r && (drop_r || link_fall);
  assign group_ok   = !cont_r || grp_open_r || i_str_group_ready;
  assign start_ok   = !leave || grp_open_r || pkt_open_r;

  assign form_ready = port_live && i_link_active && stream_ok && !close_due
                      && group_ok && start_ok;
  assign form_data  = form_ready && run_legal;
  assign form_close = port_live && close_due;
  assign form       = form_data || form_close;

  // ---------------------------------------------------------------------------
  // Stream pop
  // ---------------------------------------------------------------------------
  // The pop is split into the run of a formed flit and the slots dropped
  // without one. The drop part is zero whenever a flit can be formed, so the
  // two are ORed, and each late run end selects only its own count.
  logic [POP_W-1:0]       take_pop;
  logic [POP_W-1:0]       drop_pop;

  always_comb begin
    take_pop = '0;
    for (int i = 0; i < CXS_SLOTS; i++) begin
      take_pop = take_pop | ((form_ready && run_fit[i]) ? POP_W'(i + 1) : '0);
    end
  end

  always_comb begin
    if (link_fall) begin
      drop_pop = i_str_count;
    end else if (drop_r) begin
      drop_pop = lead_nonstart;
    end else begin
      drop_pop = '0;
    end
  end

  assign o_str_pop = port_reset ? '0 : (take_pop | drop_pop);

  // ---------------------------------------------------------------------------
  // Port state after the decision
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      drop_r <= 1'b1;
    end else begin
      drop_r <= link_fall || (form_data && run_cut) || (drop_r && !drop_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      pkt_open_r  <= 1'b0;
      grp_open_r  <= 1'b0;
      open_type_r <= '0;
    end else if (form_close || link_fall) begin
      pkt_open_r  <= pkt_open_r && !form_close;
      grp_open_r  <= 1'b0;
    end else if (form_data) begin
      pkt_open_r  <= run_open;
      grp_open_r  <= !run_group_end;
      open_type_r <= i_str_slots[0].tag.prcltype;
      for (int i = 0; i < CXS_SLOTS; i++) begin
        if (run_last[i]) begin
          open_type_r <= i_str_slots[i].tag.prcltype;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Formed flit stage
  // ---------------------------------------------------------------------------
  // The stage keeps the head slots as shown and the run taken from them. The
  // output stage gates the data and encodes CXSCNTL, so the run decision that
  // drives the pop has few loads.
  logic                   s1_valid_r;
  logic                   s1_open_r;
  logic                   sent_open_r;
  logic                   s1_load;
  logic                   out_load;
  slot_t [CXS_SLOTS-1:0]  s1_slot_r;
  logic [CXS_SLOTS-1:0]   s1_used_r;
  logic                   s1_close_r;
  logic [PRCLTYPE_W-1:0]  s1_type_r;

  // A bad check bit kills both stages, and their credits return to the
  // counter, so no flit leaves after the cycle in which the error is seen.
  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= form && !check_error;
    end
  end

  // Packet left open by the flit in stage 1 and by the last flit sent
  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      s1_open_r   <= 1'b0;
      sent_open_r <= 1'b0;
    end else begin
      if (form) begin
        s1_open_r <= form_data && run_open;
      end
      if (out_load) begin
        sent_open_r <= s1_open_r;
      end
    end
  end

  // The stage loads in every clock that may form a flit, which needs none of
  // the run decision. Its contents are read only behind s1_valid_r.
  assign s1_load = port_live && (head_valid[0] || close_due);

  always_ff @(posedge i_clk) begin
    if (s1_load) begin
      s1_slot_r  <= i_str_slots;
      s1_used_r  <= form_close ? '0 : run_used;
      s1_close_r <= form_close;
      s1_type_r  <= form_close ? open_type_r : i_str_slots[0].tag.prcltype;
    end
  end

  // ---------------------------------------------------------------------------
  // Flit contents
  // ---------------------------------------------------------------------------
  logic [CXS_SLOTS-1:0]   flit_start;
  logic [CXS_SLOTS-1:0]   flit_end;
  logic [CXS_SLOTS-1:0]   flit_cut;
  logic [CXS_SLOTS-1:0]   flit_close;
  logic [CXS_DATA_W-1:0]  flit_data;
  logic [CXS_CNTL_W-1:0]  flit_cntl;
  logic                   flit_last;

  always_comb begin
    for (int i = 0; i < CXS_SLOTS; i++) begin
      flit_start[i] = s1_used_r[i] && s1_slot_r[i].tag.pkt_start;
      flit_end[i]   = s1_slot_r[i].tag.pkt_end;
      flit_cut[i]   = s1_slot_r[i].tag.group_end && !flit_end[i];
      flit_close[i] = s1_used_r[i] && (flit_end[i] || flit_cut[i]);
    end
  end

  // Unused slots and the words after a packet end are driven as zero
  always_comb begin
    for (int i = 0; i < CXS_SLOTS; i++) begin
      for (int w = 0; w < WORDS_PER_SLOT; w++) begin
        flit_data[i*SLOT_W+w*32+:32] =
            (s1_used_r[i]
             && !(flit_end[i] && (END_PTR_W'(w) > s1_slot_r[i].tag.end_ptr)))
            ? s1_slot_r[i].data[w*32+:32] : '0;
      end
    end
  end

  // CXSCNTL encode, starts and ends ranked in slot order
  always_comb begin
    int unsigned start_rank;
    int unsigned end_rank;
    flit_cntl  = '0;
    start_rank = 0;
    end_rank   = 0;
    if (s1_close_r) begin
      flit_cntl[END_LSB]       = 1'b1;
      flit_cntl[END_ERROR_LSB] = 1'b1;
    end else begin
      for (int i = 0; i < CXS_SLOTS; i++) begin
        if (flit_start[i]) begin
          flit_cntl[START_LSB+start_rank] = 1'b1;
          flit_cntl[START_PTR_LSB+start_rank*SLOT_IDX_W+:SLOT_IDX_W] = SLOT_IDX_W'(i);
          start_rank = start_rank + 1;
        end
        if (flit_close[i]) begin
          flit_cntl[END_LSB+end_rank]       = 1'b1;
          flit_cntl[END_ERROR_LSB+end_rank] = s1_slot_r[i].tag.end_error || flit_cut[i];
          flit_cntl[END_PTR_LSB+end_rank*WORD_IDX_W+:WORD_IDX_W] =
              {SLOT_IDX_W'(i), flit_cut[i] ? END_PTR_W'(WORDS_PER_SLOT - 1)
                                           : s1_slot_r[i].tag.end_ptr};
          end_rank = end_rank + 1;
        end
      end
    end
  end

  // A run holds a group end only in its last slot
  always_comb begin
    flit_last = s1_close_r;
    for (int i = 0; i < CXS_SLOTS; i++) begin
      flit_last = flit_last || (s1_used_r[i] && s1_slot_r[i].tag.group_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage with parity
  // ---------------------------------------------------------------------------
  logic [DATA_CHK_W-1:0]    data_chk;
  logic [CNTL_CHK_W*8-1:0]  cntl_pad;
  logic [CNTL_CHK_W-1:0]    cntl_chk;

  assign cntl_pad = (CNTL_CHK_W * 8)'(flit_cntl);
  assign out_load = s1_valid_r && !check_error;

  always_comb begin
    for (int b = 0; b < DATA_CHK_W; b++) begin
      data_chk[b] = ~^flit_data[b*8+:8];
    end
    for (int b = 0; b < CNTL_CHK_W; b++) begin
      cntl_chk[b] = ~^cntl_pad[b*8+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      o_cxsvalid    <= 1'b0;
      o_cxsvalidchk <= 1'b1;
    end else begin
      o_cxsvalid    <= out_load;
      o_cxsvalidchk <= !out_load;
    end
  end

  // Payload pins hold between flits and are reset so that parity is always good
  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      o_cxsdata        <= '0;
      o_cxsdatachk     <= '1;
      o_cxscntl        <= '0;
      o_cxscntlchk     <= '1;
      o_cxsprcltype    <= '0;
      o_cxsprcltypechk <= 1'b1;
      o_cxslast        <= 1'b0;
      o_cxslastchk     <= 1'b1;
    end else if (out_load) begin
      o_cxsdata        <= flit_data;
      o_cxsdatachk     <= data_chk;
      o_cxscntl        <= flit_cntl;
      o_cxscntlchk     <= cntl_chk;
      o_cxsprcltype    <= s1_type_r;
      o_cxsprcltypechk <= ~^s1_type_r;
      o_cxslast        <= flit_last;
      o_cxslastchk     <= !flit_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit counter
  // ---------------------------------------------------------------------------
  // credit_r holds the credits not yet given to a formed flit or a return.
  // Flits in the two stages and a return on the pins hold the rest.
  logic                   return_nxt;
  logic                   credit_add;
  logic                   credit_sub;
  logic                   credit_refund;
  logic                   credit_full;
  logic                   credit_error;

  // A grant in STOP, or one that would make more than CXS_MAX_CREDIT credits
  // held, is a receiver error. It is dropped so that the count saturates.
  assign credit_full   = ((CREDIT_W + 1)'(credit_r) + (CREDIT_W + 1)'(s1_valid_r))
                         >= (CREDIT_W + 1)'(CXS_MAX_CREDIT);
  assign credit_error  = i_cxscrdgnt && ((state_r == CXS_STOP) || credit_full);
  assign return_nxt    = (state_r == CXS_DEACTIVATE) && (credit_r != '0);
  assign credit_add    = i_cxscrdgnt && !credit_error;
  assign credit_sub    = (form && !check_error) || return_nxt;
  assign credit_refund = check_error && s1_valid_r;

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_r + CREDIT_W'(credit_add) + CREDIT_W'(credit_refund)
                  - CREDIT_W'(credit_sub);
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      o_cxscrdrtn    <= 1'b0;
      o_cxscrdrtnchk <= 1'b1;
    end else begin
      o_cxscrdrtn    <= return_nxt;
      o_cxscrdrtnchk <= !return_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Activation state machine
  // ---------------------------------------------------------------------------
  logic boundary;

  // Hint and register requests wait for the group end. A link down waits only
  // for the end error close.
  assign boundary = quarantine_r || (!pkt_open_r && (!grp_open_r || !i_link_active));

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      CXS_STOP: begin
        if (i_link_active && !quarantine_r && !i_deact_req && !i_cxsdeacthint
            && !i_cxsactiveack && (wake_r || (i_str_count != '0))) begin
          state_nxt = CXS_ACTIVATE;
        end
      end
      CXS_ACTIVATE: begin
        if (i_cxsactiveack) begin
          state_nxt = CXS_RUN;
        end
      end
      CXS_RUN: begin
        if (leave && boundary && !s1_valid_r && !form) begin
          state_nxt = CXS_DEACTIVATE;
        end
      end
      CXS_DEACTIVATE: begin
        if (!i_cxsactiveack && (credit_r == '0) && !i_cxscrdgnt) begin
          state_nxt = CXS_STOP;
        end
      end
      default: begin
        state_nxt = CXS_STOP;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      state_r           <= CXS_STOP;
      o_cxsactivereq    <= 1'b0;
      o_cxsactivereqchk <= 1'b1;
    end else begin
      state_r           <= state_nxt;
      o_cxsactivereq    <= (state_nxt == CXS_ACTIVATE) || (state_nxt == CXS_RUN);
      o_cxsactivereqchk <= !((state_nxt == CXS_ACTIVATE) || (state_nxt == CXS_RUN));
    end
  end

  // The port asks again after a link rise or a quarantine clear even when
  // its stream is empty, to keep the handshake out of the latency path.
  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      wake_r <= 1'b1;
    end else if ((state_r == CXS_STOP) && (state_nxt == CXS_ACTIVATE)) begin
      wake_r <= 1'b0;
    end else if (i_link_active && !link_active_r) begin
      wake_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // Packets lost or closed with an error. A quarantine discards up to two
  // formed flits at once, so the count drains at one per clock.
  logic [LOSS_W-1:0]      s1_starts;
  logic [LOSS_W-1:0]      formed_starts;
  logic [LOSS_W-1:0]      lost;
  logic [BACKLOG_W-1:0]   backlog_r;
  logic [BACKLOG_W:0]     backlog_sum;

  always_comb begin
    s1_starts     = '0;
    formed_starts = '0;
    for (int i = 0; i < CXS_SLOTS; i++) begin
      s1_starts     = s1_starts + LOSS_W'(flit_start[i]);
      formed_starts = formed_starts + LOSS_W'(run_used[i] && head_start[i]);
    end
    if (check_error) begin
      lost = LOSS_W'(sent_open_r) + (s1_valid_r ? s1_starts : '0)
             + (form_data ? formed_starts : '0);
    end else begin
      lost = LOSS_W'(form_close) + LOSS_W'(form_data && run_cut);
    end
    backlog_sum = (BACKLOG_W + 1)'(backlog_r) + (BACKLOG_W + 1)'(lost)
                  - (BACKLOG_W + 1)'(backlog_r != '0);
  end

  // The backlog survives a quarantine clear, so no loss goes uncounted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else begin
      backlog_r <= backlog_sum[BACKLOG_W] ? '1 : backlog_sum[BACKLOG_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      o_event.parity_ctrl <= 1'b0;
    end else begin
      o_event.parity_ctrl <= check_error || (credit_error && !quarantine_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event.closed_pkt <= 1'b0;
    end else begin
      o_event.closed_pkt <= backlog_r != '0;
    end
  end

  assign o_state       = state_r;
  assign o_quarantined = quarantine_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Placement check of one CXSCNTL value against the packet open at its start
  function automatic logic [1:0] cntl_check(logic open, logic [CXS_CNTL_W-1:0] cntl);
    logic                  legal;
    logic                  open_after;
    int unsigned           starts;
    int unsigned           ends;
    int unsigned           first_end;
    int unsigned           start_slot [PKTS];
    int unsigned           end_word   [PKTS];
    legal     = 1'b1;
    starts    = 0;
    ends      = 0;
    first_end = open ? 1 : 0;
    for (int n = 0; n < PKTS; n++) begin
      start_slot[n] = int'(cntl[START_PTR_LSB+n*SLOT_IDX_W+:SLOT_IDX_W]);
      end_word[n]   = int'(cntl[END_PTR_LSB+n*WORD_IDX_W+:WORD_IDX_W]);
      if (cntl[START_LSB+n]) begin
        legal  = legal && (starts == n);
        starts = starts + 1;
      end
      if (cntl[END_LSB+n]) begin
        legal = legal && (ends == n);
        ends  = ends + 1;
      end else begin
        legal = legal && !cntl[END_ERROR_LSB+n];
      end
    end
    legal      = legal && ((ends == starts + first_end) || (ends + 1 == starts + first_end));
    legal      = legal && ((starts + ends) != 0 || open);
    open_after = (ends + 1 == starts + first_end);
    for (int n = 0; n < PKTS; n++) begin
      if (n < starts) begin
        if (n + first_end == 0) begin
          legal = legal && (start_slot[n] == 0);
        end else begin
          legal = legal && (start_slot[n] == end_word[n+first_end-1] / WORDS_PER_SLOT + 1);
        end
        if (n + first_end < ends) begin
          legal = legal && (end_word[n+first_end] / WORDS_PER_SLOT >= start_slot[n]);
        end
      end
    end
    return {open_after, legal};
  endfunction

  logic                   out_open_r;
  logic [1:0]             out_check;
  logic [CREDIT_W:0]      held_credit;
  logic [CREDIT_W:0]      pin_credit_r;

  assign out_check   = cntl_check(out_open_r, o_cxscntl);
  assign held_credit = (CREDIT_W + 1)'(credit_r) + (CREDIT_W + 1)'(s1_valid_r)
                       + (CREDIT_W + 1)'(o_cxsvalid) + (CREDIT_W + 1)'(o_cxscrdrtn);

  always_ff @(posedge i_clk) begin
    if (port_reset) begin
      out_open_r   <= 1'b0;
      pin_credit_r <= '0;
    end else begin
      if (o_cxsvalid) begin
        out_open_r <= out_check[1];
      end
      pin_credit_r <= pin_credit_r + (CREDIT_W + 1)'(credit_add)
                      - (CREDIT_W + 1)'(o_cxsvalid) - (CREDIT_W + 1)'(o_cxscrdrtn);
    end
  end

  // Credits
  snz_cxs_egress_credit_max_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    held_credit <= (CREDIT_W + 1)'(CXS_MAX_CREDIT));

  snz_cxs_egress_credit_pins_a :
  assert property (@(posedge i_clk) disable iff (port_reset) pin_credit_r == held_credit);

  snz_cxs_egress_valid_credit_a :
  assert property (@(posedge i_clk) disable iff (port_reset) o_cxsvalid |-> pin_credit_r != '0);

  snz_cxs_egress_return_credit_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    o_cxscrdrtn |-> pin_credit_r != '0 && !o_cxsvalid);

  snz_cxs_egress_stop_empty_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    (state_r == CXS_DEACTIVATE) && (state_nxt == CXS_STOP) |=> pin_credit_r == '0);

  // Activation
  snz_cxs_egress_valid_run_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    o_cxsvalid |-> (state_r == CXS_RUN) && o_cxsactivereq && !quarantine_r);

  snz_cxs_egress_return_deact_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    o_cxscrdrtn |-> state_r == CXS_DEACTIVATE);

  snz_cxs_egress_req_state_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    o_cxsactivereq == ((state_r == CXS_ACTIVATE) || (state_r == CXS_RUN)));

  snz_cxs_egress_reset_a :
  assert property (@(posedge i_clk)
    !i_rst_n |=> (state_r == CXS_STOP) && !o_cxsvalid && !o_cxsactivereq && !o_cxscrdrtn);

  // A quarantine clear is a port reset that starts from STOP with no credit
  snz_cxs_egress_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_quarantine_clear |=> (state_r == CXS_STOP) && !o_cxsvalid && !o_cxsactivereq
                           && !o_cxscrdrtn && (credit_r == '0) && !quarantine_r);

  // Nothing is taken from the stream while the port is in reset
  snz_cxs_egress_reset_pop_a :
  assert property (@(posedge i_clk) port_reset |-> (o_str_pop == '0));

  // A flit never ends with a packet open unless it is full
  snz_cxs_egress_cut_closed_a :
  assert property (@(posedge i_clk) disable iff (port_reset) form_data && run_cut |-> !run_open);

  // Parity of every output
  snz_cxs_egress_parity_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cxsvalidchk != o_cxsvalid) && (o_cxslastchk != o_cxslast)
    && (o_cxscrdrtnchk != o_cxscrdrtn) && (o_cxsactivereqchk != o_cxsactivereq)
    && (o_cxsprcltypechk == ~^o_cxsprcltype));

  logic [DATA_CHK_W-1:0]    pin_data_chk;
  logic [CNTL_CHK_W*8-1:0]  pin_cntl_pad;
  logic [CNTL_CHK_W-1:0]    pin_cntl_chk;

  assign pin_cntl_pad = (CNTL_CHK_W * 8)'(o_cxscntl);

  always_comb begin
    for (int b = 0; b < DATA_CHK_W; b++) begin
      pin_data_chk[b] = ~^o_cxsdata[b*8+:8];
    end
    for (int b = 0; b < CNTL_CHK_W; b++) begin
      pin_cntl_chk[b] = ~^pin_cntl_pad[b*8+:8];
    end
  end

  snz_cxs_egress_bus_parity_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cxsdatachk == pin_data_chk) && (o_cxscntlchk == pin_cntl_chk));

  // Placement of every flit sent
  snz_cxs_egress_placement_a :
  assert property (@(posedge i_clk) disable iff (port_reset) o_cxsvalid |-> out_check[0]);

  // Stream handshake
  snz_cxs_egress_pop_a :
  assert property (@(posedge i_clk) disable iff (port_reset) o_str_pop <= i_str_count);

  snz_cxs_egress_count_a :
  assert property (@(posedge i_clk) disable iff (port_reset) i_str_count <= POP_W'(CXS_SLOTS));

  // The pop ORs its two parts, which needs the drop part to be zero here
  snz_cxs_egress_pop_split_a :
  assert property (@(posedge i_clk) disable iff (port_reset) form_ready |-> (drop_pop == '0));

  // The unpacker must keep a started continuous-data group flowing
  snz_cxs_egress_cont_flow_a :
  assert property (@(posedge i_clk) disable iff (port_reset)
    cont_r && grp_open_r && port_live && i_link_active && !leave && !drop_r
      |-> form_data);

  snz_cxs_egress_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_cxsvalid, o_cxscrdrtn, o_cxsactivereq, o_str_pop, o_state, o_event}
  ));
`endif

endmodule
