// =============================================================================
// snz_packer_fv.sv
// Packer remote credit proof harness
// =============================================================================

module snz_packer_fv
  import snz_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 2,
  parameter int unsigned QUEUE_SLOTS = 80,
  parameter int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1),
  parameter int unsigned POOL_MAX    = 1024
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input slot_t [NUM_PORTS-1:0][2*PAYLOAD_SLOTS-1:0] i_q_slots,
  input logic                                  i_link_active,
  input logic                                  i_credit_init,
  input logic [MAX_STREAMS-1:0][FREED_W-1:0]   i_far_pool,
  input logic                                  i_far_valid,
  input logic [MAX_STREAMS-1:0][FREED_W-1:0]   i_far_freed,
  input logic [NUM_PORTS-1:0][QUANTUM_W-1:0]   i_quantum,
  input logic                                  i_pay_ready,
  input logic [NUM_PORTS-1:0][2:0]             i_push,
  input logic [NUM_PORTS-1:0][3:0]             i_push_end
);

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Reset in the first clock. Credit initialization comes while the link is
  // not active, with a pool of at most 1024 slots. The far side frees only
  // slots it was sent, so a freed count never passes the slots taken.
  typedef logic [FREED_W-1:0] count_t;

  logic                              init_r = 1'b1;
  logic [NUM_PORTS-1:0][TAKE_W-1:0]  take;
  count_t [NUM_PORTS-1:0]            sent_r;
  count_t [NUM_PORTS-1:0]            freed_r;
  logic                              link_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
    end else begin
      link_r <= i_link_active;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n || i_credit_init || (link_r && !i_link_active)) begin
        sent_r[p]  <= '0;
        freed_r[p] <= '0;
      end else begin
        sent_r[p] <= sent_r[p] + count_t'(take[p]);
        if (i_far_valid && i_link_active) begin
          freed_r[p] <= i_far_freed[p];
        end
      end
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_credit_init || !i_link_active);
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (i_far_pool[p] <= count_t'(POOL_MAX));
      assume (!i_far_valid || !i_link_active
              || (count_t'(i_far_freed[p] - freed_r[p]) <= count_t'(sent_r[p] - freed_r[p])));
    end
  end

  // ---------------------------------------------------------------------------
  // Queue model
  // ---------------------------------------------------------------------------
  // Each ingress queue is modelled by the group end flags of its slots. Up to
  // one CXS flit of slots arrives per clock, every group closes within 32
  // slots, and the queue empties while the link is down. The views are those
  // of the ingress queue: counts and slots from the head, and the group
  // length from each offset the take in flight can have.
  localparam int unsigned HELD    = MAX_GROUP_SLOTS + PAYLOAD_SLOTS + 2;
  localparam int unsigned HELD_W  = $clog2(HELD + 1);
  localparam int unsigned PUSH_N  = 4;
  localparam int unsigned OPEN_W  = $clog2(MAX_GROUP_SLOTS + 1);

  logic [NUM_PORTS-1:0][HELD-1:0]     end_r;
  logic [NUM_PORTS-1:0][HELD_W-1:0]   held_r;
  logic [NUM_PORTS-1:0][OPEN_W-1:0]   open_r;
  logic [NUM_PORTS-1:0][2:0]          push;
  logic [NUM_PORTS-1:0][PUSH_N-1:0]   push_end;

  assign push     = i_push;
  assign push_end = i_push_end;
  logic [NUM_PORTS-1:0][HELD-1:0]     end_nxt;
  logic [NUM_PORTS-1:0][HELD_W-1:0]   held_nxt;
  logic [NUM_PORTS-1:0][OPEN_W-1:0]   open_nxt;
  localparam int unsigned VIEW_SLOTS = 2 * PAYLOAD_SLOTS;
  localparam int unsigned AVAIL_N    = 2 * PAYLOAD_SLOTS - 1 + MAX_GROUP_SLOTS;

  logic [NUM_PORTS-1:0][COUNT_W-1:0]                      q_count;
  logic [NUM_PORTS-1:0][AVAIL_N:1]                        q_avail;
  logic [NUM_PORTS-1:0][PAYLOAD_SLOTS:0]                  grp_valid;
  logic [NUM_PORTS-1:0][PAYLOAD_SLOTS:0][GROUP_LEN_W-1:0] grp_len;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [HELD_W-1:0] kept;
      logic [OPEN_W-1:0] open;
      kept        = held_r[p] - HELD_W'(take[p]);
      end_nxt[p]  = end_r[p] >> take[p];
      open        = open_r[p];
      for (int k = 0; k < PUSH_N; k++) begin
        if (k < int'(push[p])) begin
          end_nxt[p][kept+HELD_W'(k)] = push_end[p][k];
          open = push_end[p][k] ? '0 : open + 1'b1;
        end
      end
      held_nxt[p] = kept + HELD_W'(push[p]);
      open_nxt[p] = open;

      // Views from the head before the take in flight, with the head group
      // searched from every offset that take can have
      q_count[p] = COUNT_W'(held_r[p]);
      for (int v = 1; v <= AVAIL_N; v++) begin
        q_avail[p][v] = held_r[p] >= HELD_W'(v);
      end
      for (int k = 0; k <= PAYLOAD_SLOTS; k++) begin
        grp_valid[p][k] = 1'b0;
        grp_len[p][k]   = '0;
        for (int e = MAX_GROUP_SLOTS - 1; e >= 0; e--) begin
          if ((k + e < HELD) && end_r[p][k+e] && (HELD_W'(k + e) < held_r[p])) begin
            grp_valid[p][k] = 1'b1;
            grp_len[p][k]   = GROUP_LEN_W'(e + 1);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n || !i_link_active) begin
        held_r[p] <= '0;
        open_r[p] <= '0;
      end else begin
        held_r[p] <= held_nxt[p];
        open_r[p] <= open_nxt[p];
      end
      end_r[p] <= end_nxt[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (push[p] <= 3'(PUSH_N));
      assume ((32'(held_r[p]) - 32'(take[p]) + 32'(push[p])) <= HELD);
      assume (open_nxt[p] < OPEN_W'(MAX_GROUP_SLOTS));
      for (int j = 0; j < VIEW_SLOTS; j++) begin
        assume (i_q_slots[p][j].tag.group_end == end_r[p][j]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packer under test
  // ---------------------------------------------------------------------------
  snz_packer #(
    .NUM_PORTS   (NUM_PORTS),
    .QUEUE_SLOTS (QUEUE_SLOTS)
  ) u_packer (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_q_slots     (i_q_slots),
    .i_q_count     (q_count),
    .i_q_avail     (q_avail),
    .i_q_grp_valid (grp_valid),
    .i_q_grp_len   (grp_len),
    .o_q_take      (take),
    .i_link_active (i_link_active),
    .i_credit_init (i_credit_init),
    .i_far_pool    (i_far_pool),
    .i_far_valid   (i_far_valid),
    .i_far_freed   (i_far_freed),
    .i_quantum     (i_quantum),
    .o_pay_valid   (),
    .o_pay         (),
    .i_pay_ready   (i_pay_ready)
  );

endmodule
