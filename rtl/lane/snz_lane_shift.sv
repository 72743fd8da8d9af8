// =============================================================================
// snz_lane_shift.sv
// Shift-repair selects from a failing-lane map
// =============================================================================

module snz_lane_shift #(
  parameter int unsigned DATA_LANES  = 64,
  parameter int unsigned SPARE_LANES = 4,
  parameter int unsigned PHYS_LANES  = DATA_LANES + SPARE_LANES
) (
  input  logic [PHYS_LANES-1:0]                 i_fail_map,
  output logic [PHYS_LANES-1:0][SPARE_LANES:0]  o_phys_sel
);

  // ---------------------------------------------------------------------------
  // Failing lanes below each lane
  // ---------------------------------------------------------------------------
  // A parallel prefix of saturating counts keeps the depth at log2 of the lane
  // count. The count saturates one above the spares, which marks every lane
  // from there on as unusable.
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned          COUNT_W   = $clog2(SPARE_LANES + 2);
  localparam int unsigned          LEVELS    = $clog2(PHYS_LANES);
  localparam logic [COUNT_W-1:0]   COUNT_MAX = COUNT_W'(SPARE_LANES + 1);
  // verilog_format: on

  function automatic logic [COUNT_W-1:0] sat_add(logic [COUNT_W-1:0] a, logic [COUNT_W-1:0] b);
    logic [COUNT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > {1'b0, COUNT_MAX}) ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  logic [COUNT_W-1:0] below[PHYS_LANES];

  for (genvar lvl = 0; lvl <= LEVELS; lvl++) begin : g_level
    localparam int unsigned STEP = (1 << lvl) >> 1;
    logic [COUNT_W-1:0] count[PHYS_LANES];
    for (genvar p = 0; p < PHYS_LANES; p++) begin : g_lane
      if (lvl == 0) begin : g_seed
        if (p == 0) begin : g_first
          assign count[p] = '0;
        end else begin : g_rest
          assign count[p] = COUNT_W'(i_fail_map[p-1]);
        end
      end else if (p >= STEP) begin : g_add
        assign count[p] = sat_add(g_level[lvl-1].count[p], g_level[lvl-1].count[p-STEP]);
      end else begin : g_pass
        assign count[p] = g_level[lvl-1].count[p];
      end
    end
  end

  assign below = g_level[LEVELS].count;

  // ---------------------------------------------------------------------------
  // One-hot shift per physical lane
  // ---------------------------------------------------------------------------
  // Bit s set: physical lane p carries logical lane p - s.
  for (genvar p = 0; p < PHYS_LANES; p++) begin : g_sel
    for (genvar s = 0; s <= SPARE_LANES; s++) begin : g_shift
      if (p >= s && p - s < DATA_LANES) begin : g_legal
        assign o_phys_sel[p][s] = !i_fail_map[p] && (below[p] == COUNT_W'(s));
      end else begin : g_never
        assign o_phys_sel[p][s] = 1'b0;
      end
    end
  end

endmodule
