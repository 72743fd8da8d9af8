// =============================================================================
// snz_unpacker_stream.sv
// Slot buffer of one receive stream
// =============================================================================

module snz_unpacker_stream
  import snz_pkg::*;
#(
  parameter int unsigned POOL_SLOTS = 1024,
  parameter int unsigned CXS_SLOTS  = 4,
  parameter int unsigned ROW_SLOTS  = 4 * CXS_SLOTS,
  parameter int unsigned TAIL_SLOTS = 64,
  parameter int unsigned POP_W      = $clog2(CXS_SLOTS + 1),
  parameter int unsigned INDEX_W    = $clog2(PAYLOAD_SLOTS)
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_flush,

  // Run of this stream in the accepted flit
  input  logic                             i_run_valid,
  input  logic [INDEX_W-1:0]               i_run_first,
  input  logic [SLOT_CNT_W-1:0]            i_run_count,
  input  logic [SLOT_CNT_W-1:0]            i_run_group_ends,
  input  slot_t [PAYLOAD_SLOTS-1:0]        i_flit_slots,

  // Head towards the egress port
  output slot_t [CXS_SLOTS-1:0]            o_slots,
  output logic [POP_W-1:0]                 o_count,
  output logic                             o_group_ready,
  input  logic [POP_W-1:0]                 i_pop,

  // Status
  output logic [FREED_W-1:0]               o_freed,
  output logic                             o_overflow
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned ROW_W       = $clog2(ROW_SLOTS);
  localparam int unsigned POOL_ROWS   = POOL_SLOTS / ROW_SLOTS;
  localparam int unsigned BANK_DEPTH  = POOL_ROWS / 2;
  localparam int unsigned BANK_A_W    = $clog2(BANK_DEPTH);
  localparam int unsigned TAIL_ROWS   = TAIL_SLOTS / ROW_SLOTS;
  localparam int unsigned TAIL_W      = $clog2(TAIL_ROWS);
  localparam int unsigned HEAD_SLOTS  = 2 * ROW_SLOTS;
  localparam int unsigned HEAD_W      = $clog2(HEAD_SLOTS);
  localparam int unsigned PTR_W       = $clog2(POOL_SLOTS) + 2;
  localparam int unsigned RPTR_W      = PTR_W - ROW_W;
  localparam int unsigned SPAN_SLOTS  = ROW_SLOTS - 1 + PAYLOAD_SLOTS;
  localparam int unsigned ROT_W       = $clog2(SPAN_SLOTS);
  localparam int unsigned ROT_SLOTS   = 1 << ROT_W;
  localparam int unsigned WIN_ROWS    = (SPAN_SLOTS + ROW_SLOTS - 1) / ROW_SLOTS;
  localparam int unsigned WIN_SLOTS   = WIN_ROWS * ROW_SLOTS;
  localparam int unsigned SLOT_BITS   = $bits(slot_t);
  localparam int unsigned ROW_BITS    = ROW_SLOTS * SLOT_BITS;

  // Proven tail bound in rows, see the unpacker section of the design document
  localparam int unsigned BANK_BACKLOG = (ROW_SLOTS > PAYLOAD_SLOTS) ? 1 : 3;
  localparam int unsigned TAIL_BOUND   = 2 * BANK_BACKLOG + 1;

  typedef logic [PTR_W-1:0]  ptr_t;
  typedef logic [RPTR_W-1:0] row_ptr_t;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Stage 1 window
  slot_t [WIN_SLOTS-1:0]       win_slot_r;
  logic [WIN_SLOTS-1:0]        win_valid_r;
  row_ptr_t                    win_row_r;
  logic [SLOT_CNT_W-1:0]       win_group_ends_r;

  // Pointers
  ptr_t                        in_wr_r;
  ptr_t                        wr_r;
  ptr_t                        rd_r;
  row_ptr_t                    head_end_r;
  row_ptr_t [1:0]              bank_next_r;
  logic [1:0]                  read_pending_r;
  ptr_t                        group_ends_r;

  // Flop tail and head
  slot_t [TAIL_SLOTS-1:0]      tail_slot_r;
  slot_t [HEAD_SLOTS-1:0]      head_slot_r;
  logic [HEAD_SLOTS-1:0]       head_valid_r;

  // ---------------------------------------------------------------------------
  // Stage 1: admission and rotation into row alignment
  // ---------------------------------------------------------------------------
  ptr_t                        fill;
  logic                        run_take;
  logic [ROW_W-1:0]            offset;
  logic [ROT_W-1:0]            shift;
  slot_t [ROT_SLOTS-1:0]       rot_stage [ROT_W+1];
  logic [WIN_SLOTS-1:0]        win_valid_nxt;

  assign fill       = in_wr_r - rd_r;
  assign o_overflow = i_run_valid && ((32'(fill) + 32'(i_run_count)) > POOL_SLOTS);
  assign run_take   = i_run_valid && !o_overflow && (i_run_count != '0);
  assign offset     = in_wr_r[ROW_W-1:0];
  assign shift      = ROT_W'(offset) - ROT_W'(i_run_first);

  // Rotate the flit so that the run starts at the fill offset
  always_comb begin
    for (int j = 0; j < ROT_SLOTS; j++) begin
      rot_stage[0][j] = (j < PAYLOAD_SLOTS) ? i_flit_slots[j] : '0;
    end
    for (int k = 0; k < ROT_W; k++) begin
      for (int j = 0; j < ROT_SLOTS; j++) begin
        rot_stage[k+1][j] = shift[k] ? rot_stage[k][(j - (1 << k)) & (ROT_SLOTS - 1)]
                                     : rot_stage[k][j];
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WIN_SLOTS; w++) begin
      win_valid_nxt[w] = run_take && (w >= 32'(offset)) && (w < (32'(offset) + 32'(i_run_count)));
    end
  end

  always_ff @(posedge i_clk) begin
    win_slot_r <= rot_stage[ROT_W][WIN_SLOTS-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      win_valid_r      <= '0;
      win_row_r        <= '0;
      win_group_ends_r <= '0;
      in_wr_r          <= '0;
    end else begin
      win_valid_r      <= win_valid_nxt;
      win_row_r        <= in_wr_r[PTR_W-1:ROW_W];
      win_group_ends_r <= run_take ? i_run_group_ends : '0;
      in_wr_r          <= in_wr_r + (run_take ? PTR_W'(i_run_count) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Head allocation and bank schedule
  // ---------------------------------------------------------------------------
  // The next head row comes from its bank if it was written there, else it is
  // taken over from the tail. Each bank then writes its own oldest complete
  // row unless the allocation uses that bank in this clock.
  row_ptr_t                    rd_row;
  row_ptr_t                    head_rows;
  logic                        alloc;
  logic                        alloc_bank;
  logic                        alloc_read;
  logic                        alloc_bypass;
  row_ptr_t                    head_rows_nxt;
  logic [1:0]                  row_complete;
  logic [1:0]                  bank_write;
  logic [1:0]                  bank_ce;
  logic [1:0][BANK_A_W-1:0]    bank_addr;
  logic [1:0][ROW_BITS-1:0]    bank_wdata;
  logic [1:0][ROW_BITS-1:0]    bank_rdata;

  assign rd_row        = rd_r[PTR_W-1:ROW_W];
  assign head_rows     = head_end_r - rd_row;
  assign alloc         = (head_rows <= row_ptr_t'(1));
  assign alloc_bank    = head_end_r[0];
  assign alloc_read    = alloc && (bank_next_r[alloc_bank] != head_end_r);
  assign alloc_bypass  = alloc && (bank_next_r[alloc_bank] == head_end_r);
  assign head_rows_nxt = head_rows + row_ptr_t'(alloc);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ptr_t                  ahead;
    logic [TAIL_W-1:0]     tail_row;

    assign ahead           = wr_r - {bank_next_r[b], ROW_W'(0)};
    assign row_complete[b] = !ahead[PTR_W-1] && (ahead >= ptr_t'(ROW_SLOTS));
    assign bank_write[b]   = row_complete[b] && !(alloc && (alloc_bank == b));
    assign bank_ce[b]      = bank_write[b] || (alloc_read && (alloc_bank == b));
    assign bank_addr[b]    = bank_write[b] ? bank_next_r[b][BANK_A_W:1]
                                           : head_end_r[BANK_A_W:1];
    assign tail_row        = bank_next_r[b][TAIL_W-1:0];

    always_comb begin
      bank_wdata[b] = '0;
      for (int r = 0; r < TAIL_ROWS; r++) begin
        if (tail_row == TAIL_W'(r)) begin
          bank_wdata[b] = tail_slot_r[r*ROW_SLOTS+:ROW_SLOTS];
        end
      end
    end

    snz_ram_1p #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (ROW_BITS)
    ) u_bank (
      .i_clk   (i_clk),
      .i_ce    (bank_ce[b]),
      .i_we    (bank_write[b]),
      .i_addr  (bank_addr[b]),
      .i_wdata (bank_wdata[b]),
      .o_rdata (bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Tail and head writes
  // ---------------------------------------------------------------------------
  logic [WIN_ROWS-1:0]         win_to_head;
  row_ptr_t [WIN_ROWS-1:0]     win_row;
  ptr_t                        bypass_ahead;
  logic [ROW_SLOTS-1:0]        bypass_mask;
  logic [TAIL_W-1:0]           bypass_tail_row;
  slot_t [TAIL_SLOTS-1:0]      tail_slot_nxt;
  slot_t [HEAD_SLOTS-1:0]      head_slot_nxt;
  logic [HEAD_SLOTS-1:0]       head_write;
  logic [HEAD_SLOTS-1:0]       head_popped;
  logic [HEAD_SLOTS-1:0]       head_valid_nxt;

  always_comb begin
    for (int i = 0; i < WIN_ROWS; i++) begin
      win_row[i]     = win_row_r + row_ptr_t'(i);
      win_to_head[i] = (win_row[i] - rd_row) < head_rows_nxt;
    end
  end

  // Slots of the taken-over row that already sit in the tail
  assign bypass_ahead    = wr_r - {head_end_r, ROW_W'(0)};
  assign bypass_tail_row = head_end_r[TAIL_W-1:0];

  always_comb begin
    for (int p = 0; p < ROW_SLOTS; p++) begin
      bypass_mask[p] = !bypass_ahead[PTR_W-1] && (bypass_ahead > ptr_t'(p));
    end
  end

  // Row selects are decoded per tail row. An indexed write of the whole tail
  // inside the window loop maps to one full-width shifter per slot, which
  // stalls synthesis.
  always_comb begin
    tail_slot_nxt = tail_slot_r;
    for (int r = 0; r < TAIL_ROWS; r++) begin
      for (int i = 0; i < WIN_ROWS; i++) begin
        for (int p = 0; p < ROW_SLOTS; p++) begin
          if (win_valid_r[i*ROW_SLOTS+p] && !win_to_head[i]
              && (win_row[i][TAIL_W-1:0] == TAIL_W'(r))) begin
            tail_slot_nxt[r*ROW_SLOTS+p] = win_slot_r[i*ROW_SLOTS+p];
          end
        end
      end
    end
  end

  // Taken-over row
  slot_t [ROW_SLOTS-1:0] bypass_row;

  always_comb begin
    bypass_row = '0;
    for (int r = 0; r < TAIL_ROWS; r++) begin
      if (bypass_tail_row == TAIL_W'(r)) begin
        bypass_row = tail_slot_r[r*ROW_SLOTS+:ROW_SLOTS];
      end
    end
  end

  always_comb begin
    head_slot_nxt = head_slot_r;
    head_write    = '0;
    for (int h = 0; h < 2; h++) begin
      for (int p = 0; p < ROW_SLOTS; p++) begin
        if (read_pending_r[h]) begin
          head_slot_nxt[h*ROW_SLOTS+p] = bank_rdata[h][p*SLOT_BITS+:SLOT_BITS];
          head_write[h*ROW_SLOTS+p]    = 1'b1;
        end
        if (alloc_bypass && (alloc_bank == h[0]) && bypass_mask[p]) begin
          head_slot_nxt[h*ROW_SLOTS+p] = bypass_row[p];
          head_write[h*ROW_SLOTS+p]    = 1'b1;
        end
        for (int i = 0; i < WIN_ROWS; i++) begin
          if (win_valid_r[i*ROW_SLOTS+p] && win_to_head[i] && (win_row[i][0] == h[0])) begin
            head_slot_nxt[h*ROW_SLOTS+p] = win_slot_r[i*ROW_SLOTS+p];
            head_write[h*ROW_SLOTS+p]    = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < HEAD_SLOTS; q++) begin
      head_popped[q]    = (HEAD_W'(q - int'(rd_r[HEAD_W-1:0])) < HEAD_W'(i_pop));
      head_valid_nxt[q] = (head_valid_r[q] && !head_popped[q]) || head_write[q];
    end
  end

  always_ff @(posedge i_clk) begin
    tail_slot_r <= tail_slot_nxt;
    head_slot_r <= head_slot_nxt;
  end

  // ---------------------------------------------------------------------------
  // Head window towards the egress
  // ---------------------------------------------------------------------------
  // The window is loaded from the next head state at the read position after
  // this clock's pop, so it always shows the head slots from rd_r onward.
  logic [HEAD_W-1:0]           rd_slot_nxt;
  slot_t [CXS_SLOTS-1:0]       out_slot_nxt;
  logic [CXS_SLOTS-1:0]        out_valid_nxt;
  logic [CXS_SLOTS-1:0]        out_run;
  logic [POP_W-1:0]            out_count_nxt;
  slot_t [CXS_SLOTS-1:0]       out_slot_r;
  logic [POP_W-1:0]            out_count_r;
  logic [POP_W-1:0]            popped_group_ends;
  ptr_t                        group_ends_nxt;
  logic                        group_ready_r;

  assign rd_slot_nxt = rd_r[HEAD_W-1:0] + HEAD_W'(i_pop);

  always_comb begin
    for (int j = 0; j < CXS_SLOTS; j++) begin
      out_slot_nxt[j]  = head_slot_nxt[rd_slot_nxt+HEAD_W'(j)];
      out_valid_nxt[j] = head_valid_nxt[rd_slot_nxt+HEAD_W'(j)];
    end
    for (int j = 0; j < CXS_SLOTS; j++) begin
      out_run[j] = &(out_valid_nxt | ~((CXS_SLOTS)'((1 << (j + 1)) - 1)));
    end
    out_count_nxt = '0;
    for (int j = 0; j < CXS_SLOTS; j++) begin
      out_count_nxt = out_count_nxt + POP_W'(out_run[j]);
    end
  end

  always_comb begin
    popped_group_ends = '0;
    for (int j = 0; j < CXS_SLOTS; j++) begin
      if (j < int'(i_pop)) begin
        popped_group_ends = popped_group_ends + POP_W'(out_slot_r[j].tag.group_end);
      end
    end
  end

  assign group_ends_nxt = group_ends_r + ptr_t'(win_group_ends_r) - ptr_t'(popped_group_ends);

  always_ff @(posedge i_clk) begin
    out_slot_r <= out_slot_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_count_r   <= '0;
      group_ready_r <= 1'b0;
    end else begin
      out_count_r   <= out_count_nxt;
      group_ready_r <= (group_ends_nxt != '0);
    end
  end

  assign o_slots       = out_slot_r;
  assign o_count       = out_count_r;
  assign o_group_ready = group_ready_r;
  assign o_freed       = rd_r[FREED_W-1:0];

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_r           <= '0;
      rd_r           <= '0;
      head_end_r     <= '0;
      bank_next_r[0] <= row_ptr_t'(0);
      bank_next_r[1] <= row_ptr_t'(1);
      read_pending_r <= '0;
      head_valid_r   <= '0;
      group_ends_r   <= '0;
    end else begin
      wr_r           <= in_wr_r;
      rd_r           <= rd_r + ptr_t'(i_pop);
      head_end_r     <= head_end_r + row_ptr_t'(alloc);
      for (int b = 0; b < 2; b++) begin
        if (bank_write[b] || (alloc_bypass && (alloc_bank == b[0]))) begin
          bank_next_r[b] <= bank_next_r[b] + row_ptr_t'(2);
        end
        read_pending_r[b] <= alloc_read && (alloc_bank == b[0]);
      end
      head_valid_r   <= head_valid_nxt;
      group_ends_r   <= group_ends_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  row_ptr_t                    tail_oldest;
  row_ptr_t                    tail_end;
  logic signed [RPTR_W-1:0]    tail_rows;

  assign tail_oldest = ($signed(bank_next_r[0] - bank_next_r[1]) < 0) ? bank_next_r[0]
                                                                      : bank_next_r[1];
  assign tail_end    = wr_r[PTR_W-1:ROW_W] + row_ptr_t'(wr_r[ROW_W-1:0] != '0);
  assign tail_rows   = $signed(tail_end - tail_oldest);

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_tail_capacity : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tail_rows <= $signed(RPTR_W'(TAIL_ROWS)))
    else $error("snz_unpacker_stream: tail holds %0d rows", tail_rows);

  snz_tail_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tail_rows <= $signed(RPTR_W'(TAIL_BOUND)))
    else $error("snz_unpacker_stream: tail holds %0d rows, bound %0d", tail_rows, TAIL_BOUND);

  snz_window_is_head : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_count == '0) || (o_slots[0] == head_slot_r[rd_r[HEAD_W-1:0]]));

  snz_pop_le_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_pop <= o_count);

  snz_pool_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(fill) <= POOL_SLOTS);

  snz_head_rows : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_rows <= row_ptr_t'(2));

  snz_head_no_overwrite : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (head_write & head_valid_r & ~head_popped) == '0);

  snz_group_count : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ptr_t'(popped_group_ends) <= group_ends_r);

  snz_freed_step : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n && !i_flush) |-> (o_freed == $past(o_freed) + FREED_W'($past(i_pop))));

  snz_bank_parity : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bank_next_r[0][0] == 1'b0) && (bank_next_r[1][0] == 1'b1));
  // verilog_format: on
`endif

endmodule
