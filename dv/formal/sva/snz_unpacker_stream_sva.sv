// =============================================================================
// snz_unpacker_stream_sva.sv
// Stream buffer order and tail checks, bound into snz_unpacker_stream
// =============================================================================

module snz_unpacker_stream_sva
  import snz_pkg::*;
#(
  parameter int unsigned POOL_SLOTS = 1024,
  parameter int unsigned CXS_SLOTS  = 4,
  parameter int unsigned ROW_SLOTS  = 4 * CXS_SLOTS,
  parameter int unsigned TAIL_SLOTS = 64,
  parameter int unsigned POP_W      = $clog2(CXS_SLOTS + 1),
  parameter int unsigned INDEX_W    = $clog2(PAYLOAD_SLOTS),
`ifdef FORMAL
  parameter int unsigned TRACK_W    = 1,
`else
  parameter int unsigned TRACK_W    = $bits(slot_t),
`endif
  parameter int unsigned ROW_W      = $clog2(ROW_SLOTS),
  parameter int unsigned PTR_W      = $clog2(POOL_SLOTS) + 2,
  parameter int unsigned RPTR_W     = PTR_W - ROW_W
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_flush,
  input logic                        i_run_valid,
  input logic [INDEX_W-1:0]          i_run_first,
  input logic [SLOT_CNT_W-1:0]       i_run_count,
  input slot_t [PAYLOAD_SLOTS-1:0]   i_flit_slots,
  input slot_t [CXS_SLOTS-1:0]       o_slots,
  input logic [POP_W-1:0]            o_count,
  input logic [POP_W-1:0]            i_pop,
  input logic                        o_overflow,
  input logic [PTR_W-1:0]            wr_r,
  input logic [1:0][RPTR_W-1:0]      bank_next_r
);

  // ---------------------------------------------------------------------------
  // Slot order by a tracked slot
  // ---------------------------------------------------------------------------
  // Slots are numbered in arrival order. The slot numbered key_r is recorded
  // on arrival and must show at the head exactly when its number is next. In
  // a proof the key is an arbitrary constant, in simulation the next arrival
  // is tracked each time the last one has left.
  localparam int unsigned IDX_W     = PTR_W;
  localparam int unsigned TAIL_ROWS = TAIL_SLOTS / ROW_SLOTS;

  typedef logic [IDX_W-1:0] idx_t;

  logic                        clear;
  logic                        run_take;
  idx_t                        in_idx_r;
  idx_t                        out_idx_r;
  idx_t                        key_r;
  idx_t                        key_in;
  idx_t                        key_out;
  logic [INDEX_W:0]            key_pos;
  logic                        capture;
  logic                        seen_r;
  logic [TRACK_W-1:0]          value_r;
  logic                        key_popped;
  logic [CXS_SLOTS-1:0]        key_here;
  logic [CXS_SLOTS-1:0]        key_match;

  assign clear      = !i_rst_n || i_flush;
  assign run_take   = i_run_valid && !o_overflow && (i_run_count != '0);
  assign key_in     = key_r - in_idx_r;
  assign key_out    = key_r - out_idx_r;
  assign capture    = run_take && (key_in < idx_t'(i_run_count));
  assign key_pos    = (INDEX_W + 1)'(i_run_first) + (INDEX_W + 1)'(key_in);
  assign key_popped = key_out < idx_t'(i_pop);

  always_comb begin
    for (int j = 0; j < CXS_SLOTS; j++) begin
      key_here[j]  = (POP_W'(j) < o_count) && (key_out == idx_t'(j));
      key_match[j] = seen_r && (o_slots[j][TRACK_W-1:0] == value_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      in_idx_r  <= '0;
      out_idx_r <= '0;
    end else begin
      in_idx_r  <= in_idx_r + (run_take ? idx_t'(i_run_count) : '0);
      out_idx_r <= out_idx_r + idx_t'(i_pop);
    end
  end

  // In simulation the record is dropped once its slot has left
  always_ff @(posedge i_clk) begin
    if (clear) begin
      seen_r <= 1'b0;
    end else if (capture) begin
      seen_r  <= 1'b1;
      value_r <= i_flit_slots[key_pos][TRACK_W-1:0];
`ifndef FORMAL
    end else if (key_popped) begin
      seen_r <= 1'b0;
`endif
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    key_r <= key_r;
  end
`else
  always_ff @(posedge i_clk) begin
    if (clear) begin
      key_r <= '0;
    end else if (key_popped) begin
      key_r <= in_idx_r + (run_take ? idx_t'(i_run_count) : '0);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Tail rows not yet written to a bank
  // ---------------------------------------------------------------------------
  // The count is negative when the next bank rows lie ahead of the writes.
  typedef logic [RPTR_W-1:0] row_t;

  row_t                        tail_oldest;
  row_t                        tail_end;
  row_t                        tail_rows;
  logic                        tail_fits;

  assign tail_oldest = $signed(bank_next_r[0] - bank_next_r[1]) < 0 ? bank_next_r[0]
                                                                     : bank_next_r[1];
  assign tail_end    = wr_r[PTR_W-1:ROW_W] + row_t'(wr_r[ROW_W-1:0] != '0);
  assign tail_rows   = tail_end - tail_oldest;
  assign tail_fits   = 32'(signed'(tail_rows)) <= 32'(signed'(TAIL_ROWS));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    // The tail proof runs with free RAM contents, so it leaves out the order
    if (!clear) begin
`ifndef SNZ_FV_TAIL_ONLY
      for (int j = 0; j < CXS_SLOTS; j++) begin
        assert (!key_here[j] || key_match[j]);
      end
`endif
      assert (idx_t'(o_count) <= idx_t'(in_idx_r - out_idx_r));
      assert (idx_t'(in_idx_r - out_idx_r) <= idx_t'(POOL_SLOTS));
      assert (tail_fits);
    end
  end
`else
  for (genvar j = 0; j < CXS_SLOTS; j++) begin : g_head
    snz_fv_unpacker_order_a :
    assert property (@(posedge i_clk) disable iff (clear) key_here[j] |-> key_match[j]);
  end

  snz_fv_unpacker_no_extra_a :
  assert property (@(posedge i_clk) disable iff (clear)
    idx_t'(o_count) <= idx_t'(in_idx_r - out_idx_r));

  snz_fv_unpacker_pool_a :
  assert property (@(posedge i_clk) disable iff (clear)
    idx_t'(in_idx_r - out_idx_r) <= idx_t'(POOL_SLOTS));

  snz_fv_unpacker_tail_a :
  assert property (@(posedge i_clk) disable iff (clear)
    tail_fits);
`endif

endmodule

bind snz_unpacker_stream snz_unpacker_stream_sva #(
  .POOL_SLOTS (POOL_SLOTS),
  .CXS_SLOTS  (CXS_SLOTS),
  .ROW_SLOTS  (ROW_SLOTS),
  .TAIL_SLOTS (TAIL_SLOTS),
  .POP_W      (POP_W),
  .INDEX_W    (INDEX_W)
) u_snz_unpacker_stream_sva (.*);
