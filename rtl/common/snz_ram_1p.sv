// =============================================================================
// snz_ram_1p.sv
// One-port RAM wrapper without write mask
// =============================================================================

module snz_ram_1p #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 256,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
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
    // Macro choice: 64x256 up to 64 rows, 256x256 deeper, 128x64 for narrow words
    // verilog_format: off (Verible does not align localparam values)
    localparam bit          NARROW   = (WIDTH <= 64);
    localparam int unsigned MACRO_D  = NARROW ? 128 : ((DEPTH <= 64) ? 64 : 256);
    localparam int unsigned MACRO_W  = NARROW ? 64 : 256;
    localparam int unsigned MACRO_A  = $clog2(MACRO_D);
    localparam int unsigned COLS     = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned TILES    = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned TILE_W   = (TILES > 1) ? $clog2(TILES) : 1;
    localparam int unsigned PAD_W    = COLS * MACRO_W;
    localparam int unsigned FULL_A_W = MACRO_A + TILE_W;
    // verilog_format: on

    logic [FULL_A_W-1:0]                  addr_full;
    logic [TILE_W-1:0]                    tile_sel;
    logic [TILE_W-1:0]                    tile_rd_r;
    logic [MACRO_A-1:0]                   macro_addr;
    logic [PAD_W-1:0]                     wdata_pad;
    logic [TILES-1:0][PAD_W-1:0]          rdata_tile;

    assign addr_full  = FULL_A_W'(i_addr);
    assign macro_addr = addr_full[MACRO_A-1:0];
    assign tile_sel   = (TILES > 1) ? addr_full[FULL_A_W-1:MACRO_A] : '0;
    assign wdata_pad  = PAD_W'(i_wdata);

    // Tile of the last read, for the output select
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        tile_rd_r <= tile_sel;
      end
    end

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      logic tile_ce;

      assign tile_ce = i_ce && (tile_sel == TILE_W'(t));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (NARROW) begin : g_128x64
          fakeram7_128x64 u_ram (
            .clk     (i_clk),
            .ce_in   (tile_ce),
            .we_in   (i_we),
            .addr_in (macro_addr),
            .wd_in   (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out  (rdata_tile[t][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_D == 64) begin : g_64x256
          fakeram7_64x256 u_ram (
            .clk     (i_clk),
            .ce_in   (tile_ce),
            .we_in   (i_we),
            .addr_in (macro_addr),
            .wd_in   (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out  (rdata_tile[t][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_ram (
            .clk     (i_clk),
            .ce_in   (tile_ce),
            .we_in   (i_we),
            .addr_in (macro_addr),
            .wd_in   (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out  (rdata_tile[t][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    assign o_rdata = rdata_tile[(TILES > 1) ? tile_rd_r : '0][WIDTH-1:0];
  end else begin : g_array
    // Read data holds until the next read
    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  snz_ram_addr_range :
  assert property (@(posedge i_clk) i_ce |-> (32'(i_addr) < DEPTH))
  else $error("snz_ram_1p: address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule
