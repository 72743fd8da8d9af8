// =============================================================================
// snz_unpacker.sv
// Per-stream slot buffers feeding the egress ports
// =============================================================================

module snz_unpacker
  import snz_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned POOL_SLOTS = 1024,
  parameter int unsigned CXS_SLOTS  = 4,
  parameter int unsigned POP_W      = $clog2(CXS_SLOTS + 1)
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,

  // Link state
  input  logic                                          i_link_up,

  // Accepted data flits
  input  logic                                          i_acc_valid,
  input  payload_t                                      i_acc,

  // Stream heads towards the egress ports
  output slot_t [NUM_PORTS-1:0][CXS_SLOTS-1:0]          o_str_slots,
  output logic [NUM_PORTS-1:0][POP_W-1:0]               o_str_count,
  output logic [NUM_PORTS-1:0]                          o_str_group_ready,
  input  logic [NUM_PORTS-1:0][POP_W-1:0]               i_str_pop,

  // Cumulative freed slots for the transmit header
  output logic [MAX_STREAMS-1:0][FREED_W-1:0]           o_freed,

  // Status
  output logic                                          o_fatal
);

  // ---------------------------------------------------------------------------
  // Build constants
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned ROW_SLOTS  = 4 * CXS_SLOTS;
  localparam int unsigned TAIL_SLOTS = 64;
  localparam int unsigned INDEX_W    = $clog2(PAYLOAD_SLOTS);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Slot map decode
  // ---------------------------------------------------------------------------
  logic [PAYLOAD_SLOTS-1:0]                       slot_used;
  logic                                           bad_count;
  logic                                           bad_stream;
  logic [NUM_PORTS-1:0][PAYLOAD_SLOTS-1:0]        run_mask;
  logic [NUM_PORTS-1:0][PAYLOAD_SLOTS-1:0]        run_lowest;
  logic [NUM_PORTS-1:0]                           run_broken;
  logic [NUM_PORTS-1:0][INDEX_W-1:0]              run_first;
  logic [NUM_PORTS-1:0][SLOT_CNT_W-1:0]           run_count;
  logic [NUM_PORTS-1:0][SLOT_CNT_W-1:0]           run_group_ends;
  logic                                           flit_bad;
  logic                                           flit_take;
  slot_t [PAYLOAD_SLOTS-1:0]                      acc_slots;

  assign bad_count = (i_acc.slot_count > SLOT_CNT_W'(PAYLOAD_SLOTS));

  always_comb begin
    bad_stream = 1'b0;
    for (int i = 0; i < PAYLOAD_SLOTS; i++) begin
      slot_used[i]       = (i < int'(i_acc.slot_count));
      acc_slots[i].tag  = i_acc.slot_map[i].tag;
      acc_slots[i].data = i_acc.slots[i];
      if (slot_used[i] && (int'(i_acc.slot_map[i].stream) >= NUM_PORTS)) begin
        bad_stream = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_decode
    always_comb begin
      for (int i = 0; i < PAYLOAD_SLOTS; i++) begin
        run_mask[s][i] = slot_used[i] && (int'(i_acc.slot_map[i].stream) == s);
      end

      // A run is one block of ones: adding its lowest one clears every bit
      run_lowest[s] = run_mask[s] & (~run_mask[s] + 1'b1);
      run_broken[s] = ((run_mask[s] + run_lowest[s]) & run_mask[s]) != '0;

      run_first[s]      = '0;
      run_count[s]      = '0;
      run_group_ends[s] = '0;
      for (int i = PAYLOAD_SLOTS - 1; i >= 0; i--) begin
        if (run_mask[s][i]) begin
          run_first[s] = INDEX_W'(i);
        end
      end
      for (int i = 0; i < PAYLOAD_SLOTS; i++) begin
        run_count[s]      = run_count[s] + SLOT_CNT_W'(run_mask[s][i]);
        run_group_ends[s] = run_group_ends[s]
                            + SLOT_CNT_W'(run_mask[s][i] && i_acc.slot_map[i].tag.group_end);
      end
    end
  end

  assign flit_bad  = i_acc_valid && (bad_count || bad_stream || (|run_broken));
  assign flit_take = i_acc_valid && i_link_up && !flit_bad;

  // ---------------------------------------------------------------------------
  // Stream buffers
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] overflow;

  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_stream
    snz_unpacker_stream #(
      .POOL_SLOTS (POOL_SLOTS),
      .CXS_SLOTS  (CXS_SLOTS),
      .ROW_SLOTS  (ROW_SLOTS),
      .TAIL_SLOTS (TAIL_SLOTS),
      .POP_W      (POP_W),
      .INDEX_W    (INDEX_W)
    ) u_stream (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (!i_link_up),
      .i_run_valid      (flit_take),
      .i_run_first      (run_first[s]),
      .i_run_count      (run_count[s]),
      .i_run_group_ends (run_group_ends[s]),
      .i_flit_slots     (acc_slots),
      .o_slots          (o_str_slots[s]),
      .o_count          (o_str_count[s]),
      .o_group_ready    (o_str_group_ready[s]),
      .i_pop            (i_str_pop[s]),
      .o_freed          (o_freed[s]),
      .o_overflow       (overflow[s])
    );
  end

  for (genvar s = NUM_PORTS; s < MAX_STREAMS; s++) begin : g_absent
    assign o_freed[s] = '0;
  end

  // ---------------------------------------------------------------------------
  // Fatal link error, held until the flush
  // ---------------------------------------------------------------------------
  logic fatal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      fatal_r <= 1'b0;
    end else if (flit_bad || (|overflow)) begin
      fatal_r <= 1'b1;
    end
  end

  assign o_fatal = fatal_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [SLOT_CNT_W+1:0] run_total;

  always_comb begin
    run_total = '0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      run_total = run_total + (SLOT_CNT_W + 2)'(run_count[s]);
    end
  end

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_runs_cover_flit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flit_take |-> (run_total == (SLOT_CNT_W + 2)'(i_acc.slot_count)));

  snz_fatal_cause : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $rose(o_fatal) |-> $past(flit_bad || (|overflow)));
  // verilog_format: on
`endif

endmodule
