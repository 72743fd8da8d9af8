// =============================================================================
// snz_link_pkg.sv
// Sideband messages and register map of the link manager
// =============================================================================

package snz_link_pkg;

  // ---------------------------------------------------------------------------
  // Sideband message
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned MSG_BYTES     = 15;
  localparam int unsigned MSG_BODY      = MSG_BYTES - 1;
  localparam int unsigned PAYLOAD_BYTES = 9;
  localparam int unsigned LEVEL_W       = 4;
  localparam logic [7:0]  CRC8_POLY     = 8'h07;
  localparam logic [7:0]  CRC8_INIT     = 8'hFF;
  localparam int unsigned FLAG_FEC      = 0;
  // verilog_format: on

  typedef enum logic [7:0] {
    MSG_NONE       = 8'h00,
    MSG_HELLO      = 8'h01,
    MSG_PRBS       = 8'h02,
    MSG_LANE_MAP   = 8'h03,
    MSG_ALIGN      = 8'h04,
    MSG_CREDIT     = 8'h05,
    MSG_CREDIT_ACK = 8'h06,
    MSG_RETRAIN    = 8'h07
  } msg_kind_e;

  // The upper bits are flag bits 7 to 3, and bit 3 (FLAG_FEC) carries the
  // mode in FEC builds. They stay one field so that a CRC-mode build keeps
  // its released netlist.
  typedef struct packed {
    logic [4:0] upper;
    logic       round;
    logic       full;
    logic       done;
  } msg_flags_t;

  // Byte 0 in the low bits, sent first
  typedef struct packed {
    logic [8*PAYLOAD_BYTES-1:0] payload;
    logic [7:0]                 ack;
    logic [7:0]                 echo;
    logic [7:0]                 tag;
    msg_flags_t                 flags;
    msg_kind_e                  kind;
  } sb_msg_t;

  // Training progress carried by a message, ordered by the training steps
  function automatic logic [LEVEL_W-1:0] msg_level(msg_kind_e kind, logic done);
    logic [LEVEL_W-2:0] rank;
    unique case (kind)
      MSG_HELLO:      rank = 3'd1;
      MSG_RETRAIN:    rank = 3'd1;
      MSG_PRBS:       rank = 3'd2;
      MSG_LANE_MAP:   rank = 3'd3;
      MSG_ALIGN:      rank = 3'd4;
      MSG_CREDIT:     rank = 3'd5;
      MSG_CREDIT_ACK: rank = 3'd6;
      default:        rank = 3'd0;
    endcase
    return {rank, done};
  endfunction

  // CRC-8, polynomial x^8 + x^2 + x + 1, most significant bit first
  function automatic logic [7:0] crc8_byte(logic [7:0] crc, logic [7:0] data);
    logic [7:0] c;
    c = crc ^ data;
    for (int i = 0; i < 8; i++) begin
      c = c[7] ? ((c << 1) ^ CRC8_POLY) : (c << 1);
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Register map, byte addresses
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned REG_ADDR_W            = 12;

  localparam logic [11:0] REG_ID                = 12'h000;
  localparam logic [11:0] REG_BUILD             = 12'h004;
  localparam logic [11:0] REG_LINK_CTRL         = 12'h010;
  localparam logic [11:0] REG_LINK_STATUS       = 12'h014;
  localparam logic [11:0] REG_PORT_STATUS       = 12'h018;
  localparam logic [11:0] REG_PORT_CTRL         = 12'h020;
  localparam logic [11:0] REG_QUANTUM           = 12'h024;
  localparam logic [11:0] REG_REPLAY_TIMEOUT    = 12'h030;
  localparam logic [11:0] REG_NAK_TIMEOUT       = 12'h034;
  localparam logic [11:0] REG_RETRAIN_THRESHOLD = 12'h038;
  localparam logic [11:0] REG_PRBS_CLOCKS       = 12'h03C;
  localparam logic [11:0] REG_TRAIN_TIMEOUT     = 12'h040;
  localparam logic [11:0] REG_BAD_FLIT_THRESH   = 12'h044;
  localparam logic [11:0] REG_LANE_THRESH       = 12'h048;
  localparam logic [11:0] REG_IRQ_STATUS        = 12'h050;
  localparam logic [11:0] REG_IRQ_ENABLE        = 12'h054;

  // Lane maps, three words each, bit 0 of the first word for physical lane 0
  localparam logic [11:0] REG_TX_FAIL_MAP       = 12'h060;
  localparam logic [11:0] REG_RX_FAIL_MAP       = 12'h070;
  localparam logic [11:0] REG_PRBS_FAIL         = 12'h080;
  localparam int unsigned MAP_WORDS             = 3;

  // Counter blocks
  localparam logic [11:0] REG_LINK_COUNT        = 12'h100;
  localparam logic [11:0] REG_ING_COUNT         = 12'h200;
  localparam logic [11:0] REG_EGR_COUNT         = 12'h300;
  localparam logic [11:0] REG_LANE_ERRORS       = 12'h400;
  localparam int unsigned LANE_GROUPS           = 17;

  // FEC builds only
  localparam logic [11:0] REG_FEC_COUNT         = 12'h128;
  localparam logic [11:0] REG_CORRECTED_SYMBOLS = 12'h500;

  localparam logic [31:0] ID_VALUE              = 32'h534E_5A44;
  localparam logic [3:0]  RELEASE_MAJOR         = 4'd1;
  localparam logic [3:0]  RELEASE_MINOR         = 4'd0;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int unsigned LINK_COUNT_W          = 32;
  localparam int unsigned PORT_COUNT_W          = 16;

  // Link counters in address order from REG_LINK_COUNT
  typedef enum logic [3:0] {
    CNT_CRC_ERRORS      = 4'd0,
    CNT_SEQ_ERRORS      = 4'd1,
    CNT_DUPLICATES      = 4'd2,
    CNT_NAKS_SENT       = 4'd3,
    CNT_NAKS_RECEIVED   = 4'd4,
    CNT_REPLAYS         = 4'd5,
    CNT_REPLAY_TIMEOUTS = 4'd6,
    CNT_RETRAINS        = 4'd7,
    CNT_LINK_DOWNS      = 4'd8,
    CNT_BAD_FLIT_RUNS   = 4'd9
  } link_count_e;

  localparam int unsigned LINK_COUNTS           = 10;

  // FEC counters in address order from REG_FEC_COUNT
  typedef enum logic [3:0] {
    CNT_CORRECTED_FLITS         = 4'd0,
    CNT_UNCORRECTABLE_FLITS     = 4'd1,
    CNT_BAD_AFTER_CORRECTION    = 4'd2,
    CNT_SELECTIVE_NAKS_SENT     = 4'd3,
    CNT_SELECTIVE_NAKS_RECEIVED = 4'd4,
    CNT_NAKS_DROPPED            = 4'd5,
    CNT_FLITS_REPLAYED          = 4'd6,
    CNT_MODE_MISMATCHES         = 4'd7,
    CNT_LANE_CORRECTION_RUNS    = 4'd8
  } fec_count_e;

  localparam int unsigned FEC_COUNTS            = 9;

  // Ingress counters of one port from REG_ING_COUNT + 0x20 * port
  typedef enum logic [2:0] {
    CNT_ING_DROPPED        = 3'd0,
    CNT_ING_DATA_PARITY    = 3'd1,
    CNT_ING_CTRL_PARITY    = 3'd2,
    CNT_ING_PLACEMENT      = 3'd3,
    CNT_ING_GROUP_OVERFLOW = 3'd4
  } ing_count_e;

  localparam int unsigned ING_COUNTS            = 5;

  // Egress counters of one port from REG_EGR_COUNT + 0x10 * port
  typedef enum logic [0:0] {
    CNT_EGR_CLOSED      = 1'd0,
    CNT_EGR_CTRL_PARITY = 1'd1
  } egr_count_e;

  localparam int unsigned EGR_COUNTS            = 2;

  // ---------------------------------------------------------------------------
  // Interrupt sources, bit positions in IRQ_STATUS
  // ---------------------------------------------------------------------------
  localparam int unsigned IRQ_LINK_UP            = 0;
  localparam int unsigned IRQ_LINK_DOWN          = 1;
  localparam int unsigned IRQ_RETRAIN            = 2;
  localparam int unsigned IRQ_FATAL              = 3;
  localparam int unsigned IRQ_CRC_ERROR          = 4;
  localparam int unsigned IRQ_REPLAY_TIMEOUT     = 5;
  localparam int unsigned IRQ_BAD_FLIT_RUN       = 6;
  localparam int unsigned IRQ_MODE_MISMATCH      = 7;
  localparam int unsigned IRQ_ING_QUARANTINE     = 8;
  localparam int unsigned IRQ_ING_DATA_PARITY    = 12;
  localparam int unsigned IRQ_ING_PLACEMENT      = 16;
  localparam int unsigned IRQ_ING_GROUP_OVERFLOW = 20;
  localparam int unsigned IRQ_EGR_QUARANTINE     = 24;
  localparam int unsigned IRQ_LANE_CORRECTION    = 28;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [7:0]  QUANTUM_RESET         = 8'd32;
  localparam logic [15:0] REPLAY_TIMEOUT_RESET  = 16'd512;
  localparam logic [15:0] NAK_TIMEOUT_RESET     = 16'd512;
  localparam logic [7:0]  RETRAIN_THRESH_RESET  = 8'd4;
  localparam logic [15:0] PRBS_CLOCKS_RESET     = 16'd256;
  localparam logic [19:0] TRAIN_TIMEOUT_RESET   = 20'd100000;
  localparam logic [15:0] BAD_FLIT_THRESH_RESET = 16'd512;
  localparam logic [15:0] LANE_THRESH_RESET     = 16'd256;
  // verilog_format: on

endpackage
