// =============================================================================
// tb_gate_reset.sv
// Small-build netlist leaving reset from unknown state
// =============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int unsigned PORTS       = 2;
  localparam int unsigned DATA_W      = 256;
  localparam int unsigned CNTL_W      = 14;
  localparam int unsigned CNTL_CHK    = 2;
  localparam int unsigned LANES       = 17;
  localparam int unsigned RESET_PCLKS = 16;
  localparam int unsigned CHECK_CLKS  = 512;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // i_clk at 600 MHz, i_pclk at 100 MHz with an unrelated phase
  logic clk  = 1'b0;
  logic pclk = 1'b0;

  always #0.8335 clk = ~clk;

  initial begin
    #1.234;
    forever #5 pclk = ~pclk;
  end

  // ---------------------------------------------------------------------------
  // Inputs, quiet with odd parity on every check bit
  // ---------------------------------------------------------------------------
  logic                            rst_n              = 1'b0;
  logic                            presetn            = 1'b0;

  logic [PORTS-1:0]                ing_valid          = '0;
  logic [PORTS-1:0]                ing_validchk       = '1;
  logic [PORTS-1:0][DATA_W-1:0]    ing_data           = '0;
  logic [PORTS-1:0][DATA_W/8-1:0]  ing_datachk        = '1;
  logic [PORTS-1:0][CNTL_W-1:0]    ing_cntl           = '0;
  logic [PORTS-1:0][CNTL_CHK-1:0]  ing_cntlchk        = '1;
  logic [PORTS-1:0][2:0]           ing_prcltype       = '0;
  logic [PORTS-1:0]                ing_prcltypechk    = '1;
  logic [PORTS-1:0]                ing_last           = '0;
  logic [PORTS-1:0]                ing_lastchk        = '1;
  logic [PORTS-1:0]                ing_crdrtn         = '0;
  logic [PORTS-1:0]                ing_crdrtnchk      = '1;
  logic [PORTS-1:0]                ing_activereq      = '0;
  logic [PORTS-1:0]                ing_activereqchk   = '1;

  logic [PORTS-1:0]                egr_crdgnt         = '0;
  logic [PORTS-1:0]                egr_crdgntchk      = '1;
  logic [PORTS-1:0]                egr_activeack      = '0;
  logic [PORTS-1:0]                egr_activeackchk   = '1;
  logic [PORTS-1:0]                egr_deacthint      = '0;
  logic [PORTS-1:0]                egr_deacthintchk   = '1;

  logic [LANES-1:0][31:0]          rx_lane            = '0;
  logic                            phy_ready          = 1'b0;
  logic                            sb_rx_valid        = 1'b0;
  logic [7:0]                      sb_rx_data         = '0;

  logic                            psel               = 1'b0;
  logic                            penable            = 1'b0;
  logic                            pwrite             = 1'b0;
  logic [11:0]                     paddr              = '0;
  logic [31:0]                     pwdata             = '0;
  logic [3:0]                      pstrb              = '0;
  logic [2:0]                      pprot              = '0;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire  [PORTS-1:0]                ing_crdgnt;
  wire  [PORTS-1:0]                ing_crdgntchk;
  wire  [PORTS-1:0]                ing_activeack;
  wire  [PORTS-1:0]                ing_activeackchk;
  wire  [PORTS-1:0]                ing_deacthint;
  wire  [PORTS-1:0]                ing_deacthintchk;

  wire  [PORTS-1:0]                egr_valid;
  wire  [PORTS-1:0]                egr_validchk;
  wire  [PORTS*DATA_W-1:0]         egr_data;
  wire  [PORTS*DATA_W/8-1:0]       egr_datachk;
  wire  [PORTS*CNTL_W-1:0]         egr_cntl;
  wire  [PORTS*CNTL_CHK-1:0]       egr_cntlchk;
  wire  [PORTS*3-1:0]              egr_prcltype;
  wire  [PORTS-1:0]                egr_prcltypechk;
  wire  [PORTS-1:0]                egr_last;
  wire  [PORTS-1:0]                egr_lastchk;
  wire  [PORTS-1:0]                egr_crdrtn;
  wire  [PORTS-1:0]                egr_crdrtnchk;
  wire  [PORTS-1:0]                egr_activereq;
  wire  [PORTS-1:0]                egr_activereqchk;

  wire  [LANES*32-1:0]             tx_lane;
  wire                             sb_tx_valid;
  wire  [7:0]                      sb_tx_data;

  wire  [31:0]                     prdata;
  wire                             pready;
  wire                             pslverr;
  wire                             irq;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  snz_d2d_top_netlist u_dut (
    .i_clk                 (clk),
    .i_rst_n               (rst_n),
    .i_pclk                (pclk),
    .i_presetn             (presetn),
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
    .i_phy_ready           (phy_ready),
    .o_phy_sb_tx_valid     (sb_tx_valid),
    .o_phy_sb_tx_data      (sb_tx_data),
    .i_phy_sb_rx_valid     (sb_rx_valid),
    .i_phy_sb_rx_data      (sb_rx_data),
    .i_psel                (psel),
    .i_penable             (penable),
    .i_pwrite              (pwrite),
    .i_paddr               (paddr),
    .i_pwdata              (pwdata),
    .i_pstrb               (pstrb),
    .i_pprot               (pprot),
    .o_prdata              (prdata),
    .o_pready              (pready),
    .o_pslverr             (pslverr),
    .o_irq                 (irq)
  );

  // ---------------------------------------------------------------------------
  // Checked outputs
  // ---------------------------------------------------------------------------
  // Every control output and its check bit must be 0 or 1 in every clock
  // from the release of both resets on:
  //   CXSCRDGNT, CXSACTIVEACK, CXSDEACTHINT of both ingress ports
  //   CXSVALID, CXSCRDRTN, CXSACTIVEREQ of both egress ports
  //   o_phy_tx_lane, all zero in lane mode OFF with the PHY not ready
  //   o_phy_sb_tx_valid
  //   o_pready, o_pslverr, o_irq
  // Outputs that only carry meaning with a valid (CXS flit fields and their
  // check bits, o_phy_sb_tx_data, o_prdata) are counted but not checked.
  int unsigned checks;
  int unsigned errors;
  int unsigned data_unknown;

  task automatic check_known(input string name, input logic [LANES*32-1:0] value, input int unsigned width);
    int unsigned unknown;
    unknown = 0;
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        unknown++;
      end
    end
    checks++;
    if (unknown != 0) begin
      errors++;
      if (errors <= 20) begin
        $display("tb_gate_reset: FAIL %s has %0d unknown bits at %t", name, unknown, $realtime);
      end
    end
  endtask

  task automatic check_outputs();
    check_known("o_ing_cxscrdgnt",       ing_crdgnt,       PORTS);
    check_known("o_ing_cxscrdgntchk",    ing_crdgntchk,    PORTS);
    check_known("o_ing_cxsactiveack",    ing_activeack,    PORTS);
    check_known("o_ing_cxsactiveackchk", ing_activeackchk, PORTS);
    check_known("o_ing_cxsdeacthint",    ing_deacthint,    PORTS);
    check_known("o_ing_cxsdeacthintchk", ing_deacthintchk, PORTS);
    check_known("o_egr_cxsvalid",        egr_valid,        PORTS);
    check_known("o_egr_cxsvalidchk",     egr_validchk,     PORTS);
    check_known("o_egr_cxscrdrtn",       egr_crdrtn,       PORTS);
    check_known("o_egr_cxscrdrtnchk",    egr_crdrtnchk,    PORTS);
    check_known("o_egr_cxsactivereq",    egr_activereq,    PORTS);
    check_known("o_egr_cxsactivereqchk", egr_activereqchk, PORTS);
    check_known("o_phy_tx_lane",         tx_lane,          LANES * 32);
    check_known("o_phy_sb_tx_valid",     sb_tx_valid,      1);
    check_known("o_pready",              pready,           1);
    check_known("o_pslverr",             pslverr,          1);
    check_known("o_irq",                 irq,              1);
  endtask

  function automatic int unsigned count_unknown(input logic [PORTS*DATA_W-1:0] value, input int unsigned width);
    count_unknown = 0;
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        count_unknown++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    $timeformat(-9, 3, " ns", 0);
    checks = 0;
    errors = 0;

    // Both resets held over RESET_PCLKS clocks of i_pclk (about 96 of i_clk)
    repeat (RESET_PCLKS) @(posedge pclk);
    @(negedge pclk);
    presetn = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    repeat (CHECK_CLKS) begin
      @(negedge clk);
      check_outputs();
    end

    data_unknown = count_unknown(egr_data, PORTS * DATA_W) + count_unknown(egr_datachk, PORTS * DATA_W / 8)
                 + count_unknown(egr_cntl, PORTS * CNTL_W) + count_unknown(egr_cntlchk, PORTS * CNTL_CHK)
                 + count_unknown(egr_prcltype, PORTS * 3) + count_unknown(egr_prcltypechk, PORTS)
                 + count_unknown(egr_last, PORTS) + count_unknown(egr_lastchk, PORTS)
                 + count_unknown(sb_tx_data, 8) + count_unknown(prdata, 32);
    $display("MEASURE gate_reset: %0d unknown bits on unchecked data outputs", data_unknown);
    $display("tb_gate_reset: %0d output checks over %0d clocks, %0d failed", checks, CHECK_CLKS, errors);

    if (errors != 0) begin
      $fatal(1, "tb_gate_reset: FAIL");
    end
    $display("tb_gate_reset: PASS");
    $finish;
  end

endmodule
