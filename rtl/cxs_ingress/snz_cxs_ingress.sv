// =============================================================================
// snz_cxs_ingress.sv
// CXS receiver port with slot queue
// =============================================================================

module snz_cxs_ingress
  import snz_pkg::*;
#(
  parameter int unsigned CXS_DATA_W  = 512,
  parameter int unsigned CXS_CNTL_W  = 36,
  parameter int unsigned QUEUE_SLOTS = 112,
  parameter bit          CXS_CHECK   = 1'b1,
  parameter int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1),
  localparam int unsigned VIEW_SLOTS = 2 * PAYLOAD_SLOTS,
  localparam int unsigned AVAIL_N    = 2 * PAYLOAD_SLOTS - 1 + MAX_GROUP_SLOTS
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // CXS receive pins
  input  logic                                 i_cxsvalid,
  input  logic                                 i_cxsvalidchk,
  input  logic [CXS_DATA_W-1:0]                i_cxsdata,
  input  logic [CXS_DATA_W/8-1:0]              i_cxsdatachk,
  input  logic [CXS_CNTL_W-1:0]                i_cxscntl,
  input  logic [chk_w(CXS_CNTL_W)-1:0]         i_cxscntlchk,
  input  logic [PRCLTYPE_W-1:0]                i_cxsprcltype,
  input  logic                                 i_cxsprcltypechk,
  input  logic                                 i_cxslast,
  input  logic                                 i_cxslastchk,
  input  logic                                 i_cxscrdrtn,
  input  logic                                 i_cxscrdrtnchk,
  input  logic                                 i_cxsactivereq,
  input  logic                                 i_cxsactivereqchk,
  output logic                                 o_cxscrdgnt,
  output logic                                 o_cxscrdgntchk,
  output logic                                 o_cxsactiveack,
  output logic                                 o_cxsactiveackchk,
  output logic                                 o_cxsdeacthint,
  output logic                                 o_cxsdeacthintchk,

  // Link state and control
  input  logic                                 i_link_active,
  input  logic                                 i_quarantine_clear,

  // Slot queue towards the packer, every output from a flop
  output slot_t [VIEW_SLOTS-1:0]               o_q_slots,
  output logic [COUNT_W-1:0]                   o_q_count,
  output logic [AVAIL_N:1]                     o_q_avail,
  output logic [PAYLOAD_SLOTS:0]               o_q_grp_valid,
  output logic [PAYLOAD_SLOTS:0][GROUP_LEN_W-1:0] o_q_grp_len,
  input  logic [TAKE_W-1:0]                    i_q_take,

  // Status
  output cxs_state_e                           o_state,
  output logic                                 o_quarantined,
  output ing_event_t                           o_event
);

  // ---------------------------------------------------------------------------
  // Build constants
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned CXS_SLOTS = CXS_DATA_W / SLOT_W;
  localparam int unsigned PUSH_W    = $clog2(CXS_SLOTS + 1);
  localparam int unsigned DATA_CHK  = CXS_DATA_W / 8;
  localparam int unsigned CNTL_CHK  = chk_w(CXS_CNTL_W);
  localparam int unsigned CREDIT_W  = $clog2(CXS_MAX_CREDIT + 1);
  localparam int unsigned DROP_W    = $bits(o_event.dropped_pkts);
  localparam int unsigned BACKLOG_W = COUNT_W + 2;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  logic                         in_valid_r;
  logic                         in_validchk_r;
  logic [CXS_DATA_W-1:0]        in_data_r;
  logic [DATA_CHK-1:0]          in_datachk_r;
  logic [CXS_CNTL_W-1:0]        in_cntl_r;
  logic [CNTL_CHK-1:0]          in_cntlchk_r;
  logic [PRCLTYPE_W-1:0]        in_prcltype_r;
  logic                         in_prcltypechk_r;
  logic                         in_last_r;
  logic                         in_lastchk_r;
  logic                         in_crdrtn_r;
  logic                         in_crdrtnchk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r     <= 1'b0;
      in_validchk_r  <= 1'b1;
      in_crdrtn_r    <= 1'b0;
      in_crdrtnchk_r <= 1'b1;
    end else begin
      in_valid_r     <= i_cxsvalid;
      in_validchk_r  <= i_cxsvalidchk;
      in_crdrtn_r    <= i_cxscrdrtn;
      in_crdrtnchk_r <= i_cxscrdrtnchk;
    end
  end

  // Flit payload is datapath and is qualified by in_valid_r
  always_ff @(posedge i_clk) begin
    in_data_r        <= i_cxsdata;
    in_datachk_r     <= i_cxsdatachk;
    in_cntl_r        <= i_cxscntl;
    in_cntlchk_r     <= i_cxscntlchk;
    in_prcltype_r    <= i_cxsprcltype;
    in_prcltypechk_r <= i_cxsprcltypechk;
    in_last_r        <= i_cxslast;
    in_lastchk_r     <= i_cxslastchk;
  end

  // ---------------------------------------------------------------------------
  // Parity checks
  // ---------------------------------------------------------------------------
  logic [DATA_CHK-1:0]          data_byte_bad;
  logic [CNTL_CHK*8-1:0]        cntl_padded;
  logic [CNTL_CHK-1:0]          cntl_byte_bad;
  logic                         data_err;
  logic                         ctrl_err;
  logic                         req_parity_err;

  always_comb begin
    for (int b = 0; b < DATA_CHK; b++) begin
      data_byte_bad[b] = !(^{in_data_r[b*8+:8], in_datachk_r[b]});
    end
    cntl_padded = (CNTL_CHK * 8)'(in_cntl_r);
    for (int b = 0; b < CNTL_CHK; b++) begin
      cntl_byte_bad[b] = !(^{cntl_padded[b*8+:8], in_cntlchk_r[b]});
    end
  end

  assign data_err = CXS_CHECK && in_valid_r
                    && (|data_byte_bad || |cntl_byte_bad
                        || !(^{in_prcltype_r, in_prcltypechk_r})
                        || !(in_last_r ^ in_lastchk_r));
  assign ctrl_err = CXS_CHECK && (!(in_valid_r ^ in_validchk_r)
                                  || !(in_crdrtn_r ^ in_crdrtnchk_r)
                                  || req_parity_err);

  // ---------------------------------------------------------------------------
  // Quarantine
  // ---------------------------------------------------------------------------
  logic                         quarantined_r;
  logic                         quarantine_enter;
  logic                         quarantine_nxt;

  assign quarantine_enter = ctrl_err && !quarantined_r && !i_quarantine_clear;
  assign quarantine_nxt   = (quarantined_r || ctrl_err) && !i_quarantine_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quarantined_r <= 1'b0;
    end else begin
      quarantined_r <= quarantine_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Activation and credits
  // ---------------------------------------------------------------------------
  cxs_state_e                   state;
  logic [CREDIT_W-1:0]          credits;
  logic                         room;
  logic                         inject_pending;
  logic [COUNT_W-1:0]           q_count;
  logic                         flit_credited;
  logic                         credit_error;
  logic                         packet_open;

  // A flit without a credit may push a closing slot in the clock in which it
  // is seen, or inject one later, and the room term does not yet count it, so
  // no grant is made in that clock.
  logic                         hold_grant;

  assign hold_grant = inject_pending || (in_valid_r && !flit_credited);

  // Room for every outstanding credit plus one more. A flit without a credit
  // can cut an open packet while grants are still on their way to the far
  // side, so one slot is also kept for its closing slot while a credit is out
  // or a packet is open.
  assign room = (int'(q_count) + int'(inject_pending) + (int'(credits) + 1) * CXS_SLOTS
                 + int'(packet_open || (credits != '0))) <= QUEUE_SLOTS;

  snz_cxs_ingress_activation #(
    .CXS_CHECK (CXS_CHECK),
    .CREDIT_W  (CREDIT_W)
  ) u_activation (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cxsactivereq    (i_cxsactivereq),
    .i_cxsactivereqchk (i_cxsactivereqchk),
    .i_flit            (in_valid_r),
    .i_crdrtn          (in_crdrtn_r),
    .i_link_active     (i_link_active),
    .i_quarantine      (quarantine_nxt),
    .i_port_reset      (i_quarantine_clear),
    .i_room            (room),
    .i_hold            (hold_grant),
    .o_cxscrdgnt       (o_cxscrdgnt),
    .o_cxscrdgntchk    (o_cxscrdgntchk),
    .o_cxsactiveack    (o_cxsactiveack),
    .o_cxsactiveackchk (o_cxsactiveackchk),
    .o_cxsdeacthint    (o_cxsdeacthint),
    .o_cxsdeacthintchk (o_cxsdeacthintchk),
    .o_state           (state),
    .o_credits         (credits),
    .o_flit_credited   (flit_credited),
    .o_credit_error    (credit_error),
    .o_req_parity_err  (req_parity_err)
  );


  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic                         parse;
  logic                         accept;
  logic                         flush;
  logic [PUSH_W-1:0]            push_count;
  slot_t [CXS_SLOTS-1:0]        push_slots;
  logic                         placement;
  logic                         group_overflow;
  logic [PUSH_W-1:0]            dropped_starts;
  logic                         seal;

  // Only a flit that holds a credit is parsed, so the queue room reserved
  // by the grant is never exceeded.
  assign parse  = flit_credited && !quarantined_r && !ctrl_err && !i_quarantine_clear;
  assign accept = parse && i_link_active;
  assign flush  = !i_link_active;

  snz_cxs_ingress_decode #(
    .CXS_DATA_W (CXS_DATA_W),
    .CXS_CNTL_W (CXS_CNTL_W),
    .CXS_SLOTS  (CXS_SLOTS),
    .PUSH_W     (PUSH_W)
  ) u_decode (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_valid            (in_valid_r),
    .i_data             (in_data_r),
    .i_cntl             (in_cntl_r),
    .i_prcltype         (in_prcltype_r),
    .i_last             (in_last_r),
    .i_data_err         (data_err),
    .i_parse            (parse),
    .i_accept           (accept),
    .i_flush            (flush),
    .i_port_reset       (i_quarantine_clear),
    .i_quarantine_enter (quarantine_enter),
    .i_room             (int'(q_count) < QUEUE_SLOTS),
    .o_push_count       (push_count),
    .o_push_slots       (push_slots),
    .o_inject_pending   (inject_pending),
    .o_seal             (seal),
    .o_open             (packet_open),
    .o_placement        (placement),
    .o_group_overflow   (group_overflow),
    .o_dropped_starts   (dropped_starts)
  );

  // ---------------------------------------------------------------------------
  // Slot queue
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0]           q_starts;
  logic [TAKE_W-1:0]            take;

  assign take = flush ? '0 : i_q_take;

  snz_cxs_ingress_queue #(
    .QUEUE_SLOTS (QUEUE_SLOTS),
    .PUSH_SLOTS  (CXS_SLOTS),
    .COUNT_W     (COUNT_W),
    .PUSH_W      (PUSH_W)
  ) u_queue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (flush),
    .i_push_count (push_count),
    .i_push_slots (push_slots),
    .i_seal       (seal),
    .o_slots      (o_q_slots),
    .o_count      (q_count),
    .o_avail      (o_q_avail),
    .o_grp_valid  (o_q_grp_valid),
    .o_grp_len    (o_q_grp_len),
    .i_take       (take),
    .o_starts     (q_starts)
  );

  assign o_q_count = q_count;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // A flush can drop a whole queue of packets at once, so the drop count is
  // drained to the counters at most seven per clock.
  logic [BACKLOG_W-1:0]         backlog_r;
  logic [BACKLOG_W-1:0]         backlog_nxt;
  logic [DROP_W-1:0]            drop_out;
  ing_event_t                   event_r;
  ing_event_t                   event_nxt;

  always_comb begin
    logic [BACKLOG_W:0] sum;
    drop_out = (backlog_r > BACKLOG_W'((1 << DROP_W) - 1)) ? '1 : DROP_W'(backlog_r);
    sum      = (BACKLOG_W + 1)'(backlog_r - BACKLOG_W'(drop_out)) + (BACKLOG_W + 1)'(dropped_starts)
               + (flush ? (BACKLOG_W + 1)'(q_starts) : '0);
    backlog_nxt = sum[BACKLOG_W] ? '1 : sum[BACKLOG_W-1:0];

    event_nxt                = '0;
    event_nxt.parity_data    = data_err && parse;
    event_nxt.parity_ctrl    = quarantine_enter
                               || (credit_error && !quarantined_r && !i_quarantine_clear);
    event_nxt.placement      = placement;
    event_nxt.group_overflow = group_overflow;
    event_nxt.dropped_pkts   = drop_out;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
      event_r   <= '0;
    end else begin
      backlog_r <= backlog_nxt;
      event_r   <= event_nxt;
    end
  end

  assign o_event       = event_r;
  assign o_state       = state;
  assign o_quarantined = quarantined_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  // The count holds the grant on the pins and the flit or return in the
  // input register, so it bounds the credits outstanding at the pins
  snz_ing_credit_max_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credits) <= CXS_MAX_CREDIT);

  // A flit is taken only on a credit granted before the clock it was sampled in
  snz_ing_flit_credit_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$past(i_quarantine_clear) && flit_credited
    |-> int'(credits) > int'(o_cxscrdgnt) + int'($past(o_cxscrdgnt)));

  // Quarantine may inject one slot against credits it no longer honours
  snz_ing_queue_room_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !quarantined_r && !inject_pending |-> int'(q_count) + int'(credits) * CXS_SLOTS <= QUEUE_SLOTS);

  snz_ing_take_within_count_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_active |-> COUNT_W'(i_q_take) <= q_count);

  snz_ing_grant_in_run_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cxscrdgnt |-> state == CXS_RUN);

  snz_ing_no_grant_quarantined_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quarantined_r |-> !o_cxscrdgnt);

  snz_ing_hint_when_down_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (quarantined_r || $past(i_rst_n && !i_link_active)) |-> o_cxsdeacthint);

  snz_ing_reset_stop_a: assert property (@(posedge i_clk)
    !i_rst_n |=> (state == CXS_STOP && !o_cxscrdgnt && !o_cxsactiveack && q_count == '0));

  // A quarantine clear is a port reset, and nothing is queued during it
  snz_ing_clear_stop_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_quarantine_clear |=> (state == CXS_STOP && !o_cxscrdgnt && !o_cxsactiveack
                            && !quarantined_r));

  snz_ing_no_parse_in_reset_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_quarantine_clear |-> !parse);
  // verilog_format: on
`endif

endmodule
