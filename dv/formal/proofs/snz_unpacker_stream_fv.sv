// =============================================================================
// snz_unpacker_stream_fv.sv
// Stream buffer proof harness
// =============================================================================

module snz_unpacker_stream_fv
  import snz_pkg::*;
#(
  parameter int unsigned POOL_SLOTS = 32,
  parameter int unsigned CXS_SLOTS  = 2,
  parameter int unsigned POP_W      = $clog2(CXS_SLOTS + 1),
  parameter int unsigned INDEX_W    = $clog2(PAYLOAD_SLOTS)
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_flush,
  input logic                        i_run_valid,
  input logic [INDEX_W-1:0]          i_run_first,
  input logic [SLOT_CNT_W-1:0]       i_run_count,
  input logic [SLOT_CNT_W-1:0]       i_run_group_ends,
  input slot_t [PAYLOAD_SLOTS-1:0]   i_flit_slots,
  input logic [POP_W-1:0]            i_pop
);

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Reset in the first clock. A run lies inside the 14 payload slots, and the
  // egress pops no more than the head shows. Runs beyond the pool are free
  // and must be refused.
  logic             init_r = 1'b1;
  logic [POP_W-1:0] count;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume ((32'(i_run_first) + 32'(i_run_count)) <= PAYLOAD_SLOTS);
    assume (i_run_group_ends <= i_run_count);
    assume (i_pop <= count);
  end

  // ---------------------------------------------------------------------------
  // Stream buffer under test
  // ---------------------------------------------------------------------------
  snz_unpacker_stream #(
    .POOL_SLOTS (POOL_SLOTS),
    .CXS_SLOTS  (CXS_SLOTS)
  ) u_stream (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (i_flush),
    .i_run_valid      (i_run_valid),
    .i_run_first      (i_run_first),
    .i_run_count      (i_run_count),
    .i_run_group_ends (i_run_group_ends),
    .i_flit_slots     (i_flit_slots),
    .o_slots          (),
    .o_count          (count),
    .o_group_ready    (),
    .i_pop            (i_pop),
    .o_freed          (),
    .o_overflow       ()
  );

endmodule
