// =============================================================================
// snz_d2d_top.sv
// Small-build netlist under the name of the RTL top
// =============================================================================

module snz_d2d_top #(
  parameter bit SMALL = 1'b1
) (
  // Clocks and resets
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_pclk,
  input  logic                  i_presetn,

  // CXS ingress ports
  input  logic [1:0]            i_ing_cxsvalid,
  input  logic [1:0]            i_ing_cxsvalidchk,
  input  logic [1:0][255:0]     i_ing_cxsdata,
  input  logic [1:0][31:0]      i_ing_cxsdatachk,
  input  logic [1:0][13:0]      i_ing_cxscntl,
  input  logic [1:0][1:0]       i_ing_cxscntlchk,
  input  logic [1:0][2:0]       i_ing_cxsprcltype,
  input  logic [1:0]            i_ing_cxsprcltypechk,
  input  logic [1:0]            i_ing_cxslast,
  input  logic [1:0]            i_ing_cxslastchk,
  input  logic [1:0]            i_ing_cxscrdrtn,
  input  logic [1:0]            i_ing_cxscrdrtnchk,
  input  logic [1:0]            i_ing_cxsactivereq,
  input  logic [1:0]            i_ing_cxsactivereqchk,
  output logic [1:0]            o_ing_cxscrdgnt,
  output logic [1:0]            o_ing_cxscrdgntchk,
  output logic [1:0]            o_ing_cxsactiveack,
  output logic [1:0]            o_ing_cxsactiveackchk,
  output logic [1:0]            o_ing_cxsdeacthint,
  output logic [1:0]            o_ing_cxsdeacthintchk,

  // CXS egress ports
  output logic [1:0]            o_egr_cxsvalid,
  output logic [1:0]            o_egr_cxsvalidchk,
  output logic [1:0][255:0]     o_egr_cxsdata,
  output logic [1:0][31:0]      o_egr_cxsdatachk,
  output logic [1:0][13:0]      o_egr_cxscntl,
  output logic [1:0][1:0]       o_egr_cxscntlchk,
  output logic [1:0][2:0]       o_egr_cxsprcltype,
  output logic [1:0]            o_egr_cxsprcltypechk,
  output logic [1:0]            o_egr_cxslast,
  output logic [1:0]            o_egr_cxslastchk,
  output logic [1:0]            o_egr_cxscrdrtn,
  output logic [1:0]            o_egr_cxscrdrtnchk,
  output logic [1:0]            o_egr_cxsactivereq,
  output logic [1:0]            o_egr_cxsactivereqchk,
  input  logic [1:0]            i_egr_cxscrdgnt,
  input  logic [1:0]            i_egr_cxscrdgntchk,
  input  logic [1:0]            i_egr_cxsactiveack,
  input  logic [1:0]            i_egr_cxsactiveackchk,
  input  logic [1:0]            i_egr_cxsdeacthint,
  input  logic [1:0]            i_egr_cxsdeacthintchk,

  // PHY lanes and sideband
  output logic [16:0][31:0]     o_phy_tx_lane,
  input  logic [16:0][31:0]     i_phy_rx_lane,
  input  logic                  i_phy_ready,
  output logic                  o_phy_sb_tx_valid,
  output logic [7:0]            o_phy_sb_tx_data,
  input  logic                  i_phy_sb_rx_valid,
  input  logic [7:0]            i_phy_sb_rx_data,

  // APB4 register port
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [11:0]           i_paddr,
  input  logic [31:0]           i_pwdata,
  input  logic [3:0]            i_pstrb,
  input  logic [2:0]            i_pprot,
  output logic [31:0]           o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  // Interrupt
  output logic                  o_irq
);

  // ---------------------------------------------------------------------------
  // Build and option checks
  // ---------------------------------------------------------------------------
  // The netlist holds the small build only. Coverage is refused because the
  // probes below do not follow the design.
  initial begin
    if (SMALL != 1'b1) begin
      $fatal(1, "snz_d2d_top: the netlist is the small build, SMALL must be 1");
    end
    if ($test$plusargs("COVER")) begin
      $fatal(1, "snz_d2d_top: no coverage on the netlist");
    end
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  snz_d2d_top_netlist u_netlist (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_pclk                (i_pclk),
    .i_presetn             (i_presetn),
    .i_ing_cxsvalid        (i_ing_cxsvalid),
    .i_ing_cxsvalidchk     (i_ing_cxsvalidchk),
    .i_ing_cxsdata         (i_ing_cxsdata),
    .i_ing_cxsdatachk      (i_ing_cxsdatachk),
    .i_ing_cxscntl         (i_ing_cxscntl),
    .i_ing_cxscntlchk      (i_ing_cxscntlchk),
    .i_ing_cxsprcltype     (i_ing_cxsprcltype),
    .i_ing_cxsprcltypechk  (i_ing_cxsprcltypechk),
    .i_ing_cxslast         (i_ing_cxslast),
    .i_ing_cxslastchk      (i_ing_cxslastchk),
    .i_ing_cxscrdrtn       (i_ing_cxscrdrtn),
    .i_ing_cxscrdrtnchk    (i_ing_cxscrdrtnchk),
    .i_ing_cxsactivereq    (i_ing_cxsactivereq),
    .i_ing_cxsactivereqchk (i_ing_cxsactivereqchk),
    .o_ing_cxscrdgnt       (o_ing_cxscrdgnt),
    .o_ing_cxscrdgntchk    (o_ing_cxscrdgntchk),
    .o_ing_cxsactiveack    (o_ing_cxsactiveack),
    .o_ing_cxsactiveackchk (o_ing_cxsactiveackchk),
    .o_ing_cxsdeacthint    (o_ing_cxsdeacthint),
    .o_ing_cxsdeacthintchk (o_ing_cxsdeacthintchk),
    .o_egr_cxsvalid        (o_egr_cxsvalid),
    .o_egr_cxsvalidchk     (o_egr_cxsvalidchk),
    .o_egr_cxsdata         (o_egr_cxsdata),
    .o_egr_cxsdatachk      (o_egr_cxsdatachk),
    .o_egr_cxscntl         (o_egr_cxscntl),
    .o_egr_cxscntlchk      (o_egr_cxscntlchk),
    .o_egr_cxsprcltype     (o_egr_cxsprcltype),
    .o_egr_cxsprcltypechk  (o_egr_cxsprcltypechk),
    .o_egr_cxslast         (o_egr_cxslast),
    .o_egr_cxslastchk      (o_egr_cxslastchk),
    .o_egr_cxscrdrtn       (o_egr_cxscrdrtn),
    .o_egr_cxscrdrtnchk    (o_egr_cxscrdrtnchk),
    .o_egr_cxsactivereq    (o_egr_cxsactivereq),
    .o_egr_cxsactivereqchk (o_egr_cxsactivereqchk),
    .i_egr_cxscrdgnt       (i_egr_cxscrdgnt),
    .i_egr_cxscrdgntchk    (i_egr_cxscrdgntchk),
    .i_egr_cxsactiveack    (i_egr_cxsactiveack),
    .i_egr_cxsactiveackchk (i_egr_cxsactiveackchk),
    .i_egr_cxsdeacthint    (i_egr_cxsdeacthint),
    .i_egr_cxsdeacthintchk (i_egr_cxsdeacthintchk),
    .o_phy_tx_lane         (o_phy_tx_lane),
    .i_phy_rx_lane         (i_phy_rx_lane),
    .i_phy_ready           (i_phy_ready),
    .o_phy_sb_tx_valid     (o_phy_sb_tx_valid),
    .o_phy_sb_tx_data      (o_phy_sb_tx_data),
    .i_phy_sb_rx_valid     (i_phy_sb_rx_valid),
    .i_phy_sb_rx_data      (i_phy_sb_rx_data),
    .i_psel                (i_psel),
    .i_penable             (i_penable),
    .i_pwrite              (i_pwrite),
    .i_paddr               (i_paddr),
    .i_pwdata              (i_pwdata),
    .i_pstrb               (i_pstrb),
    .i_pprot               (i_pprot),
    .o_prdata              (o_prdata),
    .o_pready              (o_pready),
    .o_pslverr             (o_pslverr),
    .o_irq                 (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Coverage probes
  // ---------------------------------------------------------------------------
  // The testbench reads these register block inputs for its coverage only.
  // The netlist has no internal names, so they are held at zero.
  typedef struct packed {
    logic [3:0] cont_mode;
  } probe_cfg_t;

  if (1) begin : u_link_mgr
    if (1) begin : u_regs
      logic [3:0]      i_state;
      logic [7:0]      i_ing_state;
      logic [7:0]      i_egr_state;
      logic [4:0]      i_rx_event;
      logic [4:0]      i_tx_event;
      logic [27:0]     i_ing_event;
      logic [7:0]      i_egr_event;
      logic            i_fatal;
      probe_cfg_t      o_cfg;

      assign i_state     = '0;
      assign i_ing_state = '0;
      assign i_egr_state = '0;
      assign i_rx_event  = '0;
      assign i_tx_event  = '0;
      assign i_ing_event = '0;
      assign i_egr_event = '0;
      assign i_fatal     = 1'b0;
      assign o_cfg       = '0;
    end
  end

endmodule
