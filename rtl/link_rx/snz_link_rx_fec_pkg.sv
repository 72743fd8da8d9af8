// =============================================================================
// snz_link_rx_fec_pkg.sv
// Receive replay buffer entry of FEC mode
// =============================================================================

package snz_link_rx_fec_pkg;

  import snz_pkg::SLOT_W;
  import snz_pkg::SLOT_CNT_W;
  import snz_pkg::slot_map_t;
  import snz_pkg::payload_t;
  import snz_fec_pkg::FEC_PAYLOAD_SLOTS;

  // ---------------------------------------------------------------------------
  // Held flit
  // ---------------------------------------------------------------------------
  // Payload slot 13 and its map entry are zero in FEC mode and are not kept
  typedef struct packed {
    slot_map_t [FEC_PAYLOAD_SLOTS-1:0]           slot_map;
    logic [SLOT_CNT_W-1:0]                       slot_count;
    logic [FEC_PAYLOAD_SLOTS-1:0][SLOT_W-1:0]    slots;
  } held_entry_t;

  // Slot 13 of the payload is left out
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic held_entry_t held_pack(payload_t payload);
    held_entry_t entry;
    entry.slot_map   = payload.slot_map[FEC_PAYLOAD_SLOTS-1:0];
    entry.slot_count = payload.slot_count;
    entry.slots      = payload.slots[FEC_PAYLOAD_SLOTS-1:0];
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic payload_t held_unpack(held_entry_t entry);
    payload_t payload;
    payload            = '0;
    payload.slot_map[FEC_PAYLOAD_SLOTS-1:0] = entry.slot_map;
    payload.slot_count                      = entry.slot_count;
    payload.slots[FEC_PAYLOAD_SLOTS-1:0]    = entry.slots;
    return payload;
  endfunction

endpackage
