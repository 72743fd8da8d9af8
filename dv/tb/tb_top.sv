// =============================================================================
// tb_top.sv
// Two adapters back to back through the behavioral PHY
// =============================================================================

module tb_top #(
  parameter bit SMALL   = 1'b1,
  parameter bit FEC     = 1'b0,
  parameter bit FEC_FAR = FEC
);
  import snz_tb_pkg::*;

  localparam int unsigned NUM_PORTS = SMALL ? 2 : 4;
  localparam int unsigned DATA_W    = SMALL ? 256 : 512;
  localparam int unsigned CNTL_W    = SMALL ? 14 : 36;
  localparam int unsigned CNTL_CHK  = (CNTL_W + 7) / 8;
  localparam int unsigned LANES     = SMALL ? 17 : 68;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // i_clk at 600 MHz, i_pclk at 100 MHz with an unrelated phase
  logic clk  = 1'b0;
  logic pclk = 1'b0;

  always #833 clk = ~clk;

  initial begin
    #1234;
    forever #5000 pclk = ~pclk;
  end

  always @(posedge clk) snz_tb_cycle <= snz_tb_cycle + 1;

  // The adapter registers its core reset, so its units are first reset at the
  // second clock edge and hold their random start state at the first.
  // Assertions are therefore switched on at the falling edge after the second.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  snz_tb_die_if die_if [2] (clk);
  snz_tb_phy_if phy_if [2] (clk);
  snz_tb_apb_if apb_if [2] (pclk);

  virtual snz_tb_cxs_if ing_vif [2][4];
  virtual snz_tb_cxs_if egr_vif [2][4];
  virtual snz_tb_die_if die_vif [2];
  virtual snz_tb_phy_if phy_vif [2];
  virtual snz_tb_apb_if apb_vif [2];

  // ---------------------------------------------------------------------------
  // Adapters
  // ---------------------------------------------------------------------------
  for (genvar d = 0; d < 2; d++) begin : g_die
    logic [NUM_PORTS-1:0]                 ing_valid;
    logic [NUM_PORTS-1:0]                 ing_validchk;
    logic [NUM_PORTS-1:0][DATA_W-1:0]     ing_data;
    logic [NUM_PORTS-1:0][DATA_W/8-1:0]   ing_datachk;
    logic [NUM_PORTS-1:0][CNTL_W-1:0]     ing_cntl;
    logic [NUM_PORTS-1:0][CNTL_CHK-1:0]   ing_cntlchk;
    logic [NUM_PORTS-1:0][2:0]            ing_prcltype;
    logic [NUM_PORTS-1:0]                 ing_prcltypechk;
    logic [NUM_PORTS-1:0]                 ing_last;
    logic [NUM_PORTS-1:0]                 ing_lastchk;
    logic [NUM_PORTS-1:0]                 ing_crdrtn;
    logic [NUM_PORTS-1:0]                 ing_crdrtnchk;
    logic [NUM_PORTS-1:0]                 ing_activereq;
    logic [NUM_PORTS-1:0]                 ing_activereqchk;
    logic [NUM_PORTS-1:0]                 ing_crdgnt;
    logic [NUM_PORTS-1:0]                 ing_crdgntchk;
    logic [NUM_PORTS-1:0]                 ing_activeack;
    logic [NUM_PORTS-1:0]                 ing_activeackchk;
    logic [NUM_PORTS-1:0]                 ing_deacthint;
    logic [NUM_PORTS-1:0]                 ing_deacthintchk;

    logic [NUM_PORTS-1:0]                 egr_valid;
    logic [NUM_PORTS-1:0]                 egr_validchk;
    logic [NUM_PORTS-1:0][DATA_W-1:0]     egr_data;
    logic [NUM_PORTS-1:0][DATA_W/8-1:0]   egr_datachk;
    logic [NUM_PORTS-1:0][CNTL_W-1:0]     egr_cntl;
    logic [NUM_PORTS-1:0][CNTL_CHK-1:0]   egr_cntlchk;
    logic [NUM_PORTS-1:0][2:0]            egr_prcltype;
    logic [NUM_PORTS-1:0]                 egr_prcltypechk;
    logic [NUM_PORTS-1:0]                 egr_last;
    logic [NUM_PORTS-1:0]                 egr_lastchk;
    logic [NUM_PORTS-1:0]                 egr_crdrtn;
    logic [NUM_PORTS-1:0]                 egr_crdrtnchk;
    logic [NUM_PORTS-1:0]                 egr_activereq;
    logic [NUM_PORTS-1:0]                 egr_activereqchk;
    logic [NUM_PORTS-1:0]                 egr_crdgnt;
    logic [NUM_PORTS-1:0]                 egr_crdgntchk;
    logic [NUM_PORTS-1:0]                 egr_activeack;
    logic [NUM_PORTS-1:0]                 egr_activeackchk;
    logic [NUM_PORTS-1:0]                 egr_deacthint;
    logic [NUM_PORTS-1:0]                 egr_deacthintchk;

    logic [LANES-1:0][31:0]               tx_lane;
    logic [LANES-1:0][31:0]               rx_lane;

    // Released builds leave FEC at the top's default, so that they
    // instantiate the adapter exactly as before
    localparam bit DIE_FEC = d == 0 ? FEC : FEC_FAR;

    snz_d2d_top #(
`ifdef SNZ_TB_FEC
      .FEC   (DIE_FEC),
`endif
      .SMALL (SMALL)
    ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (die_if[d].rst_n),
      .i_pclk                (pclk),
      .i_presetn             (apb_if[d].presetn),
      .i_ing_cxsvalid        (ing_valid),
      .i_ing_cxsvalidchk     (ing_validchk),
      .i_ing_cxsdata         (ing_data),
      .i_ing_cxsdatachk      (ing_datachk),
      .i_ing_cxscntl         (ing_cntl),
      .i_ing_cxscntlchk      (ing_cntlchk),
      .i_ing_cxsprcltype     (ing_prcltype),
      .i_ing_cxsprcltypechk  (ing_prcltypechk),
      .i_ing_cxslast         (ing_last),
      .i_ing_cxslastchk      (ing_lastchk),
      .i_ing_cxscrdrtn       (ing_crdrtn),
      .i_ing_cxscrdrtnchk    (ing_crdrtnchk),
      .i_ing_cxsactivereq    (ing_activereq),
      .i_ing_cxsactivereqchk (ing_activereqchk),
      .o_ing_cxscrdgnt       (ing_crdgnt),
      .o_ing_cxscrdgntchk    (ing_crdgntchk),
      .o_ing_cxsactiveack    (ing_activeack),
      .o_ing_cxsactiveackchk (ing_activeackchk),
      .o_ing_cxsdeacthint    (ing_deacthint),
      .o_ing_cxsdeacthintchk (ing_deacthintchk),
      .o_egr_cxsvalid        (egr_valid),
      .o_egr_cxsvalidchk     (egr_validchk),
      .o_egr_cxsdata         (egr_data),
      .o_egr_cxsdatachk      (egr_datachk),
      .o_egr_cxscntl         (egr_cntl),
      .o_egr_cxscntlchk      (egr_cntlchk),
      .o_egr_cxsprcltype     (egr_prcltype),
      .o_egr_cxsprcltypechk  (egr_prcltypechk),
      .o_egr_cxslast         (egr_last),
      .o_egr_cxslastchk      (egr_lastchk),
      .o_egr_cxscrdrtn       (egr_crdrtn),
      .o_egr_cxscrdrtnchk    (egr_crdrtnchk),
      .o_egr_cxsactivereq    (egr_activereq),
      .o_egr_cxsactivereqchk (egr_activereqchk),
      .i_egr_cxscrdgnt       (egr_crdgnt),
      .i_egr_cxscrdgntchk    (egr_crdgntchk),
      .i_egr_cxsactiveack    (egr_activeack),
      .i_egr_cxsactiveackchk (egr_activeackchk),
      .i_egr_cxsdeacthint    (egr_deacthint),
      .i_egr_cxsdeacthintchk (egr_deacthintchk),
      .o_phy_tx_lane         (tx_lane),
      .i_phy_rx_lane         (rx_lane),
      .i_phy_ready           (die_if[d].phy_ready),
      .o_phy_sb_tx_valid     (phy_if[d].sb_tx_valid),
      .o_phy_sb_tx_data      (phy_if[d].sb_tx_data),
      .i_phy_sb_rx_valid     (phy_if[1-d].sb_rx_valid),
      .i_phy_sb_rx_data      (phy_if[1-d].sb_rx_data),
      .i_psel                (apb_if[d].psel),
      .i_penable             (apb_if[d].penable),
      .i_pwrite              (apb_if[d].pwrite),
      .i_paddr               (apb_if[d].paddr),
      .i_pwdata              (apb_if[d].pwdata),
      .i_pstrb               (apb_if[d].pstrb),
      .i_pprot               (apb_if[d].pprot),
      .o_prdata              (apb_if[d].prdata),
      .o_pready              (apb_if[d].pready),
      .o_pslverr             (apb_if[d].pslverr),
      .o_irq                 (die_if[d].irq)
    );

    // Register block inputs, for the coverage
    assign die_if[d].link_state = 4'(u_dut.u_link_mgr.u_regs.i_state);
    assign die_if[d].ing_state  = 8'(u_dut.u_link_mgr.u_regs.i_ing_state);
    assign die_if[d].egr_state  = 8'(u_dut.u_link_mgr.u_regs.i_egr_state);
    assign die_if[d].cont_mode  = 4'(u_dut.u_link_mgr.u_regs.o_cfg.cont_mode);
    assign die_if[d].rx_event   = 5'(u_dut.u_link_mgr.u_regs.i_rx_event);
    assign die_if[d].tx_event   = 5'(u_dut.u_link_mgr.u_regs.i_tx_event);
    assign die_if[d].ing_event  = 28'(u_dut.u_link_mgr.u_regs.i_ing_event);
    assign die_if[d].egr_event  = 8'(u_dut.u_link_mgr.u_regs.i_egr_event);
    assign die_if[d].fatal      = u_dut.u_link_mgr.u_regs.i_fatal;

`ifdef SNZ_TB_FEC
    // FEC link layer state, for the coverage
    if (DIE_FEC) begin : g_fec_probe
      assign die_if[d].fec_counted       = u_dut.g_fec.u_link_rx.counted;
      assign die_if[d].fec_corrected     = u_dut.g_fec.u_link_rx.pipe3_corrected_r;
      assign die_if[d].fec_uncorrectable = u_dut.g_fec.u_link_rx.pipe3_uncorrectable_r;
      assign die_if[d].fec_nak_take      = u_dut.g_fec.nak_take;
      assign die_if[d].fec_nak_count     = u_dut.g_fec.nak.count;
      assign die_if[d].fec_replay_runs   = 5'(u_dut.g_fec.u_link_tx.u_replay.head_valid_r)
                                         + 5'(u_dut.g_fec.u_link_tx.u_replay.queue_count_r);
      assign die_if[d].fec_timer_replay  = u_dut.g_fec.u_link_tx.timer_sent;
      assign die_if[d].fec_held          = |u_dut.g_fec.u_link_rx.u_window.held_r;
      assign die_if[d].fec_link_up       = u_dut.g_fec.u_link_rx.i_link_up;
      assign die_if[d].fec_retrain       = u_dut.g_fec.u_link_rx.i_retrain;
      assign die_if[d].fec_lane_run      = u_dut.u_link_mgr.lane_run;
    end
`endif

    // Lanes
    for (genvar l = 0; l < 68; l++) begin : g_lane
      if (l < LANES) begin : g_used
        assign phy_if[d].tx[l] = tx_lane[l];
        assign rx_lane[l]      = phy_if[1-d].rx[l];
      end else begin : g_absent
        assign phy_if[d].tx[l] = '0;
      end
    end

    // CXS ports
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      snz_tb_cxs_if ing (clk);
      snz_tb_cxs_if egr (clk);

      assign ing_valid[p]        = ing.valid;
      assign ing_validchk[p]     = ing.validchk;
      assign ing_data[p]         = ing.data[DATA_W-1:0];
      assign ing_datachk[p]      = ing.datachk[DATA_W/8-1:0];
      assign ing_cntl[p]         = ing.cntl[CNTL_W-1:0];
      assign ing_cntlchk[p]      = ing.cntlchk[CNTL_CHK-1:0];
      assign ing_prcltype[p]     = ing.prcltype;
      assign ing_prcltypechk[p]  = ing.prcltypechk;
      assign ing_last[p]         = ing.last;
      assign ing_lastchk[p]      = ing.lastchk;
      assign ing_crdrtn[p]       = ing.crdrtn;
      assign ing_crdrtnchk[p]    = ing.crdrtnchk;
      assign ing_activereq[p]    = ing.activereq;
      assign ing_activereqchk[p] = ing.activereqchk;
      assign ing.crdgnt          = ing_crdgnt[p];
      assign ing.crdgntchk       = ing_crdgntchk[p];
      assign ing.activeack       = ing_activeack[p];
      assign ing.activeackchk    = ing_activeackchk[p];
      assign ing.deacthint       = ing_deacthint[p];
      assign ing.deacthintchk    = ing_deacthintchk[p];

      assign egr.valid           = egr_valid[p];
      assign egr.validchk        = egr_validchk[p];
      assign egr.data            = 512'(egr_data[p]);
      assign egr.datachk         = 64'(egr_datachk[p]);
      assign egr.cntl            = 36'(egr_cntl[p]);
      assign egr.cntlchk         = 5'(egr_cntlchk[p]);
      assign egr.prcltype        = egr_prcltype[p];
      assign egr.prcltypechk     = egr_prcltypechk[p];
      assign egr.last            = egr_last[p];
      assign egr.lastchk         = egr_lastchk[p];
      assign egr.crdrtn          = egr_crdrtn[p];
      assign egr.crdrtnchk       = egr_crdrtnchk[p];
      assign egr.activereq       = egr_activereq[p];
      assign egr.activereqchk    = egr_activereqchk[p];
      assign egr_crdgnt[p]       = egr.crdgnt;
      assign egr_crdgntchk[p]    = egr.crdgntchk;
      assign egr_activeack[p]    = egr.activeack;
      assign egr_activeackchk[p] = egr.activeackchk;
      assign egr_deacthint[p]    = egr.deacthint;
      assign egr_deacthintchk[p] = egr.deacthintchk;

      initial begin
        ing_vif[d][p] = ing;
        egr_vif[d][p] = egr;
      end
    end

    initial begin
      die_vif[d] = die_if[d];
      phy_vif[d] = phy_if[d];
      apb_vif[d] = apb_if[d];
    end
  end

  for (genvar d = 0; d < 2; d++) begin : g_phy
    snz_tb_phy #(
      .LANES (LANES)
    ) u_phy (
      .pif (phy_if[d])
    );
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    snz_tb_cfg   cfg;
    snz_tb_env   env;
    string       test_name;
    int unsigned seed;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bringup";
`ifndef SNZ_TB_FEC
    if (FEC || FEC_FAR) $fatal(1, "tb_top: FEC set in a build without SNZ_TB_FEC");
`endif
    cfg = new(SMALL, seed, FEC, FEC_FAR);
    $display("tb_top: %s build, test %s, seed %0d", cfg.build_name(), test_name, seed);

    #1;
    env = new(cfg);
    for (int d = 0; d < 2; d++) begin
      env.dif[d] = die_vif[d];
      env.pif[d] = phy_vif[d];
      env.aif[d] = apb_vif[d];
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.ing_vif[d][p] = ing_vif[d][p];
        env.egr_vif[d][p] = egr_vif[d][p];
      end
      die_vif[d].rst_n     = 1'b0;
      die_vif[d].phy_ready = 1'b0;
      apb_vif[d].presetn   = 1'b0;
    end
    env.build();
    env.start();
    snz_tb_tests::run(env, test_name);
    env.finish();
  end

endmodule
