// =============================================================================
// snz_link_mgr.sv
// Link state machine, sideband messages and registers
// =============================================================================

module snz_link_mgr
  import snz_pkg::*;
  import snz_link_pkg::*;
  import snz_fec_pkg::SCORE_W;
  import snz_fec_pkg::fec_tx_event_t;
  import snz_fec_pkg::fec_rx_event_t;
#(
  parameter int unsigned NUM_PORTS   = 4,
  parameter int unsigned PHYS_LANES  = 68,
  parameter int unsigned SPARE_LANES = 4,
  parameter int unsigned POOL_SLOTS  = 1024,
  parameter bit          SMALL       = 1'b0,
  parameter bit          FEC         = 1'b0
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_pclk,
  input  logic                                 i_presetn,

  // APB4 slave
  input  logic                                 i_psel,
  input  logic                                 i_penable,
  input  logic                                 i_pwrite,
  input  logic [11:0]                          i_paddr,
  input  logic [31:0]                          i_pwdata,
  input  logic [3:0]                           i_pstrb,
  input  logic [2:0]                           i_pprot,
  output logic [31:0]                          o_prdata,
  output logic                                 o_pready,
  output logic                                 o_pslverr,
  output logic                                 o_irq,

  // PHY sideband and status
  input  logic                                 i_phy_ready,
  output logic                                 o_sb_tx_valid,
  output logic [SB_W-1:0]                      o_sb_tx_data,
  input  logic                                 i_sb_rx_valid,
  input  logic [SB_W-1:0]                      i_sb_rx_data,

  // Lane unit control
  output lane_mode_e                           o_tx_mode,
  output lane_mode_e                           o_rx_mode,
  output logic [PHYS_LANES-1:0]                o_tx_fail_map,
  output logic [PHYS_LANES-1:0]                o_rx_fail_map,
  input  logic [PHYS_LANES-1:0]                i_rx_prbs_fail,
  input  logic                                 i_rx_aligned,
  input  logic [PHYS_LANES-1:0][7:0]           i_lane_errors,

  // Link state towards the datapath
  output logic                                 o_link_up,
  output logic                                 o_link_active,
  output logic                                 o_retrain,
  output logic                                 o_tx_retrain,
  output logic                                 o_credit_init,
  output logic [MAX_STREAMS-1:0][FREED_W-1:0]  o_far_pool,
  output cfg_t                                 o_cfg,

  // Datapath status and events
  input  cxs_state_e [NUM_PORTS-1:0]           i_ing_state,
  input  logic [NUM_PORTS-1:0]                 i_ing_quarantined,
  input  ing_event_t [NUM_PORTS-1:0]           i_ing_event,
  input  cxs_state_e [NUM_PORTS-1:0]           i_egr_state,
  input  logic [NUM_PORTS-1:0]                 i_egr_quarantined,
  input  egr_event_t [NUM_PORTS-1:0]           i_egr_event,
  input  tx_event_t                            i_tx_event,
  input  rx_event_t                            i_rx_event,
  input  logic                                 i_rx_synced,
  input  logic                                 i_rx_bad_run,
  input  logic                                 i_unp_fatal,
  output logic [15:0]                          o_bad_threshold,

  // FEC mode events, tied to zero in CRC mode
  input  fec_tx_event_t                        i_fec_tx_event,
  input  fec_rx_event_t                        i_fec_rx_event
);

  // ---------------------------------------------------------------------------
  // APB bridge and registers
  // ---------------------------------------------------------------------------
  logic                    reg_access;
  logic                    reg_write;
  logic [REG_ADDR_W-1:0]   reg_addr;
  logic [31:0]             reg_wdata;
  logic [3:0]              reg_strb;
  logic [31:0]             reg_rdata;
  logic                    reg_error;
  cfg_t                    cfg;
  link_state_e             link_state;
  logic                    fatal;
  logic                    mode_mismatch;
  logic                    lane_run;
  logic [SCORE_W-1:0]      lane_threshold;

  assign fatal = i_unp_fatal || i_rx_event.fatal;

  snz_link_apb u_apb (
    .i_pclk    (i_pclk),
    .i_presetn (i_presetn),
    .i_psel    (i_psel),
    .i_penable (i_penable),
    .i_pwrite  (i_pwrite),
    .i_paddr   (i_paddr),
    .i_pwdata  (i_pwdata),
    .i_pstrb   (i_pstrb),
    .o_prdata  (o_prdata),
    .o_pready  (o_pready),
    .o_pslverr (o_pslverr),
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .o_access  (reg_access),
    .o_write   (reg_write),
    .o_addr    (reg_addr),
    .o_wdata   (reg_wdata),
    .o_strb    (reg_strb),
    .i_rdata   (reg_rdata),
    .i_error   (reg_error)
  );

  snz_link_regs #(
    .NUM_PORTS   (NUM_PORTS),
    .PHYS_LANES  (PHYS_LANES),
    .SPARE_LANES (SPARE_LANES),
    .SMALL       (SMALL),
    .FEC         (FEC)
  ) u_regs (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_access          (reg_access),
    .i_write           (reg_write),
    .i_addr            (reg_addr),
    .i_wdata           (reg_wdata),
    .i_strb            (reg_strb),
    .o_rdata           (reg_rdata),
    .o_error           (reg_error),
    .i_state           (link_state),
    .i_link_up         (o_link_up),
    .i_link_active     (o_link_active),
    .i_retrain         (o_retrain),
    .i_rx_aligned      (i_rx_aligned),
    .i_tx_fail_map     (o_tx_fail_map),
    .i_rx_fail_map     (o_rx_fail_map),
    .i_prbs_fail       (i_rx_prbs_fail),
    .i_lane_errors     (i_lane_errors),
    .i_ing_state       (i_ing_state),
    .i_ing_quarantined (i_ing_quarantined),
    .i_egr_state       (i_egr_state),
    .i_egr_quarantined (i_egr_quarantined),
    .i_ing_event       (i_ing_event),
    .i_egr_event       (i_egr_event),
    .i_tx_event        (i_tx_event),
    .i_rx_event        (i_rx_event),
    .i_rx_bad_run      (i_rx_bad_run),
    .i_fatal           (fatal),
    .i_fec_tx_event    (i_fec_tx_event),
    .i_fec_rx_event    (i_fec_rx_event),
    .i_mode_mismatch   (mode_mismatch),
    .i_lane_run        (lane_run),
    .o_cfg             (cfg),
    .o_bad_threshold   (o_bad_threshold),
    .o_lane_threshold  (lane_threshold),
    .o_irq             (o_irq)
  );

  assign o_cfg = cfg;

  // ---------------------------------------------------------------------------
  // Sideband
  // ---------------------------------------------------------------------------
  logic    sb_tx_req;
  logic    sb_tx_take;
  sb_msg_t sb_tx_msg;
  logic    sb_rx_valid;
  sb_msg_t sb_rx_msg;

  snz_link_sideband u_sideband (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_tx_req      (sb_tx_req),
    .i_tx_msg      (sb_tx_msg),
    .o_tx_take     (sb_tx_take),
    .o_rx_valid    (sb_rx_valid),
    .o_rx_msg      (sb_rx_msg),
    .o_sb_tx_valid (o_sb_tx_valid),
    .o_sb_tx_data  (o_sb_tx_data),
    .i_sb_rx_valid (i_sb_rx_valid),
    .i_sb_rx_data  (i_sb_rx_data)
  );

  // ---------------------------------------------------------------------------
  // Lane correction scores
  // ---------------------------------------------------------------------------
  // A lane correction run is a local retrain request like a bad-flit run,
  // and only the register block tells the two apart.
  logic bad_run;

  if (FEC) begin : g_lane_health
    snz_link_lane_health #(
      .LANES(PHYS_LANES - SPARE_LANES)
    ) u_lane_health (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_active    (link_state == LINK_ACTIVE),
      .i_threshold (lane_threshold),
      .i_event     (i_fec_rx_event),
      .o_run       (lane_run)
    );

    assign bad_run = i_rx_bad_run || lane_run;
  end else begin : g_no_lane_health
    assign lane_run = 1'b0;
    assign bad_run  = i_rx_bad_run;

    logic unused_lane_threshold;

    assign unused_lane_threshold = ^lane_threshold;
  end

  // ---------------------------------------------------------------------------
  // Link state machine
  // ---------------------------------------------------------------------------
  logic enable;

  assign enable = cfg.link_enable && i_phy_ready;

  snz_link_fsm #(
    .NUM_PORTS   (NUM_PORTS),
    .PHYS_LANES  (PHYS_LANES),
    .SPARE_LANES (SPARE_LANES),
    .POOL_SLOTS  (POOL_SLOTS),
    .FEC         (FEC)
  ) u_fsm (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_enable             (enable),
    .i_retrain_req        (cfg.retrain_req),
    .i_retrain_threshold  (cfg.retrain_threshold),
    .i_replay_start       (i_tx_event.replay_start),
    .i_replay_no_progress (i_tx_event.no_progress),
    .i_rx_bad_run         (bad_run),
    .i_rx_synced          (i_rx_synced),
    .i_prbs_clocks        (cfg.prbs_clocks),
    .i_train_timeout      (cfg.train_timeout),
    .i_fatal              (fatal),
    .o_tx_req             (sb_tx_req),
    .o_tx_msg             (sb_tx_msg),
    .i_tx_take            (sb_tx_take),
    .i_rx_valid           (sb_rx_valid),
    .i_rx_msg             (sb_rx_msg),
    .o_mode_mismatch      (mode_mismatch),
    .o_tx_mode            (o_tx_mode),
    .o_rx_mode            (o_rx_mode),
    .o_tx_fail_map        (o_tx_fail_map),
    .o_rx_fail_map        (o_rx_fail_map),
    .i_rx_prbs_fail       (i_rx_prbs_fail),
    .i_rx_aligned         (i_rx_aligned),
    .o_state              (link_state),
    .o_link_up            (o_link_up),
    .o_link_active        (o_link_active),
    .o_retrain            (o_retrain),
    .o_tx_retrain         (o_tx_retrain),
    .o_credit_init        (o_credit_init),
    .o_far_pool           (o_far_pool)
  );

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  // PPROT is not checked
  logic unused_pprot;

  assign unused_pprot = ^i_pprot;

endmodule
