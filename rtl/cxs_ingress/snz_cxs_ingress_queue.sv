// =============================================================================
// snz_cxs_ingress_queue.sv
// Banked flop slot queue with registered head views
// =============================================================================

module snz_cxs_ingress_queue
  import snz_pkg::*;
#(
  parameter int unsigned QUEUE_SLOTS = 112,
  parameter int unsigned PUSH_SLOTS  = 4,
  parameter int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1),
  parameter int unsigned PUSH_W      = $clog2(PUSH_SLOTS + 1),
  localparam int unsigned VIEW_SLOTS = 2 * PAYLOAD_SLOTS,
  localparam int unsigned AVAIL_N    = 2 * PAYLOAD_SLOTS - 1 + MAX_GROUP_SLOTS
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Write side
  input  logic                          i_flush,
  input  logic [PUSH_W-1:0]             i_push_count,
  input  slot_t [PUSH_SLOTS-1:0]        i_push_slots,
  input  logic                          i_seal,

  // Read side, every output from a flop
  output slot_t [VIEW_SLOTS-1:0]        o_slots,
  output logic [COUNT_W-1:0]            o_count,
  output logic [AVAIL_N:1]              o_avail,
  output logic [PAYLOAD_SLOTS:0]        o_grp_valid,
  output logic [PAYLOAD_SLOTS:0][GROUP_LEN_W-1:0] o_grp_len,
  input  logic [TAKE_W-1:0]             i_take,

  // Packet starts held, for the drop count
  output logic [COUNT_W-1:0]            o_starts
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned BANKS    = 16;
  localparam int unsigned BANK_W   = $clog2(BANKS);
  localparam int unsigned ROWS     = QUEUE_SLOTS / BANKS;
  localparam int unsigned ROW_W    = $clog2(ROWS);
  localparam int unsigned PTR_W    = BANK_W + ROW_W;
  localparam int unsigned WINDOW   = PAYLOAD_SLOTS;
  localparam int unsigned TAKES    = 2 ** TAKE_W;
  localparam int unsigned EXT      = VIEW_SLOTS + TAKES - 1;
  localparam int unsigned OFFSETS  = WINDOW + TAKES;
  localparam int unsigned SCAN     = OFFSETS - 1 + MAX_GROUP_SLOTS;
  localparam int unsigned GEXT     = SCAN + TAKES - 1;
  localparam int unsigned STEP_W   = $clog2(SCAN + 1);
  localparam int unsigned PFIRST_W = $clog2(PUSH_SLOTS);
  // verilog_format: on

  typedef logic [PTR_W-1:0] ptr_t;

  // Pointer plus a step, modulo the queue size
  function automatic ptr_t ptr_add(ptr_t ptr, logic [STEP_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(step);
    if (sum >= (PTR_W + 1)'(QUEUE_SLOTS)) sum = sum - (PTR_W + 1)'(QUEUE_SLOTS);
    return sum[PTR_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] row_next(logic [ROW_W-1:0] row);
    return (row == ROW_W'(ROWS - 1)) ? '0 : row + ROW_W'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // The store is a packed array so that synthesis builds it from flops
  // rather than inferring a memory.
  slot_t [ROWS-1:0][BANKS-1:0]        store_r;
  slot_t [VIEW_SLOTS-1:0]             head_r;
  slot_t [VIEW_SLOTS-1:0]             head_nxt;
  logic [COUNT_W-1:0]                 count_r;
  logic [COUNT_W-1:0]                 count_nxt;
  logic [AVAIL_N:1]                   avail_r;
  logic [AVAIL_N:1]                   avail_nxt;
  ptr_t                               rd_ptr_r;
  ptr_t                               rd_ptr_nxt;
  ptr_t                               rd_far_r;
  ptr_t                               rd_far_nxt;
  ptr_t                               wr_ptr_r;
  ptr_t                               wr_ptr_nxt;
  logic [WINDOW:0]                    grp_valid_r;
  logic [WINDOW:0]                    grp_valid_nxt;
  logic [WINDOW:0][GROUP_LEN_W-1:0]   grp_len_r;
  logic [WINDOW:0][GROUP_LEN_W-1:0]   grp_len_nxt;
  logic [COUNT_W-1:0]                 starts_r;
  logic [COUNT_W-1:0]                 starts_nxt;
  logic [SCAN-1:0]                    gend_r;
  logic [SCAN-1:0]                    gend_nxt;
  ptr_t                               rd_gfar_r;
  ptr_t                               rd_gfar_nxt;

  // ---------------------------------------------------------------------------
  // Working nets
  // ---------------------------------------------------------------------------
  slot_t [BANKS-1:0]                  bank_out;
  slot_t [WINDOW-1:0]                 far_window;
  slot_t [EXT-1:0]                    ext;
  logic [BANKS-1:0]                   gfar_bank;
  logic [TAKES-2:0]                   gfar;
  logic [GEXT-1:0]                    gext;
  ptr_t                               seal_ptr;
  logic [OFFSETS-1:0]                 held_found;
  logic [OFFSETS-1:0][GROUP_LEN_W-1:0] held_len;
  logic [OFFSETS-1:0][PUSH_SLOTS:0]   late_ok;
  logic [OFFSETS-1:0][PUSH_SLOTS:0][GROUP_LEN_W-1:0] late_len;
  logic                               push_found;
  logic [PFIRST_W:0]                  push_first;
  logic [OFFSETS-1:0]                 scan_found;
  logic [OFFSETS-1:0][GROUP_LEN_W-1:0] scan_len;
  logic [TAKES-1:0][BANK_W:0]         taken_starts;
  logic [BANK_W:0]                    pushed_starts;
  logic [BANKS-1:0]                   bank_we;
  logic [BANKS-1:0][ROW_W-1:0]        bank_row;
  slot_t [BANKS-1:0]                  bank_wdata;

  // ---------------------------------------------------------------------------
  // Write side, one bank per pushed slot
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [BANK_W-1:0] offset;
    for (int b = 0; b < BANKS; b++) begin
      offset        = BANK_W'(b) - wr_ptr_r[BANK_W-1:0];
      bank_we[b]    = !i_flush && (int'(offset) < int'(i_push_count));
      bank_wdata[b] = i_push_slots[int'(offset)%PUSH_SLOTS];
      bank_row[b]   = (BANK_W'(b) >= wr_ptr_r[BANK_W-1:0]) ? wr_ptr_r[PTR_W-1:BANK_W]
                                                            : row_next(wr_ptr_r[PTR_W-1:BANK_W]);
    end
  end

  // A seal sets the group end of the last queued slot
  assign seal_ptr = (wr_ptr_r == '0) ? ptr_t'(QUEUE_SLOTS - 1) : wr_ptr_r - ptr_t'(1);

  // Storage is datapath and is not reset
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (bank_we[b] && bank_row[b] == ROW_W'(r)) begin
          store_r[r][b] <= bank_wdata[b];
        end else if (i_seal && seal_ptr == ptr_t'(r * BANKS + b)) begin
          store_r[r][b].tag.group_end <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read behind the head window
  // ---------------------------------------------------------------------------
  // The far window starts 28 slots past the head and depends on registered
  // pointers only, so the take drives just the final mux.
  always_comb begin
    logic [ROW_W-1:0] row;
    for (int b = 0; b < BANKS; b++) begin
      row         = (BANK_W'(b) >= rd_far_r[BANK_W-1:0]) ? rd_far_r[PTR_W-1:BANK_W]
                                                        : row_next(rd_far_r[PTR_W-1:BANK_W]);
      bank_out[b] = store_r[row][b];
    end
    for (int i = 0; i < WINDOW; i++) begin
      far_window[i] = bank_out[(int'(rd_far_r[BANK_W-1:0]) + i) % BANKS];
    end
  end

  // ---------------------------------------------------------------------------
  // Queue order with this clock's pushes
  // ---------------------------------------------------------------------------
  always_comb begin
    int unsigned slot;
    slot = 0;
    for (int j = 0; j < EXT; j++) begin
      ext[j] = '0;
      if (j < int'(count_r)) begin
        if (j < VIEW_SLOTS) begin
          ext[j] = head_r[j];
        end else if (j < VIEW_SLOTS + WINDOW) begin
          ext[j] = far_window[j-VIEW_SLOTS];
        end
      end else begin
        slot = j - int'(count_r);
        if (slot < int'(i_push_count)) ext[j] = i_push_slots[slot%PUSH_SLOTS];
      end
      if (i_seal && j + 1 == int'(count_r)) ext[j].tag.group_end = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Group-end window
  // ---------------------------------------------------------------------------
  // gend_r holds the group-end bits of the first SCAN queued slots, so the
  // search below starts from flops. The 15 bits behind it are read from the
  // store at a registered pointer, and this clock's pushes and seal join last.
  always_comb begin
    logic [ROW_W-1:0] row;
    int unsigned      slot;
    slot = 0;
    for (int b = 0; b < BANKS; b++) begin
      row          = (BANK_W'(b) >= rd_gfar_r[BANK_W-1:0]) ? rd_gfar_r[PTR_W-1:BANK_W]
                                                          : row_next(rd_gfar_r[PTR_W-1:BANK_W]);
      gfar_bank[b] = store_r[row][b].tag.group_end;
    end
    for (int i = 0; i < TAKES - 1; i++) begin
      gfar[i] = gfar_bank[(int'(rd_gfar_r[BANK_W-1:0]) + i) % BANKS];
    end

    for (int e = 0; e < GEXT; e++) begin
      gext[e] = 1'b0;
      if (e < int'(count_r)) begin
        gext[e] = (e < SCAN) ? gend_r[e] : gfar[e-SCAN];
      end else begin
        slot = e - int'(count_r);
        if (slot < int'(i_push_count)) gext[e] = i_push_slots[slot%PUSH_SLOTS].tag.group_end;
      end
      if (i_seal && e + 1 == int'(count_r)) gext[e] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Group length per offset
  // ---------------------------------------------------------------------------
  // The registered view carries the head group length for every take the
  // packer may still have in flight, so the length is searched here from
  // every offset that this clock's take and that take can reach together.
  // The search over queued slots uses registered bits only, and a group that
  // ends in this clock's pushes or seal has its length precomputed for each
  // offset and push position.
  always_comb begin
    int base;
    held_found = '0;
    held_len   = '0;
    for (int k = 0; k < OFFSETS; k++) begin
      for (int e = MAX_GROUP_SLOTS - 1; e >= 0; e--) begin
        if (gend_r[k+e]) begin
          held_found[k] = 1'b1;
          held_len[k]   = GROUP_LEN_W'(e + 1);
        end
      end
    end

    // Index PUSH_SLOTS stands for the seal on the last queued slot
    for (int k = 0; k < OFFSETS; k++) begin
      base = int'(count_r) - k;
      for (int q = 0; q < PUSH_SLOTS; q++) begin
        late_ok[k][q]  = (base + q >= 0) && (base + q < MAX_GROUP_SLOTS);
        late_len[k][q] = GROUP_LEN_W'(base + q + 1);
      end
      late_ok[k][PUSH_SLOTS]  = (base >= 1) && (base <= MAX_GROUP_SLOTS);
      late_len[k][PUSH_SLOTS] = GROUP_LEN_W'(base);
    end
  end

  always_comb begin
    push_found = 1'b0;
    push_first = '0;
    for (int q = PUSH_SLOTS - 1; q >= 0; q--) begin
      if (q < int'(i_push_count) && i_push_slots[q].tag.group_end) begin
        push_found = 1'b1;
        push_first = (PFIRST_W + 1)'(q);
      end
    end

    for (int k = 0; k < OFFSETS; k++) begin
      if (held_found[k]) begin
        scan_found[k] = 1'b1;
        scan_len[k]   = held_len[k];
      end else if (i_seal) begin
        scan_found[k] = late_ok[k][PUSH_SLOTS];
        scan_len[k]   = late_len[k][PUSH_SLOTS];
      end else begin
        scan_found[k] = push_found && late_ok[k][push_first];
        scan_len[k]   = late_len[k][push_first];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start counts
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [BANK_W:0] sum;
    sum = '0;
    for (int k = 0; k < TAKES; k++) begin
      taken_starts[k] = sum;
      if (k < WINDOW) sum = sum + (BANK_W + 1)'(head_r[k].tag.pkt_start);
    end
    pushed_starts = '0;
    for (int i = 0; i < PUSH_SLOTS; i++) begin
      if (i < int'(i_push_count))
        pushed_starts = pushed_starts + (BANK_W + 1)'(i_push_slots[i].tag.pkt_start);
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < VIEW_SLOTS; j++) begin
      head_nxt[j] = ext[j+int'(i_take)];
    end
    count_nxt = count_r - COUNT_W'(i_take) + COUNT_W'(i_push_count);
    for (int v = 1; v <= AVAIL_N; v++) begin
      avail_nxt[v] = count_nxt >= COUNT_W'(v);
    end
    rd_ptr_nxt    = ptr_add(rd_ptr_r, STEP_W'(i_take));
    rd_far_nxt    = ptr_add(rd_far_r, STEP_W'(i_take));
    wr_ptr_nxt    = ptr_add(wr_ptr_r, STEP_W'(i_push_count));
    for (int k = 0; k <= WINDOW; k++) begin
      grp_valid_nxt[k] = scan_found[k+int'(i_take)];
      grp_len_nxt[k]   = scan_len[k+int'(i_take)];
    end
    starts_nxt    = starts_r - COUNT_W'(taken_starts[i_take]) + COUNT_W'(pushed_starts);
    rd_gfar_nxt   = ptr_add(rd_gfar_r, STEP_W'(i_take));
    for (int j = 0; j < SCAN; j++) begin
      gend_nxt[j] = gext[j+int'(i_take)];
    end

    if (i_flush) begin
      head_nxt      = '0;
      count_nxt     = '0;
      avail_nxt     = '0;
      rd_ptr_nxt    = '0;
      rd_far_nxt    = ptr_t'(VIEW_SLOTS);
      wr_ptr_nxt    = '0;
      grp_valid_nxt = '0;
      grp_len_nxt   = '0;
      starts_nxt    = '0;
      rd_gfar_nxt   = ptr_t'(SCAN);
      gend_nxt      = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      count_r     <= '0;
      avail_r     <= '0;
      rd_ptr_r    <= '0;
      rd_far_r    <= ptr_t'(VIEW_SLOTS);
      wr_ptr_r    <= '0;
      grp_valid_r <= '0;
      grp_len_r   <= '0;
      starts_r    <= '0;
      rd_gfar_r   <= ptr_t'(SCAN);
      gend_r      <= '0;
    end else begin
      head_r      <= head_nxt;
      count_r     <= count_nxt;
      avail_r     <= avail_nxt;
      rd_ptr_r    <= rd_ptr_nxt;
      rd_far_r    <= rd_far_nxt;
      wr_ptr_r    <= wr_ptr_nxt;
      grp_valid_r <= grp_valid_nxt;
      grp_len_r   <= grp_len_nxt;
      starts_r    <= starts_nxt;
      rd_gfar_r   <= rd_gfar_nxt;
      gend_r      <= gend_nxt;
    end
  end

  assign o_slots     = head_r;
  assign o_count     = count_r;
  assign o_avail     = avail_r;
  assign o_grp_valid = grp_valid_r;
  assign o_grp_len   = grp_len_r;
  assign o_starts    = starts_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (QUEUE_SLOTS % BANKS != 0 || ROWS < 2 || QUEUE_SLOTS < GEXT) begin : g_size_check
    $error("QUEUE_SLOTS must be a multiple of 16 and cover the group scan");
  end

`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_queue_take_within_count_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    COUNT_W'(i_take) <= count_r);

  snz_queue_take_within_window_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(i_take) <= WINDOW);

  snz_queue_no_overflow_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(count_r) - int'(i_take) + int'(i_push_count) <= QUEUE_SLOTS);

  // The packer takes again before it sees this take applied, so a take is
  // bounded by the count it saw one clock earlier less the take then in flight.
  snz_queue_take_seen_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$past(i_flush) |-> int'(i_take) <= int'($past(count_r)) - int'($past(i_take)));

  snz_queue_far_pointer_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_far_r == ptr_add(rd_ptr_r, STEP_W'(VIEW_SLOTS)));

  function automatic logic [AVAIL_N:1] count_th(logic [COUNT_W-1:0] count);
    logic [AVAIL_N:1] th;
    for (int v = 1; v <= AVAIL_N; v++) th[v] = int'(count) >= v;
    return th;
  endfunction

  snz_queue_avail_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    avail_r == count_th(count_r));

  snz_queue_pointers_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(wr_ptr_r) - int'(rd_ptr_r) + QUEUE_SLOTS) % QUEUE_SLOTS == int'(count_r) % QUEUE_SLOTS);

  for (genvar k = 0; k <= WINDOW; k++) begin : g_group_sva
    snz_queue_group_len_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_valid[k] |-> (o_grp_len[k] != '0 && int'(o_grp_len[k]) <= MAX_GROUP_SLOTS
                          && int'(o_grp_len[k]) + k <= int'(count_r)));
  end

  snz_queue_starts_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    starts_r <= count_r);

  snz_queue_gfar_pointer_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_gfar_r == ptr_add(rd_ptr_r, STEP_W'(SCAN)));

  // The window copy never shows a group end beyond the queued slots
  snz_queue_gend_window_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (gend_r >> count_r) == '0);

  snz_queue_seal_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_seal |-> count_r != '0 && i_push_count == '0);
  // verilog_format: on
`endif

endmodule
