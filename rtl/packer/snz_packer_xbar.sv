// =============================================================================
// snz_packer_xbar.sv
// Slot crossbar from port runs to payload slots
// =============================================================================

module snz_packer_xbar
  import snz_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned RUN_W      = $clog2(PAYLOAD_SLOTS + 1),
  parameter int unsigned SLOT_LIMIT = PAYLOAD_SLOTS
) (
  input  slot_t    [NUM_PORTS-1:0][SLOT_LIMIT-1:0] i_slots,
  input  logic     [NUM_PORTS-1:0][  SLOT_LIMIT:1] i_run_pos_th,
  input  logic     [NUM_PORTS-1:0][  SLOT_LIMIT:0] i_run_len_onehot,
  input  logic     [ SLOT_LIMIT:1]                 i_slot_count_th,
  output payload_t                                 o_pay
);

  localparam int unsigned OFFSET_W = $clog2(SLOT_LIMIT);

  // ---------------------------------------------------------------------------
  // Binary positions and lengths
  // ---------------------------------------------------------------------------
  function automatic logic [RUN_W-1:0] th_count(logic [SLOT_LIMIT:1] th);
    logic [RUN_W-1:0] count;
    count = th[SLOT_LIMIT] ? RUN_W'(SLOT_LIMIT) : '0;
    for (int x = 1; x < SLOT_LIMIT; x++) begin
      count |= (th[x] && !th[x+1]) ? RUN_W'(x) : '0;
    end
    return count;
  endfunction

  function automatic logic [RUN_W-1:0] onehot_count(logic [SLOT_LIMIT:0] onehot);
    logic [RUN_W-1:0] count;
    count = '0;
    for (int x = 1; x <= SLOT_LIMIT; x++) begin
      count |= onehot[x] ? RUN_W'(x) : '0;
    end
    return count;
  endfunction

  logic [NUM_PORTS-1:0][RUN_W-1:0] run_pos;
  logic [NUM_PORTS-1:0][RUN_W-1:0] run_len;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      run_pos[p] = th_count(i_run_pos_th[p]);
      run_len[p] = onehot_count(i_run_len_onehot[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // One source per payload slot
  // ---------------------------------------------------------------------------
  // Runs never overlap, so the port terms are simply ORed. Payload slots
  // from SLOT_LIMIT on are never driven and stay zero.
  always_comb begin
    o_pay            = '0;
    o_pay.slot_count = SLOT_CNT_W'(th_count(i_slot_count_th));
    for (int i = 0; i < SLOT_LIMIT; i++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic             hit;
        logic [RUN_W-1:0] offset;
        offset = RUN_W'(i) - run_pos[p];
        hit    = (RUN_W'(i) >= run_pos[p]) && (offset < run_len[p]);
        if (hit) begin
          o_pay.slots[i] |= i_slots[p][OFFSET_W'(offset)].data;
          o_pay.slot_map[i].tag |= i_slots[p][OFFSET_W'(offset)].tag;
          o_pay.slot_map[i].stream |= STREAM_W'(p);
        end
      end
    end
  end

endmodule
