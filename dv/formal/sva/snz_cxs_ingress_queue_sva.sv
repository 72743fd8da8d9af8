// =============================================================================
// snz_cxs_ingress_queue_sva.sv
// Slot queue fill checks, bound into snz_cxs_ingress_queue
// =============================================================================

module snz_cxs_ingress_queue_sva
  import snz_pkg::*;
#(
  parameter int unsigned QUEUE_SLOTS = 112,
  parameter int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1),
  parameter int unsigned PUSH_W      = 3
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_flush,
  input logic [PUSH_W-1:0]   i_push_count,
  input logic [TAKE_W-1:0]   i_take,
  input logic [COUNT_W-1:0]  o_count
);

  // ---------------------------------------------------------------------------
  // Slots held, from pushes and takes
  // ---------------------------------------------------------------------------
  localparam int unsigned HELD_W = COUNT_W + 2;

  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] held_nxt;

  assign held_nxt = held_r + HELD_W'(i_push_count) - HELD_W'(i_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (i_rst_n && !i_flush) begin
      assert (HELD_W'(i_take) <= held_r);
      assert (held_nxt <= HELD_W'(QUEUE_SLOTS));
      assert (HELD_W'(o_count) == held_r);
    end
  end
`else
  snz_fv_queue_take_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    HELD_W'(i_take) <= held_r);

  snz_fv_queue_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    held_nxt <= HELD_W'(QUEUE_SLOTS));

  snz_fv_queue_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    HELD_W'(o_count) == held_r);
`endif

endmodule

bind snz_cxs_ingress_queue snz_cxs_ingress_queue_sva #(
  .QUEUE_SLOTS (QUEUE_SLOTS),
  .COUNT_W     (COUNT_W),
  .PUSH_W      (PUSH_W)
) u_snz_cxs_ingress_queue_sva (.*);
