// =============================================================================
// snz_ram_2p.sv
// Two-port RAM wrapper, one write and one read
// =============================================================================

module snz_ram_2p #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,

  // Write port
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,

  // Read port
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
`ifdef SYNTHESIS
  localparam int unsigned MACRO_BITS_MIN = 4097;
`else
  localparam int unsigned MACRO_BITS_MIN = 0;
`endif

  localparam bit USE_MACRO = (MACRO_BITS_MIN != 0) && (DEPTH * WIDTH >= MACRO_BITS_MIN);

  if (USE_MACRO) begin : g_macro
    // Register files of 64 bits: 64 words up to 64 rows, 128 words deeper
    // verilog_format: off (Verible does not align localparam values)
    localparam int unsigned MACRO_D  = (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_W  = 64;
    localparam int unsigned MACRO_A  = $clog2(MACRO_D);
    localparam int unsigned COLS     = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned TILES    = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned TILE_W   = (TILES > 1) ? $clog2(TILES) : 1;
    localparam int unsigned PAD_W    = COLS * MACRO_W;
    localparam int unsigned FULL_A_W = MACRO_A + TILE_W;
    // verilog_format: on

    logic [FULL_A_W-1:0]                  waddr_full;
    logic [FULL_A_W-1:0]                  raddr_full;
    logic [TILE_W-1:0]                    wtile_sel;
    logic [TILE_W-1:0]                    rtile_sel;
    logic [TILE_W-1:0]                    rtile_r;
    logic [PAD_W-1:0]                     wdata_pad;
    logic [TILES-1:0][PAD_W-1:0]          rdata_tile;

    assign waddr_full = FULL_A_W'(i_waddr);
    assign raddr_full = FULL_A_W'(i_raddr);
    assign wtile_sel  = (TILES > 1) ? waddr_full[FULL_A_W-1:MACRO_A] : '0;
    assign rtile_sel  = (TILES > 1) ? raddr_full[FULL_A_W-1:MACRO_A] : '0;
    assign wdata_pad  = PAD_W'(i_wdata);

    // Tile of the last read, for the output select
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rtile_r <= rtile_sel;
      end
    end

    // The read data is taken to hold while ren_in is low, which the macro's
    // Liberty file does not state. Mask bits at 1 are written.
    for (genvar t = 0; t < TILES; t++) begin : g_tile
      logic tile_we;
      logic tile_re;

      assign tile_we = i_we && (wtile_sel == TILE_W'(t));
      assign tile_re = i_re && (rtile_sel == TILE_W'(t));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_D == 64) begin : g_64x64
          fakeregfile_64x64 u_ram (
            .wclk      (i_clk),
            .wen_in    (tile_we),
            .waddr_in  (waddr_full[MACRO_A-1:0]),
            .wdata_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in  ({MACRO_W{1'b1}}),
            .rclk      (i_clk),
            .ren_in    (tile_re),
            .raddr_in  (raddr_full[MACRO_A-1:0]),
            .rdata_out (rdata_tile[t][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_ram (
            .wclk      (i_clk),
            .wen_in    (tile_we),
            .waddr_in  (waddr_full[MACRO_A-1:0]),
            .wdata_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in  ({MACRO_W{1'b1}}),
            .rclk      (i_clk),
            .ren_in    (tile_re),
            .raddr_in  (raddr_full[MACRO_A-1:0]),
            .rdata_out (rdata_tile[t][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    assign o_rdata = rdata_tile[(TILES > 1) ? rtile_r : '0][WIDTH-1:0];
  end else begin : g_array
    // A read of the entry written in the same clock returns unknown data
    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        if (i_we && (i_waddr == i_raddr)) begin
          rdata_r <= 'x;
        end else begin
          rdata_r <= mem[i_raddr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_ram_2p_collision_a :
  assert property (@(posedge i_clk) !(i_we && i_re && (i_waddr == i_raddr)))
  else $error("snz_ram_2p: read and write of entry %0d in one clock", i_raddr);

  snz_ram_2p_waddr_range_a :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH))
  else $error("snz_ram_2p: write address %0d beyond depth %0d", i_waddr, DEPTH);

  snz_ram_2p_raddr_range_a :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH))
  else $error("snz_ram_2p: read address %0d beyond depth %0d", i_raddr, DEPTH);
  // verilog_format: on
`endif

endmodule
