// =============================================================================
// snz_cxs_ingress_fv.sv
// Ingress credit proof harness
// =============================================================================

module snz_cxs_ingress_fv
  import snz_pkg::*;
#(
  parameter int unsigned CXS_DATA_W  = 256,
  parameter int unsigned CXS_CNTL_W  = 14,
  parameter int unsigned QUEUE_SLOTS = 80,
  parameter int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1)
) (
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_cxsvalid,
  input logic [CXS_DATA_W-1:0]           i_cxsdata,
  input logic [CXS_DATA_W/8-1:0]         i_cxsdatachk,
  input logic [CXS_CNTL_W-1:0]           i_cxscntl,
  input logic [chk_w(CXS_CNTL_W)-1:0]    i_cxscntlchk,
  input logic [PRCLTYPE_W-1:0]           i_cxsprcltype,
  input logic                            i_cxsprcltypechk,
  input logic                            i_cxslast,
  input logic                            i_cxslastchk,
  input logic                            i_cxscrdrtn,
  input logic                            i_cxsactivereq,
  input logic                            i_cxsactivereqchk,
  input logic                            i_link_active,
  input logic                            i_quarantine_clear,
  input logic [TAKE_W-1:0]               i_q_take
);

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Reset in the first clock. CXSVALID and CXSCRDRTN carry good check bits,
  // so each is a real flit or return, and the transmitter may still send
  // without a credit. The request pair may fail its check.
  logic               init_r = 1'b1;
  logic [COUNT_W-1:0] q_count;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (COUNT_W'(i_q_take) <= q_count);
  end

  // ---------------------------------------------------------------------------
  // Port under test
  // ---------------------------------------------------------------------------
  snz_cxs_ingress #(
    .CXS_DATA_W  (CXS_DATA_W),
    .CXS_CNTL_W  (CXS_CNTL_W),
    .QUEUE_SLOTS (QUEUE_SLOTS)
  ) u_ingress (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cxsvalid         (i_cxsvalid),
    .i_cxsvalidchk      (!i_cxsvalid),
    .i_cxsdata          (i_cxsdata),
    .i_cxsdatachk       (i_cxsdatachk),
    .i_cxscntl          (i_cxscntl),
    .i_cxscntlchk       (i_cxscntlchk),
    .i_cxsprcltype      (i_cxsprcltype),
    .i_cxsprcltypechk   (i_cxsprcltypechk),
    .i_cxslast          (i_cxslast),
    .i_cxslastchk       (i_cxslastchk),
    .i_cxscrdrtn        (i_cxscrdrtn),
    .i_cxscrdrtnchk     (!i_cxscrdrtn),
    .i_cxsactivereq     (i_cxsactivereq),
    .i_cxsactivereqchk  (i_cxsactivereqchk),
    .o_cxscrdgnt        (),
    .o_cxscrdgntchk     (),
    .o_cxsactiveack     (),
    .o_cxsactiveackchk  (),
    .o_cxsdeacthint     (),
    .o_cxsdeacthintchk  (),
    .i_link_active      (i_link_active),
    .i_quarantine_clear (i_quarantine_clear),
    .o_q_slots          (),
    .o_q_count          (q_count),
    .o_q_grp_valid      (),
    .o_q_grp_len        (),
    .i_q_take           (i_q_take),
    .o_state            (),
    .o_quarantined      (),
    .o_event            ()
  );

endmodule
