// =============================================================================
// snz_cxs_egress_fv.sv
// Egress credit proof harness
// =============================================================================

module snz_cxs_egress_fv
  import snz_pkg::*;
#(
  parameter int unsigned CXS_DATA_W = 256,
  parameter int unsigned CXS_CNTL_W = 14,
  parameter int unsigned CXS_SLOTS  = CXS_DATA_W / SLOT_W,
  parameter int unsigned POP_W      = $clog2(CXS_SLOTS + 1)
) (
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic                      i_cxscrdgnt,
  input logic                      i_cxsactiveack,
  input logic                      i_cxsactiveackchk,
  input logic                      i_cxsdeacthint,
  input logic                      i_cxsdeacthintchk,
  input logic                      i_link_active,
  input logic                      i_cont_mode,
  input logic                      i_deact_req,
  input logic                      i_quarantine_clear,
  input slot_t [CXS_SLOTS-1:0]     i_str_slots,
  input logic [POP_W-1:0]          i_str_count,
  input logic                      i_str_group_ready
);

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Reset in the first clock. The grant carries a good check bit, so every
  // grant is a real one, while the acknowledge and hint checks may fail and
  // quarantine the port.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (i_str_count <= POP_W'(CXS_SLOTS));
  end

  // ---------------------------------------------------------------------------
  // Port under test
  // ---------------------------------------------------------------------------
  logic [POP_W-1:0] str_pop;

  snz_cxs_egress #(
    .CXS_DATA_W (CXS_DATA_W),
    .CXS_CNTL_W (CXS_CNTL_W)
  ) u_egress (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .o_cxsvalid         (),
    .o_cxsvalidchk      (),
    .o_cxsdata          (),
    .o_cxsdatachk       (),
    .o_cxscntl          (),
    .o_cxscntlchk       (),
    .o_cxsprcltype      (),
    .o_cxsprcltypechk   (),
    .o_cxslast          (),
    .o_cxslastchk       (),
    .o_cxscrdrtn        (),
    .o_cxscrdrtnchk     (),
    .o_cxsactivereq     (),
    .o_cxsactivereqchk  (),
    .i_cxscrdgnt        (i_cxscrdgnt),
    .i_cxscrdgntchk     (!i_cxscrdgnt),
    .i_cxsactiveack     (i_cxsactiveack),
    .i_cxsactiveackchk  (i_cxsactiveackchk),
    .i_cxsdeacthint     (i_cxsdeacthint),
    .i_cxsdeacthintchk  (i_cxsdeacthintchk),
    .i_link_active      (i_link_active),
    .i_cont_mode        (i_cont_mode),
    .i_deact_req        (i_deact_req),
    .i_quarantine_clear (i_quarantine_clear),
    .i_str_slots        (i_str_slots),
    .i_str_count        (i_str_count),
    .i_str_group_ready  (i_str_group_ready),
    .o_str_pop          (str_pop),
    .o_state            (),
    .o_quarantined      (),
    .o_event            ()
  );

endmodule
