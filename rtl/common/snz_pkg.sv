// =============================================================================
// snz_pkg.sv
// Shared types, build parameters and flit layout
// =============================================================================

package snz_pkg;

  // ---------------------------------------------------------------------------
  // Flit geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned FLIT_BYTES     = 256;
  localparam int unsigned FLIT_W         = 2048;
  localparam int unsigned SLOT_BYTES     = 16;
  localparam int unsigned SLOT_W         = 128;
  localparam int unsigned FLIT_SLOTS     = 16;
  localparam int unsigned PAYLOAD_SLOTS  = 14;
  localparam int unsigned HDR_W          = 224;
  localparam int unsigned HDR_LOW_W      = 128;
  localparam int unsigned HDR_HIGH_LSB   = 1920;
  localparam int unsigned CRC_W          = 32;
  localparam int unsigned CRC_LSB        = 2016;
  localparam int unsigned CRC_COVER_W    = 2016;
  localparam int unsigned LANE_W         = 32;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_STREAMS    = 4;
  localparam int unsigned STREAM_W       = 2;
  localparam int unsigned SEQ_W          = 8;
  localparam int unsigned FREED_W        = 11;
  localparam int unsigned SLOT_CNT_W     = 4;
  localparam int unsigned PRCLTYPE_W     = 3;
  localparam int unsigned END_PTR_W      = 2;
  localparam int unsigned TAKE_W         = 4;
  localparam int unsigned GROUP_LEN_W    = 6;
  localparam int unsigned QUANTUM_W      = 8;
  localparam int unsigned SB_W           = 8;

  // ---------------------------------------------------------------------------
  // Protocol limits
  // ---------------------------------------------------------------------------
  localparam int unsigned CXS_MAX_CREDIT  = 15;
  localparam int unsigned MAX_GROUP_SLOTS = 32;
  localparam int unsigned SEQ_WINDOW      = 128;
  localparam int unsigned MAX_SKEW_CLOCKS = 8;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  function automatic int unsigned cfg_num_ports(bit is_small);
    return is_small ? 2 : 4;
  endfunction

  function automatic int unsigned cfg_cxs_data_w(bit is_small);
    return is_small ? 256 : 512;
  endfunction

  function automatic int unsigned cfg_cxs_cntl_w(bit is_small);
    return is_small ? 14 : 36;
  endfunction

  function automatic int unsigned cfg_data_lanes(bit is_small);
    return is_small ? 16 : 64;
  endfunction

  function automatic int unsigned cfg_spare_lanes(bit is_small);
    return is_small ? 1 : 4;
  endfunction

  function automatic int unsigned cfg_beats(bit is_small);
    return is_small ? 4 : 1;
  endfunction

  function automatic int unsigned cfg_retry_depth(bit is_small);
    return is_small ? 32 : 128;
  endfunction

  function automatic int unsigned cfg_pool_slots(bit is_small);
    return is_small ? 512 : 1024;
  endfunction

  function automatic int unsigned cfg_queue_slots(bit is_small);
    return is_small ? 80 : 112;
  endfunction

  // Check bits of a bus: one per started byte
  function automatic int unsigned chk_w(int unsigned width);
    return (width + 7) / 8;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot tags and slot map
  // ---------------------------------------------------------------------------
  // Tag of one 16-byte slot inside a port or stream queue
  typedef struct packed {
    logic [PRCLTYPE_W-1:0] prcltype;
    logic                  group_end;
    logic                  end_error;
    logic [END_PTR_W-1:0]  end_ptr;
    logic                  pkt_end;
    logic                  pkt_start;
  } slot_tag_t;

  localparam int unsigned SLOT_TAG_W = $bits(slot_tag_t);

  typedef struct packed {
    slot_tag_t         tag;
    logic [SLOT_W-1:0] data;
  } slot_t;

  // Slot map entry of one payload slot, stream in the low bits
  typedef struct packed {
    slot_tag_t             tag;
    logic [STREAM_W-1:0]   stream;
  } slot_map_t;

  localparam int unsigned SLOT_MAP_W = $bits(slot_map_t);

  // ---------------------------------------------------------------------------
  // Flit header, bit 0 first
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0]                                  reserved;
    slot_map_t [PAYLOAD_SLOTS-1:0]               slot_map;
    logic [MAX_STREAMS-1:0][FREED_W-1:0]         freed;
    logic                                        nak;
    logic [SEQ_W-1:0]                            ack;
    logic [SEQ_W-1:0]                            seq;
    logic [SLOT_CNT_W-1:0]                       slot_count;
  } flit_hdr_t;

  // Flit payload as the packer builds it and the retry buffer keeps it
  typedef struct packed {
    slot_map_t [PAYLOAD_SLOTS-1:0]               slot_map;
    logic [SLOT_CNT_W-1:0]                       slot_count;
    logic [PAYLOAD_SLOTS-1:0][SLOT_W-1:0]        slots;
  } payload_t;

  localparam int unsigned PAYLOAD_W = $bits(payload_t);

  // Header fields that arrive with every CRC-good flit
  typedef struct packed {
    logic [MAX_STREAMS-1:0][FREED_W-1:0]         freed;
    logic                                        nak;
    logic [SEQ_W-1:0]                            ack;
  } far_info_t;

  // ---------------------------------------------------------------------------
  // Flit assembly
  // ---------------------------------------------------------------------------
  function automatic logic [FLIT_W-1:0] flit_build(
      flit_hdr_t hdr, logic [PAYLOAD_SLOTS-1:0][SLOT_W-1:0] slots, logic [CRC_W-1:0] crc);
    logic [FLIT_W-1:0] flit;
    flit                             = '0;
    flit[HDR_LOW_W-1:0]              = hdr[HDR_LOW_W-1:0];
    flit[SLOT_W+:PAYLOAD_SLOTS*SLOT_W] = slots;
    flit[HDR_HIGH_LSB+:HDR_W-HDR_LOW_W] = hdr[HDR_W-1:HDR_LOW_W];
    flit[CRC_LSB+:CRC_W]             = crc;
    return flit;
  endfunction

  function automatic flit_hdr_t flit_header(logic [FLIT_W-1:0] flit);
    flit_hdr_t hdr;
    hdr = {flit[HDR_HIGH_LSB+:HDR_W-HDR_LOW_W], flit[HDR_LOW_W-1:0]};
    return hdr;
  endfunction

  function automatic logic [PAYLOAD_SLOTS-1:0][SLOT_W-1:0] flit_slots(logic [FLIT_W-1:0] flit);
    return flit[SLOT_W+:PAYLOAD_SLOTS*SLOT_W];
  endfunction

  function automatic logic [CRC_W-1:0] flit_crc(logic [FLIT_W-1:0] flit);
    return flit[CRC_LSB+:CRC_W];
  endfunction

  // Bytes 0 to 251 in ascending order, as the CRC reads them
  function automatic logic [CRC_COVER_W-1:0] flit_crc_cover(logic [FLIT_W-1:0] flit);
    return flit[CRC_COVER_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence arithmetic, modulo 256 with a window of 128
  // ---------------------------------------------------------------------------
  function automatic logic [SEQ_W-1:0] seq_diff(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    return a - b;
  endfunction

  // a lies ahead of b within the window
  function automatic logic seq_ahead(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] d;
    d = a - b;
    return (d != '0) && !d[SEQ_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // CXS activation states
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CXS_STOP       = 2'd0,
    CXS_ACTIVATE   = 2'd1,
    CXS_RUN        = 2'd2,
    CXS_DEACTIVATE = 2'd3
  } cxs_state_e;

  // ---------------------------------------------------------------------------
  // Lane unit modes
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LANE_OFF   = 2'd0,
    LANE_PRBS  = 2'd1,
    LANE_ALIGN = 2'd2,
    LANE_DATA  = 2'd3
  } lane_mode_e;

  // ---------------------------------------------------------------------------
  // Link states
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    LINK_DISABLED    = 4'd0,
    LINK_HANDSHAKE   = 4'd1,
    LINK_PRBS        = 4'd2,
    LINK_MAP_XCHG    = 4'd3,
    LINK_ALIGN       = 4'd4,
    LINK_CREDIT_INIT = 4'd5,
    LINK_ACTIVE      = 4'd6,
    LINK_RETRAIN     = 4'd7,
    LINK_DOWN        = 4'd8
  } link_state_e;

  // ---------------------------------------------------------------------------
  // Configuration from the register block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                        link_enable;
    logic                                        retrain_req;
    logic [MAX_STREAMS-1:0]                      egr_deact_req;
    logic [MAX_STREAMS-1:0]                      quarantine_clear;
    logic [MAX_STREAMS-1:0]                      cont_mode;
    logic [MAX_STREAMS-1:0][QUANTUM_W-1:0]       quantum;
    logic [15:0]                                 replay_timeout;
    logic [15:0]                                 nak_timeout;
    logic [7:0]                                  retrain_threshold;
    logic [15:0]                                 prbs_clocks;
    logic [19:0]                                 train_timeout;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Event pulses for the counters
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       parity_data;
    logic       parity_ctrl;
    logic       placement;
    logic       group_overflow;
    logic [2:0] dropped_pkts;
  } ing_event_t;

  typedef struct packed {
    logic       parity_ctrl;
    logic       closed_pkt;
  } egr_event_t;

  typedef struct packed {
    logic       data_flit;
    logic       replay_start;
    logic       timer_expiry;
    logic       nak_received;
    logic       no_progress;
  } tx_event_t;

  typedef struct packed {
    logic       crc_error;
    logic       seq_error;
    logic       duplicate;
    logic       nak_sent;
    logic       fatal;
  } rx_event_t;

endpackage
