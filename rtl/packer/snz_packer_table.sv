// =============================================================================
// snz_packer_table.sv
// Run limit of one ingress port for the packer
// =============================================================================

module snz_packer_table
  import snz_pkg::*;
#(
  parameter int unsigned CREDIT_N   = MAX_GROUP_SLOTS + PAYLOAD_SLOTS - 1,
  parameter int unsigned SLOT_LIMIT = PAYLOAD_SLOTS
) (
  // Queue head past the take in flight
  input logic [PAYLOAD_SLOTS-1:0] i_group_end,
  input logic [PAYLOAD_SLOTS-1:0] i_valid,
  input logic [PAYLOAD_SLOTS-1:0] i_whole,
  input logic                     i_grp_valid,
  input logic [  GROUP_LEN_W-1:0] i_grp_len,

  // Registered port and stream state
  input logic [       CREDIT_N:1] i_credit,
  input logic [PAYLOAD_SLOTS-1:0] i_deficit,
  input logic                     i_in_group,

  // Run limit and group ends in the window
  output logic [     SLOT_LIMIT:0] o_stop,
  output logic [     SLOT_LIMIT:1] o_stop_th,
  output logic [PAYLOAD_SLOTS-1:0] o_slot_end
);

  // ---------------------------------------------------------------------------
  // Group boundaries in the window
  // ---------------------------------------------------------------------------
  // i_valid[j] is set when slot j is queued, and i_whole[j] when 32 slots
  // from slot j on are queued.
  logic [PAYLOAD_SLOTS-1:0] slot_valid;
  logic [PAYLOAD_SLOTS-1:0] slot_end;
  logic [PAYLOAD_SLOTS-1:0] whole_late;
  logic [PAYLOAD_SLOTS-1:0] group_start;
  logic [PAYLOAD_SLOTS-1:0] end_ahead;

  always_comb begin
    for (int j = 0; j < PAYLOAD_SLOTS; j++) begin
      slot_valid[j]  = i_valid[j];
      slot_end[j]    = slot_valid[j] && i_group_end[j] && i_grp_valid;
      whole_late[j]  = i_whole[j];
      group_start[j] = (j == 0) ? 1'b1 : slot_end[j-1];
    end
    for (int j = 0; j < PAYLOAD_SLOTS; j++) begin
      end_ahead[j] = |(slot_end >> j);
    end
  end

  assign o_slot_end = slot_end;

  // ---------------------------------------------------------------------------
  // Credit of the group holding each slot
  // ---------------------------------------------------------------------------
  // i_credit is a thermometer of the credit counted from the window head, so a
  // group ending at slot e fits when bit e+1 is set. Because the thermometer
  // falls monotonically, the first group end at or after a slot has credit
  // exactly when any later end has, and only the group holding a slot needs to
  // be checked for the run to reach it.
  logic [PAYLOAD_SLOTS-1:0] end_credit;
  logic [PAYLOAD_SLOTS-1:0] credit_ahead;

  always_comb begin
    for (int e = 0; e < PAYLOAD_SLOTS; e++) begin
      end_credit[e] = slot_end[e] && i_credit[e+1];
    end
    for (int j = 0; j < PAYLOAD_SLOTS; j++) begin
      credit_ahead[j] = |(end_credit >> j);
    end
  end

  // The last group of the window can end past it. It is whole once 32 slots
  // follow its start, because the ingress closes every group at 32 slots, and
  // it needs credit for 32. Only the head group has a known length there.
  logic [MAX_GROUP_SLOTS:1] head_pick;
  logic                     head_credit;
  logic [PAYLOAD_SLOTS-1:0] open_pick;
  logic                     open_ok;

  always_comb begin
    for (int len = 1; len <= MAX_GROUP_SLOTS; len++) begin
      head_pick[len] = (i_grp_len == GROUP_LEN_W'(len)) && i_credit[len];
    end
    head_credit = |head_pick;

    for (int j = 0; j < PAYLOAD_SLOTS; j++) begin
      open_pick[j] = group_start[j] && !end_ahead[j] && whole_late[j]
                     && i_credit[j+MAX_GROUP_SLOTS];
    end
    open_pick[0] = !end_ahead[0] && (i_grp_valid ? head_credit : open_pick[0]);
    open_ok      = |open_pick;
  end

  // ---------------------------------------------------------------------------
  // Run limit
  // ---------------------------------------------------------------------------
  // The run reaches slot k-1 when that slot is queued, every group started
  // before it had deficit left at its start, and the group holding it is whole
  // and has credit. The rest of a started group always goes. The limit stops
  // at SLOT_LIMIT, and the window stays 14 slots wide, so a group that ends
  // just past a shorter flit is still known to be whole.
  logic [PAYLOAD_SLOTS-1:0] spent_start;
  logic [     SLOT_LIMIT:1] deficit_clear;
  logic [     SLOT_LIMIT:1] clear;

  always_comb begin
    for (int e = 0; e < PAYLOAD_SLOTS - 1; e++) begin
      spent_start[e] = slot_end[e] && !i_deficit[e+1];
    end
    spent_start[PAYLOAD_SLOTS-1] = 1'b0;

    for (int k = 1; k <= SLOT_LIMIT; k++) begin
      deficit_clear[k] = (i_deficit[0] || i_in_group)
                         && !(|(spent_start & PAYLOAD_SLOTS'((1 << (k - 1)) - 1)));
      clear[k] = slot_valid[k-1] && deficit_clear[k]
                 && (end_ahead[k-1] ? credit_ahead[k-1] : open_ok);
    end

    o_stop[0]          = !clear[1];
    o_stop[SLOT_LIMIT] = clear[SLOT_LIMIT];
    for (int k = 1; k < SLOT_LIMIT; k++) begin
      o_stop[k] = clear[k] && !clear[k+1];
    end
  end

  assign o_stop_th = clear;

endmodule
