// =============================================================================
// snz_d2d_top.sv
// Die-to-die adapter top level for both builds
// =============================================================================

module snz_d2d_top
  import snz_pkg::*;
  import snz_fec_pkg::*;
#(
  parameter bit          SMALL       = 1'b0,
  parameter bit          FEC         = 1'b0,
  parameter bit          CXS_CHECK   = 1'b1,
  parameter int unsigned NUM_PORTS   = cfg_num_ports(SMALL),
  parameter int unsigned CXS_DATA_W  = cfg_cxs_data_w(SMALL),
  parameter int unsigned CXS_CNTL_W  = cfg_cxs_cntl_w(SMALL),
  parameter int unsigned DATA_LANES  = cfg_data_lanes(SMALL),
  parameter int unsigned SPARE_LANES = cfg_spare_lanes(SMALL),
  parameter int unsigned PHYS_LANES  = DATA_LANES + SPARE_LANES
) (
  // Clocks and resets
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  input  logic                                           i_pclk,
  input  logic                                           i_presetn,

  // CXS ingress ports, adapter receives
  input  logic [NUM_PORTS-1:0]                           i_ing_cxsvalid,
  input  logic [NUM_PORTS-1:0]                           i_ing_cxsvalidchk,
  input  logic [NUM_PORTS-1:0][CXS_DATA_W-1:0]           i_ing_cxsdata,
  input  logic [NUM_PORTS-1:0][CXS_DATA_W/8-1:0]         i_ing_cxsdatachk,
  input  logic [NUM_PORTS-1:0][CXS_CNTL_W-1:0]           i_ing_cxscntl,
  input  logic [NUM_PORTS-1:0][chk_w(CXS_CNTL_W)-1:0]    i_ing_cxscntlchk,
  input  logic [NUM_PORTS-1:0][PRCLTYPE_W-1:0]           i_ing_cxsprcltype,
  input  logic [NUM_PORTS-1:0]                           i_ing_cxsprcltypechk,
  input  logic [NUM_PORTS-1:0]                           i_ing_cxslast,
  input  logic [NUM_PORTS-1:0]                           i_ing_cxslastchk,
  input  logic [NUM_PORTS-1:0]                           i_ing_cxscrdrtn,
  input  logic [NUM_PORTS-1:0]                           i_ing_cxscrdrtnchk,
  input  logic [NUM_PORTS-1:0]                           i_ing_cxsactivereq,
  input  logic [NUM_PORTS-1:0]                           i_ing_cxsactivereqchk,
  output logic [NUM_PORTS-1:0]                           o_ing_cxscrdgnt,
  output logic [NUM_PORTS-1:0]                           o_ing_cxscrdgntchk,
  output logic [NUM_PORTS-1:0]                           o_ing_cxsactiveack,
  output logic [NUM_PORTS-1:0]                           o_ing_cxsactiveackchk,
  output logic [NUM_PORTS-1:0]                           o_ing_cxsdeacthint,
  output logic [NUM_PORTS-1:0]                           o_ing_cxsdeacthintchk,

  // CXS egress ports, adapter transmits
  output logic [NUM_PORTS-1:0]                           o_egr_cxsvalid,
  output logic [NUM_PORTS-1:0]                           o_egr_cxsvalidchk,
  output logic [NUM_PORTS-1:0][CXS_DATA_W-1:0]           o_egr_cxsdata,
  output logic [NUM_PORTS-1:0][CXS_DATA_W/8-1:0]         o_egr_cxsdatachk,
  output logic [NUM_PORTS-1:0][CXS_CNTL_W-1:0]           o_egr_cxscntl,
  output logic [NUM_PORTS-1:0][chk_w(CXS_CNTL_W)-1:0]    o_egr_cxscntlchk,
  output logic [NUM_PORTS-1:0][PRCLTYPE_W-1:0]           o_egr_cxsprcltype,
  output logic [NUM_PORTS-1:0]                           o_egr_cxsprcltypechk,
  output logic [NUM_PORTS-1:0]                           o_egr_cxslast,
  output logic [NUM_PORTS-1:0]                           o_egr_cxslastchk,
  output logic [NUM_PORTS-1:0]                           o_egr_cxscrdrtn,
  output logic [NUM_PORTS-1:0]                           o_egr_cxscrdrtnchk,
  output logic [NUM_PORTS-1:0]                           o_egr_cxsactivereq,
  output logic [NUM_PORTS-1:0]                           o_egr_cxsactivereqchk,
  input  logic [NUM_PORTS-1:0]                           i_egr_cxscrdgnt,
  input  logic [NUM_PORTS-1:0]                           i_egr_cxscrdgntchk,
  input  logic [NUM_PORTS-1:0]                           i_egr_cxsactiveack,
  input  logic [NUM_PORTS-1:0]                           i_egr_cxsactiveackchk,
  input  logic [NUM_PORTS-1:0]                           i_egr_cxsdeacthint,
  input  logic [NUM_PORTS-1:0]                           i_egr_cxsdeacthintchk,

  // PHY parallel lanes
  output logic [PHYS_LANES-1:0][LANE_W-1:0]              o_phy_tx_lane,
  input  logic [PHYS_LANES-1:0][LANE_W-1:0]              i_phy_rx_lane,
  input  logic                                           i_phy_ready,

  // PHY sideband
  output logic                                           o_phy_sb_tx_valid,
  output logic [SB_W-1:0]                                o_phy_sb_tx_data,
  input  logic                                           i_phy_sb_rx_valid,
  input  logic [SB_W-1:0]                                i_phy_sb_rx_data,

  // APB4 register port
  input  logic                                           i_psel,
  input  logic                                           i_penable,
  input  logic                                           i_pwrite,
  input  logic [11:0]                                    i_paddr,
  input  logic [31:0]                                    i_pwdata,
  input  logic [3:0]                                     i_pstrb,
  input  logic [2:0]                                     i_pprot,
  output logic [31:0]                                    o_prdata,
  output logic                                           o_pready,
  output logic                                           o_pslverr,

  // Interrupt
  output logic                                           o_irq
);

  // ---------------------------------------------------------------------------
  // Build constants
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned BEATS       = cfg_beats(SMALL);
  localparam int unsigned RETRY_DEPTH = FEC ? cfg_fec_retry_depth(SMALL) : cfg_retry_depth(SMALL);
  localparam int unsigned SLOT_LIMIT  = FEC ? FEC_PAYLOAD_SLOTS : PAYLOAD_SLOTS;
  localparam int unsigned POOL_SLOTS  = cfg_pool_slots(SMALL);
  localparam int unsigned QUEUE_SLOTS = cfg_queue_slots(SMALL);
  localparam int unsigned CXS_SLOTS   = CXS_DATA_W / SLOT_W;
  localparam int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1);
  localparam int unsigned POP_W       = $clog2(CXS_SLOTS + 1);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Internal nets
  // ---------------------------------------------------------------------------
  // Link manager outputs
  logic                                        link_up;
  logic                                        link_active;
  logic                                        retrain;
  logic                                        tx_retrain;
  logic                                        credit_init;
  logic [MAX_STREAMS-1:0][FREED_W-1:0]         far_pool;
  cfg_t                                        cfg;

  // Lane control
  lane_mode_e                                  lane_tx_mode;
  lane_mode_e                                  lane_rx_mode;
  logic [PHYS_LANES-1:0]                       lane_tx_fail_map;
  logic [PHYS_LANES-1:0]                       lane_rx_fail_map;
  logic [PHYS_LANES-1:0]                       lane_rx_prbs_fail;
  logic                                        lane_rx_aligned;
  logic [PHYS_LANES-1:0][7:0]                  lane_errors;

  // Ingress queues
  slot_t [NUM_PORTS-1:0][2*PAYLOAD_SLOTS-1:0]  q_slots;
  logic [NUM_PORTS-1:0][COUNT_W-1:0]           q_count;
  logic [NUM_PORTS-1:0][2*PAYLOAD_SLOTS+MAX_GROUP_SLOTS-1:1] q_avail;
  logic [NUM_PORTS-1:0][PAYLOAD_SLOTS:0]       q_grp_valid;
  logic [NUM_PORTS-1:0][PAYLOAD_SLOTS:0][GROUP_LEN_W-1:0] q_grp_len;
  logic [NUM_PORTS-1:0][TAKE_W-1:0]            q_take;
  cxs_state_e [NUM_PORTS-1:0]                  ing_state;
  logic [NUM_PORTS-1:0]                        ing_quarantined;
  ing_event_t [NUM_PORTS-1:0]                  ing_event;

  // Packer to transmit link layer
  logic                                        pay_valid;
  payload_t                                    pay;
  logic                                        pay_ready;

  // Transmit link layer to lane unit
  logic                                        tick;
  logic                                        tx_flit_valid;
  logic [FLIT_W-1:0]                           tx_flit;
  tx_event_t                                   tx_event;

  // Lane unit to receive link layer
  logic                                        rx_flit_valid;
  logic [FLIT_W-1:0]                           rx_flit;

  // Receive link layer outputs
  logic                                        acc_valid;
  payload_t                                    acc;
  logic                                        far_valid;
  logic [MAX_STREAMS-1:0][FREED_W-1:0]         far_freed;
  rx_event_t                                   rx_event;
  logic                                        rx_synced;
  logic                                        rx_bad_run;
  logic [15:0]                                 bad_threshold;

  // FEC mode events, zero in CRC mode
  fec_tx_event_t                               fec_tx_event;
  fec_rx_event_t                               fec_rx_event;

  // Unpacker to egress
  slot_t [NUM_PORTS-1:0][CXS_SLOTS-1:0]        str_slots;
  logic [NUM_PORTS-1:0][POP_W-1:0]             str_count;
  logic [NUM_PORTS-1:0]                        str_group_ready;
  logic [NUM_PORTS-1:0][POP_W-1:0]             str_pop;
  logic [MAX_STREAMS-1:0][FREED_W-1:0]         local_freed;
  logic                                        unp_fatal;
  cxs_state_e [NUM_PORTS-1:0]                  egr_state;
  logic [NUM_PORTS-1:0]                        egr_quarantined;
  egr_event_t [NUM_PORTS-1:0]                  egr_event;

  // ---------------------------------------------------------------------------
  // Core reset
  // ---------------------------------------------------------------------------
  // The reset pin is registered once here, so every unit takes its reset from
  // a register like any other signal between units. The core therefore enters
  // and leaves reset one clock after the pin.
  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // CXS handshake outputs of the units ahead of the reset mask
  logic [NUM_PORTS-1:0] ing_grant;
  logic [NUM_PORTS-1:0] ing_grant_chk;
  logic [NUM_PORTS-1:0] ing_ack;
  logic [NUM_PORTS-1:0] ing_ack_chk;
  logic [NUM_PORTS-1:0] ing_hint;
  logic [NUM_PORTS-1:0] ing_hint_chk;
  logic [NUM_PORTS-1:0] egr_valid;
  logic [NUM_PORTS-1:0] egr_valid_chk;
  logic [NUM_PORTS-1:0] egr_return;
  logic [NUM_PORTS-1:0] egr_return_chk;
  logic [NUM_PORTS-1:0] egr_req;
  logic [NUM_PORTS-1:0] egr_req_chk;

  // In the clock in which the units enter reset their registered outputs still
  // hold the state from before it. The handshake outputs are forced to their
  // reset values in that clock, because an interface that leaves a one-clock
  // reset with the pin would take a grant, flit, return or request from them.
  assign o_ing_cxscrdgnt        = ing_grant & {NUM_PORTS{rst_n_r}};
  assign o_ing_cxscrdgntchk     = ing_grant_chk | {NUM_PORTS{!rst_n_r}};
  assign o_ing_cxsactiveack     = ing_ack & {NUM_PORTS{rst_n_r}};
  assign o_ing_cxsactiveackchk  = ing_ack_chk | {NUM_PORTS{!rst_n_r}};
  assign o_ing_cxsdeacthint     = ing_hint | {NUM_PORTS{!rst_n_r}};
  assign o_ing_cxsdeacthintchk  = ing_hint_chk & {NUM_PORTS{rst_n_r}};
  assign o_egr_cxsvalid         = egr_valid & {NUM_PORTS{rst_n_r}};
  assign o_egr_cxsvalidchk      = egr_valid_chk | {NUM_PORTS{!rst_n_r}};
  assign o_egr_cxscrdrtn        = egr_return & {NUM_PORTS{rst_n_r}};
  assign o_egr_cxscrdrtnchk     = egr_return_chk | {NUM_PORTS{!rst_n_r}};
  assign o_egr_cxsactivereq     = egr_req & {NUM_PORTS{rst_n_r}};
  assign o_egr_cxsactivereqchk  = egr_req_chk | {NUM_PORTS{!rst_n_r}};

  // ---------------------------------------------------------------------------
  // CXS ingress ports
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ingress
    snz_cxs_ingress #(
      .CXS_DATA_W  (CXS_DATA_W),
      .CXS_CNTL_W  (CXS_CNTL_W),
      .QUEUE_SLOTS (QUEUE_SLOTS),
      .CXS_CHECK   (CXS_CHECK)
    ) u_ingress (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n_r),
      .i_cxsvalid         (i_ing_cxsvalid[p]),
      .i_cxsvalidchk      (i_ing_cxsvalidchk[p]),
      .i_cxsdata          (i_ing_cxsdata[p]),
      .i_cxsdatachk       (i_ing_cxsdatachk[p]),
      .i_cxscntl          (i_ing_cxscntl[p]),
      .i_cxscntlchk       (i_ing_cxscntlchk[p]),
      .i_cxsprcltype      (i_ing_cxsprcltype[p]),
      .i_cxsprcltypechk   (i_ing_cxsprcltypechk[p]),
      .i_cxslast          (i_ing_cxslast[p]),
      .i_cxslastchk       (i_ing_cxslastchk[p]),
      .i_cxscrdrtn        (i_ing_cxscrdrtn[p]),
      .i_cxscrdrtnchk     (i_ing_cxscrdrtnchk[p]),
      .i_cxsactivereq     (i_ing_cxsactivereq[p]),
      .i_cxsactivereqchk  (i_ing_cxsactivereqchk[p]),
      .o_cxscrdgnt        (ing_grant[p]),
      .o_cxscrdgntchk     (ing_grant_chk[p]),
      .o_cxsactiveack     (ing_ack[p]),
      .o_cxsactiveackchk  (ing_ack_chk[p]),
      .o_cxsdeacthint     (ing_hint[p]),
      .o_cxsdeacthintchk  (ing_hint_chk[p]),
      .i_link_active      (link_active),
      .i_quarantine_clear (cfg.quarantine_clear[p]),
      .o_q_slots          (q_slots[p]),
      .o_q_count          (q_count[p]),
      .o_q_avail          (q_avail[p]),
      .o_q_grp_valid      (q_grp_valid[p]),
      .o_q_grp_len        (q_grp_len[p]),
      .i_q_take           (q_take[p]),
      .o_state            (ing_state[p]),
      .o_quarantined      (ing_quarantined[p]),
      .o_event            (ing_event[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  snz_packer #(
    .NUM_PORTS   (NUM_PORTS),
    .QUEUE_SLOTS (QUEUE_SLOTS),
    .SLOT_LIMIT  (SLOT_LIMIT)
  ) u_packer (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n_r),
    .i_q_slots     (q_slots),
    .i_q_count     (q_count),
    .i_q_avail     (q_avail),
    .i_q_grp_valid (q_grp_valid),
    .i_q_grp_len   (q_grp_len),
    .o_q_take      (q_take),
    .i_link_active (link_active),
    .i_credit_init (credit_init),
    .i_far_pool    (far_pool),
    .i_far_valid   (far_valid),
    .i_far_freed   (far_freed),
    .i_quantum     (cfg.quantum[NUM_PORTS-1:0]),
    .o_pay_valid   (pay_valid),
    .o_pay         (pay),
    .i_pay_ready   (pay_ready)
  );

  // ---------------------------------------------------------------------------
  // Lane unit
  // ---------------------------------------------------------------------------
  snz_lane #(
    .DATA_LANES  (DATA_LANES),
    .SPARE_LANES (SPARE_LANES),
    .BEATS       (BEATS)
  ) u_lane (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n_r),
    .o_phy_tx_lane   (o_phy_tx_lane),
    .i_phy_rx_lane   (i_phy_rx_lane),
    .i_tx_mode       (lane_tx_mode),
    .i_rx_mode       (lane_rx_mode),
    .i_tx_fail_map   (lane_tx_fail_map),
    .i_rx_fail_map   (lane_rx_fail_map),
    .o_rx_prbs_fail  (lane_rx_prbs_fail),
    .o_rx_aligned    (lane_rx_aligned),
    .o_lane_errors   (lane_errors),
    .o_tick          (tick),
    .i_tx_flit_valid (tx_flit_valid),
    .i_tx_flit       (tx_flit),
    .o_rx_flit_valid (rx_flit_valid),
    .o_rx_flit       (rx_flit)
  );

  // ---------------------------------------------------------------------------
  // Link layers
  // ---------------------------------------------------------------------------
  if (FEC) begin : g_fec
    logic                                      crc_cover_valid;
    logic [CRC_COVER_W-1:0]                    crc_cover;
    logic                                      crc_flit_valid;
    logic [FLIT_W-1:0]                         crc_flit;
    logic                                      dec_valid;
    logic [FLIT_W-1:0]                         dec_flit;
    logic [CODEWORDS-1:0]                      dec_corrected;
    logic [CODEWORDS-1:0]                      dec_uncorrectable;
    logic [CODEWORDS-1:0][SYMBOL_W-1:0]        dec_symbol;
    logic [CODEWORDS-1:0][SYMBOL_W-1:0]        dec_lane;
    logic [FEC_SEQ_W-1:0]                      local_ack;
    logic                                      nak_valid;
    nak_run_t                                  nak;
    logic                                      nak_take;
    fec_far_info_t                             far;

    snz_link_tx_fec #(
      .RETRY_DEPTH(RETRY_DEPTH)
    ) u_link_tx (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n_r),
      .i_link_up        (link_up),
      .i_retrain        (tx_retrain),
      .i_replay_timeout (cfg.replay_timeout),
      .i_pay_valid      (pay_valid),
      .i_pay            (pay),
      .o_pay_ready      (pay_ready),
      .i_local_ack      (local_ack),
      .i_nak_valid      (nak_valid),
      .i_nak            (nak),
      .o_nak_take       (nak_take),
      .i_local_freed    (local_freed),
      .i_far_valid      (far_valid),
      .i_far            (far),
      .i_tick           (tick),
      .o_cover_valid    (crc_cover_valid),
      .o_cover          (crc_cover),
      .o_flit_valid     (crc_flit_valid),
      .o_flit           (crc_flit),
      .o_event          (tx_event),
      .o_fec_event      (fec_tx_event)
    );

    snz_fec_enc u_fec_enc (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_cover_valid (crc_cover_valid),
      .i_cover       (crc_cover),
      .i_flit_valid  (crc_flit_valid),
      .i_flit        (crc_flit),
      .o_flit_valid  (tx_flit_valid),
      .o_flit        (tx_flit)
    );

    snz_fec_dec #(
      .SMALL(SMALL)
    ) u_fec_dec (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_valid         (rx_flit_valid),
      .i_flit          (rx_flit),
      .o_valid         (dec_valid),
      .o_flit          (dec_flit),
      .o_corrected     (dec_corrected),
      .o_uncorrectable (dec_uncorrectable),
      .o_symbol        (dec_symbol),
      .o_lane          (dec_lane)
    );

    snz_link_rx_fec #(
      .RETRY_DEPTH(RETRY_DEPTH)
    ) u_link_rx (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_link_up       (link_up),
      .i_link_active   (link_active),
      .i_retrain       (retrain),
      .i_nak_timeout   (cfg.nak_timeout),
      .i_bad_threshold (bad_threshold),
      .i_flit_valid    (dec_valid),
      .i_flit          (dec_flit),
      .i_corrected     (dec_corrected),
      .i_uncorrectable (dec_uncorrectable),
      .i_lane          (dec_lane),
      .o_acc_valid     (acc_valid),
      .o_acc           (acc),
      .o_local_ack     (local_ack),
      .o_nak_valid     (nak_valid),
      .o_nak           (nak),
      .i_nak_take      (nak_take),
      .o_far_valid     (far_valid),
      .o_far           (far),
      .o_event         (rx_event),
      .o_fec_event     (fec_rx_event),
      .o_synced        (rx_synced),
      .o_bad_run       (rx_bad_run)
    );

    assign far_freed = far.freed;

    // The symbol index is for the decoder's own checks
    logic unused_symbol;
    assign unused_symbol = ^dec_symbol;
  end else begin : g_crc
    logic [SEQ_W-1:0]                          local_ack;
    logic                                      local_nak;
    logic                                      local_nak_sent;
    far_info_t                                 far;

    snz_link_tx #(
      .RETRY_DEPTH(RETRY_DEPTH)
    ) u_link_tx (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n_r),
      .i_link_up        (link_up),
      .i_retrain        (tx_retrain),
      .i_replay_timeout (cfg.replay_timeout),
      .i_pay_valid      (pay_valid),
      .i_pay            (pay),
      .o_pay_ready      (pay_ready),
      .i_local_ack      (local_ack),
      .i_local_nak      (local_nak),
      .o_local_nak_sent (local_nak_sent),
      .i_local_freed    (local_freed),
      .i_far_valid      (far_valid),
      .i_far            (far),
      .i_tick           (tick),
      .o_flit_valid     (tx_flit_valid),
      .o_flit           (tx_flit),
      .o_event          (tx_event)
    );

    snz_link_rx #(
      .RETRY_DEPTH(RETRY_DEPTH)
    ) u_link_rx (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n_r),
      .i_link_up        (link_up),
      .i_link_active    (link_active),
      .i_retrain        (retrain),
      .i_nak_timeout    (cfg.nak_timeout),
      .i_bad_threshold  (bad_threshold),
      .i_flit_valid     (rx_flit_valid),
      .i_flit           (rx_flit),
      .o_acc_valid      (acc_valid),
      .o_acc            (acc),
      .o_local_ack      (local_ack),
      .o_local_nak      (local_nak),
      .i_local_nak_sent (local_nak_sent),
      .o_far_valid      (far_valid),
      .o_far            (far),
      .o_event          (rx_event),
      .o_synced         (rx_synced),
      .o_bad_run        (rx_bad_run)
    );

    assign far_freed    = far.freed;
    assign fec_tx_event = '0;
    assign fec_rx_event = '0;
  end

  // ---------------------------------------------------------------------------
  // Unpacker
  // ---------------------------------------------------------------------------
  snz_unpacker #(
    .NUM_PORTS  (NUM_PORTS),
    .POOL_SLOTS (POOL_SLOTS),
    .CXS_SLOTS  (CXS_SLOTS)
  ) u_unpacker (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n_r),
    .i_link_up         (link_up),
    .i_acc_valid       (acc_valid),
    .i_acc             (acc),
    .o_str_slots       (str_slots),
    .o_str_count       (str_count),
    .o_str_group_ready (str_group_ready),
    .i_str_pop         (str_pop),
    .o_freed           (local_freed),
    .o_fatal           (unp_fatal)
  );

  // ---------------------------------------------------------------------------
  // CXS egress ports
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_egress
    snz_cxs_egress #(
      .CXS_DATA_W (CXS_DATA_W),
      .CXS_CNTL_W (CXS_CNTL_W),
      .CXS_CHECK  (CXS_CHECK)
    ) u_egress (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n_r),
      .o_cxsvalid         (egr_valid[p]),
      .o_cxsvalidchk      (egr_valid_chk[p]),
      .o_cxsdata          (o_egr_cxsdata[p]),
      .o_cxsdatachk       (o_egr_cxsdatachk[p]),
      .o_cxscntl          (o_egr_cxscntl[p]),
      .o_cxscntlchk       (o_egr_cxscntlchk[p]),
      .o_cxsprcltype      (o_egr_cxsprcltype[p]),
      .o_cxsprcltypechk   (o_egr_cxsprcltypechk[p]),
      .o_cxslast          (o_egr_cxslast[p]),
      .o_cxslastchk       (o_egr_cxslastchk[p]),
      .o_cxscrdrtn        (egr_return[p]),
      .o_cxscrdrtnchk     (egr_return_chk[p]),
      .o_cxsactivereq     (egr_req[p]),
      .o_cxsactivereqchk  (egr_req_chk[p]),
      .i_cxscrdgnt        (i_egr_cxscrdgnt[p]),
      .i_cxscrdgntchk     (i_egr_cxscrdgntchk[p]),
      .i_cxsactiveack     (i_egr_cxsactiveack[p]),
      .i_cxsactiveackchk  (i_egr_cxsactiveackchk[p]),
      .i_cxsdeacthint     (i_egr_cxsdeacthint[p]),
      .i_cxsdeacthintchk  (i_egr_cxsdeacthintchk[p]),
      .i_link_active      (link_active),
      .i_cont_mode        (cfg.cont_mode[p]),
      .i_deact_req        (cfg.egr_deact_req[p]),
      .i_quarantine_clear (cfg.quarantine_clear[p]),
      .i_str_slots        (str_slots[p]),
      .i_str_count        (str_count[p]),
      .i_str_group_ready  (str_group_ready[p]),
      .o_str_pop          (str_pop[p]),
      .o_state            (egr_state[p]),
      .o_quarantined      (egr_quarantined[p]),
      .o_event            (egr_event[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Link manager and registers
  // ---------------------------------------------------------------------------
  snz_link_mgr #(
    .NUM_PORTS   (NUM_PORTS),
    .PHYS_LANES  (PHYS_LANES),
    .SPARE_LANES (SPARE_LANES),
    .POOL_SLOTS  (POOL_SLOTS),
    .SMALL       (SMALL),
    .FEC         (FEC)
  ) u_link_mgr (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n_r),
    .i_pclk            (i_pclk),
    .i_presetn         (i_presetn),
    .i_psel            (i_psel),
    .i_penable         (i_penable),
    .i_pwrite          (i_pwrite),
    .i_paddr           (i_paddr),
    .i_pwdata          (i_pwdata),
    .i_pstrb           (i_pstrb),
    .i_pprot           (i_pprot),
    .o_prdata          (o_prdata),
    .o_pready          (o_pready),
    .o_pslverr         (o_pslverr),
    .o_irq             (o_irq),
    .i_phy_ready       (i_phy_ready),
    .o_sb_tx_valid     (o_phy_sb_tx_valid),
    .o_sb_tx_data      (o_phy_sb_tx_data),
    .i_sb_rx_valid     (i_phy_sb_rx_valid),
    .i_sb_rx_data      (i_phy_sb_rx_data),
    .o_tx_mode         (lane_tx_mode),
    .o_rx_mode         (lane_rx_mode),
    .o_tx_fail_map     (lane_tx_fail_map),
    .o_rx_fail_map     (lane_rx_fail_map),
    .i_rx_prbs_fail    (lane_rx_prbs_fail),
    .i_rx_aligned      (lane_rx_aligned),
    .i_lane_errors     (lane_errors),
    .o_link_up         (link_up),
    .o_link_active     (link_active),
    .o_retrain         (retrain),
    .o_tx_retrain      (tx_retrain),
    .o_credit_init     (credit_init),
    .o_far_pool        (far_pool),
    .o_cfg             (cfg),
    .i_ing_state       (ing_state),
    .i_ing_quarantined (ing_quarantined),
    .i_ing_event       (ing_event),
    .i_egr_state       (egr_state),
    .i_egr_quarantined (egr_quarantined),
    .i_egr_event       (egr_event),
    .i_tx_event        (tx_event),
    .i_rx_event        (rx_event),
    .i_fec_tx_event    (fec_tx_event),
    .i_fec_rx_event    (fec_rx_event),
    .i_rx_synced       (rx_synced),
    .i_rx_bad_run      (rx_bad_run),
    .i_unp_fatal       (unp_fatal),
    .o_bad_threshold   (bad_threshold)
  );

endmodule
