// =============================================================================
// snz_link_regs.sv
// Register block, counters and interrupt
// =============================================================================

module snz_link_regs
  import snz_pkg::*;
  import snz_link_pkg::*;
  import snz_fec_pkg::SCORE_W;
  import snz_fec_pkg::fec_tx_event_t;
  import snz_fec_pkg::fec_rx_event_t;
#(
  parameter int unsigned NUM_PORTS   = 4,
  parameter int unsigned PHYS_LANES  = 68,
  parameter int unsigned SPARE_LANES = 4,
  parameter bit          SMALL       = 1'b0,
  parameter bit          FEC         = 1'b0
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Access from the bridge, answered in the next clock
  input  logic                          i_access,
  input  logic                          i_write,
  input  logic [REG_ADDR_W-1:0]         i_addr,
  input  logic [31:0]                   i_wdata,
  input  logic [3:0]                    i_strb,
  output logic [31:0]                   o_rdata,
  output logic                          o_error,

  // Link and lane status
  input  link_state_e                   i_state,
  input  logic                          i_link_up,
  input  logic                          i_link_active,
  input  logic                          i_retrain,
  input  logic                          i_rx_aligned,
  input  logic [PHYS_LANES-1:0]         i_tx_fail_map,
  input  logic [PHYS_LANES-1:0]         i_rx_fail_map,
  input  logic [PHYS_LANES-1:0]         i_prbs_fail,
  input  logic [PHYS_LANES-1:0][7:0]    i_lane_errors,

  // Port status
  input  cxs_state_e [NUM_PORTS-1:0]    i_ing_state,
  input  logic [NUM_PORTS-1:0]          i_ing_quarantined,
  input  cxs_state_e [NUM_PORTS-1:0]    i_egr_state,
  input  logic [NUM_PORTS-1:0]          i_egr_quarantined,

  // Event pulses
  input  ing_event_t [NUM_PORTS-1:0]    i_ing_event,
  input  egr_event_t [NUM_PORTS-1:0]    i_egr_event,
  input  tx_event_t                     i_tx_event,
  input  rx_event_t                     i_rx_event,
  input  logic                          i_rx_bad_run,
  input  logic                          i_fatal,

  // FEC mode events, zero in CRC mode
  input  fec_tx_event_t                 i_fec_tx_event,
  input  fec_rx_event_t                 i_fec_rx_event,
  input  logic                          i_mode_mismatch,
  input  logic                          i_lane_run,

  // Configuration and interrupt
  output cfg_t                          o_cfg,
  output logic [15:0]                   o_bad_threshold,
  output logic [SCORE_W-1:0]            o_lane_threshold,
  output logic                          o_irq
);

  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned DATA_LANES  = PHYS_LANES - SPARE_LANES;
  localparam int unsigned MAX_LANES   = 32 * MAP_WORDS;
  localparam int unsigned DROP_W      = $bits(i_ing_event[0].dropped_pkts);
  // verilog_format: on

  // Interrupt sources that the build has
  localparam logic [31:0] IRQ_FEC_MASK = FEC ? ((32'd1 << IRQ_MODE_MISMATCH) |
                                                (32'd1 << IRQ_LANE_CORRECTION)) : '0;
  localparam logic [31:0] IRQ_MASK = 32'h0000_007F | IRQ_FEC_MASK |
                                     (32'((1 << NUM_PORTS) - 1) << IRQ_ING_QUARANTINE) |
                                     (32'((1 << NUM_PORTS) - 1) << IRQ_ING_DATA_PARITY) |
                                     (32'((1 << NUM_PORTS) - 1) << IRQ_ING_PLACEMENT) |
                                     (32'((1 << NUM_PORTS) - 1) << IRQ_ING_GROUP_OVERFLOW) |
                                     (32'((1 << NUM_PORTS) - 1) << IRQ_EGR_QUARANTINE);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // A clear keeps the increment of its own clock
  function automatic logic [LINK_COUNT_W-1:0] link_count_next(logic [LINK_COUNT_W-1:0] count,
                                                              logic inc, logic clear);
    logic [LINK_COUNT_W-1:0] result;
    if (clear) begin
      result = LINK_COUNT_W'(inc);
    end else if (inc && (count != '1)) begin
      result = count + 1'b1;
    end else begin
      result = count;
    end
    return result;
  endfunction

  // REPLAYS of FEC builds, which rises by up to 2 in a clock. The top bits
  // are checked apart from the addition, as in the FEC counters.
  function automatic logic [LINK_COUNT_W-1:0] replay_count_next(logic [LINK_COUNT_W-1:0] count,
                                                                logic [1:0] inc, logic clear);
    logic                    saturate;
    logic [LINK_COUNT_W-1:0] result;
    saturate = (&count[LINK_COUNT_W-1:2]) && (3'(count[1:0]) + 3'(inc) > 3'd3);
    if (clear) begin
      result = LINK_COUNT_W'(inc);
    end else if (saturate) begin
      result = '1;
    end else begin
      result = count + LINK_COUNT_W'(inc);
    end
    return result;
  endfunction

  function automatic logic [PORT_COUNT_W-1:0] port_count_next(logic [PORT_COUNT_W-1:0] count,
                                                              logic [DROP_W-1:0] inc, logic clear);
    logic [PORT_COUNT_W:0] sum;
    logic [PORT_COUNT_W-1:0] result;
    sum = {1'b0, count} + (PORT_COUNT_W + 1)'(inc);
    if (clear) begin
      result = PORT_COUNT_W'(inc);
    end else if (sum[PORT_COUNT_W]) begin
      result = '1;
    end else begin
      result = sum[PORT_COUNT_W-1:0];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  // Every counter and interrupt source is registered once here, because the
  // events come from units spread over the die.
  logic [LINK_COUNTS-1:0]                          link_event_r;
  logic [MAX_STREAMS-1:0][ING_COUNTS-1:0][DROP_W-1:0] ing_event_r;
  logic [MAX_STREAMS-1:0][EGR_COUNTS-1:0]          egr_event_r;
  link_state_e                                     state_r;
  logic                                            active_r;
  logic                                            link_rise_r;
  logic                                            link_fall_r;
  logic                                            fatal_r;
  logic [MAX_STREAMS-1:0]                          ing_quarantined_r;
  logic [MAX_STREAMS-1:0]                          egr_quarantined_r;
  logic [MAX_STREAMS-1:0]                          ing_quarantine_rise_r;
  logic [MAX_STREAMS-1:0]                          egr_quarantine_rise_r;

  logic [LINK_COUNTS-1:0]                          link_event;
  logic [MAX_STREAMS-1:0][ING_COUNTS-1:0][DROP_W-1:0] ing_event;
  logic [MAX_STREAMS-1:0][EGR_COUNTS-1:0]          egr_event;

  always_comb begin
    link_event                      = '0;
    link_event[CNT_CRC_ERRORS]      = i_rx_event.crc_error;
    link_event[CNT_SEQ_ERRORS]      = i_rx_event.seq_error;
    link_event[CNT_DUPLICATES]      = i_rx_event.duplicate;
    link_event[CNT_NAKS_SENT]       = i_rx_event.nak_sent;
    link_event[CNT_NAKS_RECEIVED]   = i_tx_event.nak_received;
    link_event[CNT_REPLAYS]         = i_tx_event.replay_start;
    link_event[CNT_REPLAY_TIMEOUTS] = i_tx_event.timer_expiry;
    link_event[CNT_RETRAINS]        = (i_state == LINK_RETRAIN) && (state_r != LINK_RETRAIN);
    link_event[CNT_LINK_DOWNS]      = (i_state == LINK_DOWN) && (state_r != LINK_DOWN);
    link_event[CNT_BAD_FLIT_RUNS]   = i_rx_bad_run;

    ing_event = '0;
    egr_event = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ing_event[p][CNT_ING_DROPPED]        = i_ing_event[p].dropped_pkts;
      ing_event[p][CNT_ING_DATA_PARITY]    = DROP_W'(i_ing_event[p].parity_data);
      ing_event[p][CNT_ING_CTRL_PARITY]    = DROP_W'(i_ing_event[p].parity_ctrl);
      ing_event[p][CNT_ING_PLACEMENT]      = DROP_W'(i_ing_event[p].placement);
      ing_event[p][CNT_ING_GROUP_OVERFLOW] = DROP_W'(i_ing_event[p].group_overflow);
      egr_event[p][CNT_EGR_CLOSED]         = i_egr_event[p].closed_pkt;
      egr_event[p][CNT_EGR_CTRL_PARITY]    = i_egr_event[p].parity_ctrl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_event_r          <= '0;
      ing_event_r           <= '0;
      egr_event_r           <= '0;
      state_r               <= LINK_DISABLED;
      active_r              <= 1'b0;
      link_rise_r           <= 1'b0;
      link_fall_r           <= 1'b0;
      fatal_r               <= 1'b0;
      ing_quarantined_r     <= '0;
      egr_quarantined_r     <= '0;
      ing_quarantine_rise_r <= '0;
      egr_quarantine_rise_r <= '0;
    end else begin
      link_event_r          <= link_event;
      ing_event_r           <= ing_event;
      egr_event_r           <= egr_event;
      state_r               <= i_state;
      active_r              <= i_link_active;
      link_rise_r           <= i_link_active && !active_r;
      link_fall_r           <= !i_link_active && active_r;
      fatal_r               <= i_fatal;
      ing_quarantined_r     <= MAX_STREAMS'(i_ing_quarantined);
      egr_quarantined_r     <= MAX_STREAMS'(i_egr_quarantined);
      ing_quarantine_rise_r <= MAX_STREAMS'(i_ing_quarantined) & ~ing_quarantined_r;
      egr_quarantine_rise_r <= MAX_STREAMS'(i_egr_quarantined) & ~egr_quarantined_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [3:0]                     addr_block;
  logic [5:0]                     addr_word;
  logic                           aligned;
  logic [$clog2(MAX_STREAMS)-1:0] ing_port;
  logic [2:0]                     ing_index;
  logic [$clog2(MAX_STREAMS)-1:0] egr_port;
  logic [1:0]                     egr_index;
  logic                           hit_link_count;
  logic                           hit_ing_count;
  logic                           hit_egr_count;
  logic                           hit_lane_errors;

  assign addr_block      = i_addr[11:8];
  assign addr_word       = i_addr[7:2];
  assign aligned         = (i_addr[1:0] == 2'd0);
  assign ing_port        = i_addr[6:5];
  assign ing_index       = i_addr[4:2];
  assign egr_port        = i_addr[5:4];
  assign egr_index       = i_addr[3:2];

  assign hit_link_count  = aligned && (addr_block == REG_LINK_COUNT[11:8]) &&
                           (32'(addr_word) < LINK_COUNTS);
  assign hit_ing_count   = aligned && (addr_block == REG_ING_COUNT[11:8]) && !i_addr[7] &&
                           (32'(ing_index) < ING_COUNTS);
  assign hit_egr_count   = aligned && (addr_block == REG_EGR_COUNT[11:8]) && (i_addr[7:6] == 2'd0) &&
                           (32'(egr_index) < EGR_COUNTS);
  assign hit_lane_errors = aligned && (addr_block == REG_LANE_ERRORS[11:8]) && !i_addr[7] &&
                           (32'(addr_word) < LANE_GROUPS);

  // ---------------------------------------------------------------------------
  // Control and configuration registers
  // ---------------------------------------------------------------------------
  logic                                  link_enable_r;
  logic                                  retrain_req_r;
  logic [MAX_STREAMS-1:0]                egr_deact_req_r;
  logic [MAX_STREAMS-1:0]                quarantine_clear_r;
  logic [MAX_STREAMS-1:0]                cont_mode_r;
  logic [MAX_STREAMS-1:0][QUANTUM_W-1:0] quantum_r;
  logic [15:0]                           replay_timeout_r;
  logic [15:0]                           nak_timeout_r;
  logic [7:0]                            retrain_threshold_r;
  logic [15:0]                           prbs_clocks_r;
  logic [19:0]                           train_timeout_r;
  logic [15:0]                           bad_threshold_r;
  logic [31:0]                           irq_status_r;
  logic [31:0]                           irq_enable_r;

  // ---------------------------------------------------------------------------
  // FEC registers
  // ---------------------------------------------------------------------------
  logic        fec_hit;
  logic [31:0] fec_value;
  logic [1:0]  fec_replays;
  logic        fec_mode_mismatch;
  logic        fec_lane_run;

  if (FEC) begin : g_fec
    snz_link_fec_regs #(
      .LANES(DATA_LANES)
    ) u_fec_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_access         (i_access),
      .i_write          (i_write),
      .i_addr           (i_addr),
      .i_wdata          (i_wdata),
      .i_strb           (i_strb),
      .o_hit            (fec_hit),
      .o_rdata          (fec_value),
      .i_tx_event       (i_fec_tx_event),
      .i_rx_event       (i_fec_rx_event),
      .i_mode_mismatch  (i_mode_mismatch),
      .i_lane_run       (i_lane_run),
      .o_replays        (fec_replays),
      .o_mode_mismatch  (fec_mode_mismatch),
      .o_lane_run       (fec_lane_run),
      .o_lane_threshold (o_lane_threshold)
    );

    // REPLAYS is counted from the FEC event
    logic unused_replay_start;

    assign unused_replay_start = i_tx_event.replay_start;
  end else begin : g_no_fec
    assign fec_hit           = 1'b0;
    assign fec_value         = '0;
    assign fec_replays       = '0;
    assign fec_mode_mismatch = 1'b0;
    assign fec_lane_run      = 1'b0;
    assign o_lane_threshold  = '0;

    logic unused_fec_events;

    assign unused_fec_events = ^{i_fec_tx_event, i_fec_rx_event, i_mode_mismatch, i_lane_run};
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [LINK_COUNTS-1:0][LINK_COUNT_W-1:0]                  link_count_r;
  logic [MAX_STREAMS-1:0][ING_COUNTS-1:0][PORT_COUNT_W-1:0]  ing_count_r;
  logic [MAX_STREAMS-1:0][EGR_COUNTS-1:0][PORT_COUNT_W-1:0]  egr_count_r;
  logic                                                      count_write;
  logic [LINK_COUNTS-1:0]                                    link_clear;
  logic [MAX_STREAMS-1:0][ING_COUNTS-1:0]                    ing_clear;
  logic [MAX_STREAMS-1:0][EGR_COUNTS-1:0]                    egr_clear;

  // Any write clears, whatever its data and strobes
  assign count_write = i_access && i_write;

  always_comb begin
    link_clear = '0;
    ing_clear  = '0;
    egr_clear  = '0;
    if (count_write && hit_link_count) begin
      link_clear[addr_word[3:0]] = 1'b1;
    end
    if (count_write && hit_ing_count) begin
      ing_clear[ing_port][ing_index] = 1'b1;
    end
    if (count_write && hit_egr_count) begin
      egr_clear[egr_port][egr_index[0]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_count_r <= '0;
    end else begin
      for (int c = 0; c < LINK_COUNTS; c++) begin
        link_count_r[c] <= link_count_next(link_count_r[c], link_event_r[c], link_clear[c]);
      end
      if (FEC) begin
        link_count_r[CNT_REPLAYS] <=
            replay_count_next(link_count_r[CNT_REPLAYS], fec_replays, link_clear[CNT_REPLAYS]);
      end
    end
  end

  // Counters of ports that the build does not have stay at zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ing_count_r <= '0;
      egr_count_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < ING_COUNTS; c++) begin
          ing_count_r[p][c] <=
              port_count_next(ing_count_r[p][c], ing_event_r[p][c], ing_clear[p][c]);
        end
        for (int c = 0; c < EGR_COUNTS; c++) begin
          egr_count_r[p][c] <=
              port_count_next(egr_count_r[p][c], DROP_W'(egr_event_r[p][c]), egr_clear[p][c]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read values
  // ---------------------------------------------------------------------------
  logic [MAX_LANES-1:0]        tx_map_wide;
  logic [MAX_LANES-1:0]        rx_map_wide;
  logic [MAX_LANES-1:0]        prbs_fail_wide;
  logic [MAX_LANES-1:0][7:0]   lane_errors_wide;
  logic [31:0]                 build_info;
  logic [31:0]                 link_status;
  logic [31:0]                 port_status;

  assign tx_map_wide      = MAX_LANES'(i_tx_fail_map);
  assign rx_map_wide      = MAX_LANES'(i_rx_fail_map);
  assign prbs_fail_wide   = MAX_LANES'(i_prbs_fail);
  assign lane_errors_wide = (8 * MAX_LANES)'(i_lane_errors);

  assign build_info  = {RELEASE_MAJOR, RELEASE_MINOR, 4'd0, 4'(SPARE_LANES), 8'(DATA_LANES), 4'(NUM_PORTS), 2'd0, FEC, SMALL};
  assign link_status = {24'd0, i_rx_aligned, i_retrain, i_link_active, i_link_up, i_state};

  always_comb begin
    port_status = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_status[2*p+:2] = i_ing_state[p];
      port_status[8+2*p+:2] = i_egr_state[p];
      port_status[16+p] = i_ing_quarantined[p];
      port_status[20+p] = i_egr_quarantined[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Read and decode
  // ---------------------------------------------------------------------------
  logic [31:0] read_value;
  logic        writable;
  logic        known;

  always_comb begin
    read_value = '0;
    known      = 1'b1;
    writable   = 1'b0;
    if (hit_link_count) begin
      read_value = link_count_r[addr_word[3:0]];
      writable   = 1'b1;
    end else if (hit_ing_count) begin
      read_value = 32'(ing_count_r[ing_port][ing_index]);
      writable   = 1'b1;
    end else if (hit_egr_count) begin
      read_value = 32'(egr_count_r[egr_port][egr_index[0]]);
      writable   = 1'b1;
    end else if (hit_lane_errors) begin
      read_value = lane_errors_wide[4*addr_word[4:0]+:4];
    end else if (fec_hit) begin
      read_value = fec_value;
      writable   = 1'b1;
    end else begin
      unique case (i_addr)
        REG_ID:                read_value = ID_VALUE;
        REG_BUILD:             read_value = build_info;
        REG_LINK_STATUS:       read_value = link_status;
        REG_PORT_STATUS:       read_value = port_status;
        REG_TX_FAIL_MAP:       read_value = tx_map_wide[31:0];
        REG_TX_FAIL_MAP + 12'h4:   read_value = tx_map_wide[63:32];
        REG_TX_FAIL_MAP + 12'h8:   read_value = tx_map_wide[95:64];
        REG_RX_FAIL_MAP:       read_value = rx_map_wide[31:0];
        REG_RX_FAIL_MAP + 12'h4:   read_value = rx_map_wide[63:32];
        REG_RX_FAIL_MAP + 12'h8:   read_value = rx_map_wide[95:64];
        REG_PRBS_FAIL:         read_value = prbs_fail_wide[31:0];
        REG_PRBS_FAIL + 12'h4:     read_value = prbs_fail_wide[63:32];
        REG_PRBS_FAIL + 12'h8:     read_value = prbs_fail_wide[95:64];
        REG_LINK_CTRL: begin
          read_value = {31'd0, link_enable_r};
          writable   = 1'b1;
        end
        REG_PORT_CTRL: begin
          read_value = {20'd0, cont_mode_r, 4'd0, egr_deact_req_r};
          writable   = 1'b1;
        end
        REG_QUANTUM: begin
          read_value = quantum_r;
          writable   = 1'b1;
        end
        REG_REPLAY_TIMEOUT: begin
          read_value = {16'd0, replay_timeout_r};
          writable   = 1'b1;
        end
        REG_NAK_TIMEOUT: begin
          read_value = {16'd0, nak_timeout_r};
          writable   = 1'b1;
        end
        REG_RETRAIN_THRESHOLD: begin
          read_value = {24'd0, retrain_threshold_r};
          writable   = 1'b1;
        end
        REG_PRBS_CLOCKS: begin
          read_value = {16'd0, prbs_clocks_r};
          writable   = 1'b1;
        end
        REG_TRAIN_TIMEOUT: begin
          read_value = {12'd0, train_timeout_r};
          writable   = 1'b1;
        end
        REG_BAD_FLIT_THRESH: begin
          read_value = {16'd0, bad_threshold_r};
          writable   = 1'b1;
        end
        REG_IRQ_STATUS: begin
          read_value = irq_status_r;
          writable   = 1'b1;
        end
        REG_IRQ_ENABLE: begin
          read_value = irq_enable_r;
          writable   = 1'b1;
        end
        default: begin
          known = 1'b0;
        end
      endcase
    end
  end

  // Unknown addresses and writes to read-only registers are refused
  logic        refuse;
  logic        write;
  logic [31:0] merged;

  assign refuse = !known || (i_write && !writable);
  assign write  = i_access && i_write && !refuse;
  assign merged = merge(read_value, i_wdata, i_strb);

  // Read data and error are data registers, loaded by every access
  always_ff @(posedge i_clk) begin
    if (i_access) begin
      o_rdata <= refuse ? '0 : read_value;
      o_error <= refuse;
    end
  end

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_enable_r       <= 1'b1;
      retrain_req_r       <= 1'b0;
      egr_deact_req_r     <= '0;
      quarantine_clear_r  <= '0;
      cont_mode_r         <= '0;
      quantum_r           <= {MAX_STREAMS{QUANTUM_RESET}};
      replay_timeout_r    <= REPLAY_TIMEOUT_RESET;
      nak_timeout_r       <= NAK_TIMEOUT_RESET;
      retrain_threshold_r <= RETRAIN_THRESH_RESET;
      prbs_clocks_r       <= PRBS_CLOCKS_RESET;
      train_timeout_r     <= TRAIN_TIMEOUT_RESET;
      bad_threshold_r     <= BAD_FLIT_THRESH_RESET;
      irq_enable_r        <= '0;
    end else begin
      retrain_req_r      <= 1'b0;
      quarantine_clear_r <= '0;
      if (write) begin
        unique case (i_addr)
          REG_LINK_CTRL: begin
            link_enable_r <= merged[0];
            retrain_req_r <= i_strb[0] && i_wdata[1];
          end
          REG_PORT_CTRL: begin
            egr_deact_req_r    <= merged[3:0];
            cont_mode_r        <= merged[11:8];
            quarantine_clear_r <= i_strb[0] ? i_wdata[7:4] : 4'h0;
          end
          REG_QUANTUM:           quantum_r           <= merged;
          REG_REPLAY_TIMEOUT:    replay_timeout_r    <= merged[15:0];
          REG_NAK_TIMEOUT:       nak_timeout_r       <= merged[15:0];
          REG_RETRAIN_THRESHOLD: retrain_threshold_r <= merged[7:0];
          REG_PRBS_CLOCKS:       prbs_clocks_r       <= merged[15:0];
          REG_TRAIN_TIMEOUT:     train_timeout_r     <= merged[19:0];
          REG_BAD_FLIT_THRESH:   bad_threshold_r     <= merged[15:0];
          REG_IRQ_ENABLE:        irq_enable_r        <= merged & IRQ_MASK;
          default: begin
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [31:0] irq_set;
  logic [31:0] irq_clear;
  logic [31:0] irq_status_nxt;
  logic [31:0] irq_enable_nxt;
  logic        irq_r;

  always_comb begin
    irq_set                     = '0;
    irq_set[IRQ_LINK_UP]        = link_rise_r;
    irq_set[IRQ_LINK_DOWN]      = link_fall_r;
    irq_set[IRQ_RETRAIN]        = link_event_r[CNT_RETRAINS];
    irq_set[IRQ_FATAL]          = fatal_r;
    irq_set[IRQ_CRC_ERROR]      = link_event_r[CNT_CRC_ERRORS];
    irq_set[IRQ_REPLAY_TIMEOUT] = link_event_r[CNT_REPLAY_TIMEOUTS];
    irq_set[IRQ_BAD_FLIT_RUN]   = link_event_r[CNT_BAD_FLIT_RUNS];

    // FEC builds only
    irq_set[IRQ_MODE_MISMATCH]   = fec_mode_mismatch;
    irq_set[IRQ_LANE_CORRECTION] = fec_lane_run;

    for (int p = 0; p < NUM_PORTS; p++) begin
      irq_set[IRQ_ING_QUARANTINE+p]     = ing_quarantine_rise_r[p];
      irq_set[IRQ_ING_DATA_PARITY+p]    = ing_event_r[p][CNT_ING_DATA_PARITY][0];
      irq_set[IRQ_ING_PLACEMENT+p]      = ing_event_r[p][CNT_ING_PLACEMENT][0];
      irq_set[IRQ_ING_GROUP_OVERFLOW+p] = ing_event_r[p][CNT_ING_GROUP_OVERFLOW][0];
      irq_set[IRQ_EGR_QUARANTINE+p]     = egr_quarantine_rise_r[p];
    end
  end

  // A source that fires in the clock of a W1C write stays set
  assign irq_clear      = (write && (i_addr == REG_IRQ_STATUS)) ? (i_wdata & strb_mask(i_strb)) : '0;
  assign irq_status_nxt = ((irq_status_r & ~irq_clear) | irq_set) & IRQ_MASK;
  assign irq_enable_nxt = (write && (i_addr == REG_IRQ_ENABLE)) ? (merged & IRQ_MASK) : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  always_comb begin
    o_cfg                   = '0;
    o_cfg.link_enable       = link_enable_r;
    o_cfg.retrain_req       = retrain_req_r;
    o_cfg.egr_deact_req     = egr_deact_req_r;
    o_cfg.quarantine_clear  = quarantine_clear_r;
    o_cfg.cont_mode         = cont_mode_r;
    o_cfg.quantum           = quantum_r;
    o_cfg.replay_timeout    = replay_timeout_r;
    o_cfg.nak_timeout       = nak_timeout_r;
    o_cfg.retrain_threshold = retrain_threshold_r;
    o_cfg.prbs_clocks       = prbs_clocks_r;
    o_cfg.train_timeout     = train_timeout_r;
  end

  assign o_bad_threshold = bad_threshold_r;

  // Data flits are not counted, and fatal errors arrive merged on i_fatal
  logic unused_events;

  assign unused_events = ^{i_tx_event.data_flit, i_tx_event.no_progress, i_rx_event.fatal};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_regs_retrain_pulse_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retrain_req_r |=> !retrain_req_r);

  snz_regs_clear_pulse_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (quarantine_clear_r != '0) |=> (quarantine_clear_r == '0));

  snz_regs_irq_level_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq == |(irq_status_r & irq_enable_r));

  snz_regs_irq_mask_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((irq_status_r | irq_enable_r) & ~IRQ_MASK) == '0);

  snz_regs_irq_set_wins_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (irq_set != '0) |=> ((irq_status_r & $past(irq_set)) == $past(irq_set)));

  snz_regs_bad_run_irq_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    link_event_r[CNT_BAD_FLIT_RUNS] |=> irq_status_r[IRQ_BAD_FLIT_RUN]);

  snz_regs_bad_threshold_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write && (i_addr == REG_BAD_FLIT_THRESH) |=> (o_bad_threshold == $past(merged[15:0])));

  // Quarantine interrupts follow the status, not the control-error count
  snz_regs_quarantine_irq_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ing_quarantine_rise_r != '0) || (egr_quarantine_rise_r != '0)
    |=> ((irq_status_r >> IRQ_ING_QUARANTINE) & 32'(MAX_STREAMS'($past(ing_quarantine_rise_r))))
        == 32'(MAX_STREAMS'($past(ing_quarantine_rise_r)))
     && ((irq_status_r >> IRQ_EGR_QUARANTINE) & 32'(MAX_STREAMS'($past(egr_quarantine_rise_r))))
        == 32'(MAX_STREAMS'($past(egr_quarantine_rise_r))));

  snz_regs_one_clear_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({link_clear, ing_clear, egr_clear}));

  for (genvar c = 0; c < LINK_COUNTS; c++) begin : g_link_count_a
    // REPLAYS of FEC builds adds up to 2 and is checked below
    if (!FEC || (c != CNT_REPLAYS)) begin : g_single
      // Cleared to the increment of the clearing clock
      snz_regs_link_clear_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_clear[c] |=> (link_count_r[c] == LINK_COUNT_W'($past(link_event_r[c]))));

      // Otherwise counts every event until it saturates
      snz_regs_link_count_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !link_clear[c] && (link_count_r[c] != '1) |=>
          (link_count_r[c] == $past(link_count_r[c]) + LINK_COUNT_W'($past(link_event_r[c]))));

      snz_regs_link_saturate_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !link_clear[c] && (link_count_r[c] == '1) |=> (link_count_r[c] == '1));
    end
  end

  if (FEC) begin : g_replays_a
    snz_regs_replays_clear_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_clear[CNT_REPLAYS] |=> (link_count_r[CNT_REPLAYS] == LINK_COUNT_W'($past(fec_replays))));

    snz_regs_replays_count_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !link_clear[CNT_REPLAYS] |=>
        (33'(link_count_r[CNT_REPLAYS])
         == ((33'($past(link_count_r[CNT_REPLAYS])) + 33'($past(fec_replays)) > 33'(32'hFFFF_FFFF))
             ? 33'(32'hFFFF_FFFF)
             : 33'($past(link_count_r[CNT_REPLAYS])) + 33'($past(fec_replays)))));

    snz_regs_fec_irq_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fec_mode_mismatch || fec_lane_run
      |=> (!$past(fec_mode_mismatch) || irq_status_r[IRQ_MODE_MISMATCH])
       && (!$past(fec_lane_run) || irq_status_r[IRQ_LANE_CORRECTION]));

    snz_regs_fec_one_hit_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fec_hit |-> !hit_link_count && !hit_ing_count && !hit_egr_count && !hit_lane_errors);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_count_a
    for (genvar c = 0; c < ING_COUNTS; c++) begin : g_ing
      snz_regs_ing_clear_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ing_clear[p][c] |=> (ing_count_r[p][c] == PORT_COUNT_W'($past(ing_event_r[p][c]))));

      snz_regs_ing_monotonic_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !ing_clear[p][c] |=> (ing_count_r[p][c] >= $past(ing_count_r[p][c])));

      snz_regs_ing_exact_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !ing_clear[p][c] && (ing_count_r[p][c] < PORT_COUNT_W'(2 ** PORT_COUNT_W - 2 ** DROP_W)) |=>
          (ing_count_r[p][c] == $past(ing_count_r[p][c]) + PORT_COUNT_W'($past(ing_event_r[p][c]))));
    end

    for (genvar c = 0; c < EGR_COUNTS; c++) begin : g_egr
      snz_regs_egr_clear_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        egr_clear[p][c] |=> (egr_count_r[p][c] == PORT_COUNT_W'($past(egr_event_r[p][c]))));

      snz_regs_egr_monotonic_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !egr_clear[p][c] |=> (egr_count_r[p][c] >= $past(egr_count_r[p][c])));
      // verilog_format: on
    end
  end
`endif

endmodule
