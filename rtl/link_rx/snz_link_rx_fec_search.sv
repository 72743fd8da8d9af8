// =============================================================================
// snz_link_rx_fec_search.sv
// Pipelined search of the held set for the NAK timer run
// =============================================================================

module snz_link_rx_fec_search
  import snz_fec_pkg::*;
#(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Start of a search and its cancel
  input  logic                        i_start,
  input  logic                        i_cancel,

  // Window state in the clock of the start
  input  logic [DEPTH-1:0]            i_held,
  input  logic [FEC_SEQ_W-1:0]        i_first,
  input  logic [FEC_SEQ_W-1:0]        i_span,

  // Run ready to queue
  output logic                        o_valid,
  output nak_run_t                    o_run
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned GROUP_W   = 16;
  localparam int unsigned GROUPS    = DEPTH / GROUP_W;
  localparam int unsigned BIT_W     = $clog2(GROUP_W);
  localparam int unsigned GROUP_SEL = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  // verilog_format: on

  typedef logic [GROUPS-1:0][GROUP_W-1:0] groups_t;

  // Lowest set bit of a group, zero when none is set
  function automatic logic [BIT_W-1:0] lowest_bit(logic [GROUP_W-1:0] bits);
    logic [BIT_W-1:0] index;
    index = '0;
    for (int i = GROUP_W - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = BIT_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [GROUP_SEL-1:0] lowest_group(logic [GROUPS-1:0] groups);
    logic [GROUP_SEL-1:0] index;
    index = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (groups[i]) begin
        index = GROUP_SEL'(i);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // Group stage
  logic [BIT_W-1:0]                   first_bit;
  logic [GROUP_SEL-1:0]               first_group;
  logic [GROUP_W-1:0]                 from_first;
  groups_t                            held_groups;
  groups_t                            upper_groups;
  logic [GROUPS-1:0]                  upper_any_nxt;
  logic [GROUPS-1:0]                  held_any_nxt;
  logic [GROUPS-1:0][BIT_W-1:0]       upper_bit_nxt;
  logic [GROUPS-1:0][BIT_W-1:0]       held_bit_nxt;
  logic                               group_valid_r;
  logic [GROUPS-1:0]                  upper_any_r;
  logic [GROUPS-1:0]                  held_any_r;
  logic [GROUPS-1:0][BIT_W-1:0]       upper_bit_r;
  logic [GROUPS-1:0][BIT_W-1:0]       held_bit_r;
  logic [FEC_SEQ_W-1:0]               group_first_r;
  logic [FEC_SEQ_W-1:0]               group_span_r;

  // Select stage
  logic [GROUP_SEL-1:0]               upper_group;
  logic [GROUP_SEL-1:0]               held_group;
  logic [ADDR_W-1:0]                  found_nxt;
  logic                               select_valid_r;
  logic                               select_any_r;
  logic [ADDR_W-1:0]                  select_found_r;
  logic [FEC_SEQ_W-1:0]               select_first_r;
  logic [FEC_SEQ_W-1:0]               select_span_r;

  // Count stage
  logic [ADDR_W-1:0]                  distance;
  logic                               run_valid_r;
  nak_run_t                           run_r;

  // ---------------------------------------------------------------------------
  // Group stage
  // ---------------------------------------------------------------------------
  // The upper half of the search starts at the entry of the first number and
  // wraps to the whole set when it finds nothing.
  assign first_bit   = i_first[BIT_W-1:0];
  assign first_group = (GROUPS > 1) ? GROUP_SEL'(i_first[ADDR_W-1:BIT_W]) : '0;
  assign held_groups = i_held;

  always_comb begin
    for (int i = 0; i < GROUP_W; i++) begin
      from_first[i] = BIT_W'(i) >= first_bit;
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (GROUP_SEL'(g) > first_group) begin
        upper_groups[g] = held_groups[g];
      end else if (GROUP_SEL'(g) == first_group) begin
        upper_groups[g] = held_groups[g] & from_first;
      end else begin
        upper_groups[g] = '0;
      end
      upper_any_nxt[g] = |upper_groups[g];
      held_any_nxt[g]  = |held_groups[g];
      upper_bit_nxt[g] = lowest_bit(upper_groups[g]);
      held_bit_nxt[g]  = lowest_bit(held_groups[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
    end else begin
      group_valid_r <= i_start && !i_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      upper_any_r   <= upper_any_nxt;
      held_any_r    <= held_any_nxt;
      upper_bit_r   <= upper_bit_nxt;
      held_bit_r    <= held_bit_nxt;
      group_first_r <= i_first;
      group_span_r  <= i_span;
    end
  end

  // ---------------------------------------------------------------------------
  // Select stage
  // ---------------------------------------------------------------------------
  assign upper_group = lowest_group(upper_any_r);
  assign held_group  = lowest_group(held_any_r);

  always_comb begin
    if (|upper_any_r) begin
      found_nxt = ADDR_W'({upper_group, upper_bit_r[upper_group]});
    end else begin
      found_nxt = ADDR_W'({held_group, held_bit_r[held_group]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= group_valid_r && !i_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_valid_r) begin
      select_any_r   <= |held_any_r;
      select_found_r <= found_nxt;
      select_first_r <= group_first_r;
      select_span_r  <= group_span_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Count stage
  // ---------------------------------------------------------------------------
  // The run stops before the first held number, or at the highest number shown
  assign distance = select_found_r - select_first_r[ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
    end else begin
      run_valid_r <= select_valid_r && !i_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_valid_r) begin
      run_r.first <= select_first_r;
      run_r.count <= select_any_r ? FEC_SEQ_W'(distance) : select_span_r;
    end
  end

  assign o_valid = run_valid_r && !i_cancel;
  assign o_run   = run_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Clocks out of reset, for checks that look back
  logic [2:0] out_of_reset;

  snz_out_of_reset #(
    .DEPTH(3)
  ) u_out_of_reset (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_out_of_reset (out_of_reset)
  );

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_link_rx_fec_search_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !i_held[i_first[ADDR_W-1:0]] && (i_span != '0)
             && (32'(i_span) <= DEPTH));

  snz_link_rx_fec_search_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_run.count != '0) && (32'(o_run.count) <= DEPTH));

  snz_link_rx_fec_search_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[2] && o_valid |-> $past(i_start, 3));

  snz_link_rx_fec_search_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_valid) && (!o_valid || !$isunknown(o_run)));
  // verilog_format: on
`endif

endmodule
