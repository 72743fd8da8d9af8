// =============================================================================
// snz_link_fsm.sv
// Link training, retrain and link-down state machine
// =============================================================================

module snz_link_fsm
  import snz_pkg::*;
  import snz_link_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 4,
  parameter int unsigned PHYS_LANES  = 68,
  parameter int unsigned SPARE_LANES = 4,
  parameter int unsigned POOL_SLOTS  = 1024,
  parameter bit          FEC         = 1'b0
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Configuration and events
  input  logic                                 i_enable,
  input  logic                                 i_retrain_req,
  input  logic [7:0]                           i_retrain_threshold,
  input  logic                                 i_replay_start,
  input  logic                                 i_replay_no_progress,
  input  logic                                 i_rx_bad_run,
  input  logic                                 i_rx_synced,
  input  logic [15:0]                          i_prbs_clocks,
  input  logic [19:0]                          i_train_timeout,
  input  logic                                 i_fatal,

  // Sideband messages
  output logic                                 o_tx_req,
  output sb_msg_t                              o_tx_msg,
  input  logic                                 i_tx_take,
  input  logic                                 i_rx_valid,
  input  sb_msg_t                              i_rx_msg,
  output logic                                 o_mode_mismatch,

  // Lane unit
  output lane_mode_e                           o_tx_mode,
  output lane_mode_e                           o_rx_mode,
  output logic [PHYS_LANES-1:0]                o_tx_fail_map,
  output logic [PHYS_LANES-1:0]                o_rx_fail_map,
  input  logic [PHYS_LANES-1:0]                i_rx_prbs_fail,
  input  logic                                 i_rx_aligned,

  // Link state
  output link_state_e                          o_state,
  output logic                                 o_link_up,
  output logic                                 o_link_active,
  output logic                                 o_retrain,
  output logic                                 o_tx_retrain,
  output logic                                 o_credit_init,
  output logic [MAX_STREAMS-1:0][FREED_W-1:0]  o_far_pool
);

  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned TIMER_W      = 20;
  localparam int unsigned DOWN_CLOCKS  = 64;
  localparam int unsigned MAP_CHECK_AT = 3;
  localparam int unsigned PRBS_MIN     = 64;
  localparam int unsigned GROUPS       = (PHYS_LANES + 7) / 8;
  localparam int unsigned POOL_FIELD_W = 16;
  localparam int unsigned DRAIN_CLOCKS = 16;
  localparam int unsigned DRAIN_W      = $clog2(DRAIN_CLOCKS + 1);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  link_state_e                        state_r;
  link_state_e                        step_r;
  link_state_e                        step;
  logic [7:0]                         my_tag_r;
  logic [7:0]                         far_tag_r;
  logic                               far_tag_valid_r;
  logic                               full_r;
  logic                               round_r;
  logic [LEVEL_W-1:0]                 far_level_r;
  logic [LEVEL_W-1:0]                 far_ack_r;
  logic [TIMER_W-1:0]                 timer_r;
  logic [PHYS_LANES-1:0]              my_map_r;
  logic [PHYS_LANES-1:0]              far_map_r;
  logic [PHYS_LANES-1:0]              tx_map_r;
  logic [PHYS_LANES-1:0]              rx_map_r;
  logic [MAX_STREAMS-1:0][FREED_W-1:0] far_pool_r;
  logic                               credit_init_r;
  logic                               map_over_r;
  logic [7:0]                         stall_count_r;
  logic [LEVEL_W-1:0]                 ack_sent_r;
  logic                               retrain_pending_r;
  link_state_e                        state_nxt;
  link_state_e                        step_nxt;
  logic                               link_up_r;
  logic                               link_active_r;
  logic                               retrain_r;
  logic                               tx_retrain_r;
  logic [DRAIN_W-1:0]                 drain_r;
  lane_mode_e                         tx_mode_r;
  lane_mode_e                         rx_mode_r;

  // Training step, which inside RETRAIN is held in step_r
  assign step = (state_r == LINK_RETRAIN) ? step_r : state_r;

  // ---------------------------------------------------------------------------
  // Own message
  // ---------------------------------------------------------------------------
  msg_kind_e                 my_kind;
  logic                      my_done;
  logic [8*PAYLOAD_BYTES-1:0] my_payload;
  logic [LEVEL_W-1:0]        target;
  logic                      step_complete;
  logic                      timed_out;
  logic                      far_in_round;
  logic                      tx_drained;

  // The far side has sent a message of this retrain round
  assign far_in_round = (far_level_r >= msg_level(MSG_RETRAIN, 1'b0));
  assign tx_drained   = (drain_r == DRAIN_W'(DRAIN_CLOCKS));

  always_comb begin
    my_kind    = MSG_NONE;
    my_done    = 1'b1;
    my_payload = '0;
    unique case (step)
      LINK_HANDSHAKE: begin
        my_kind = (state_r == LINK_RETRAIN) ? MSG_RETRAIN : MSG_HELLO;
        my_done = (state_r == LINK_RETRAIN) ? tx_drained : far_tag_valid_r;
      end
      LINK_PRBS: begin
        my_kind = MSG_PRBS;
        my_done = (timer_r >= TIMER_W'(i_prbs_clocks)) && (timer_r >= TIMER_W'(PRBS_MIN));
      end
      LINK_MAP_XCHG: begin
        my_kind    = MSG_LANE_MAP;
        my_payload = (8*PAYLOAD_BYTES)'(my_map_r);
      end
      LINK_ALIGN: begin
        my_kind = MSG_ALIGN;
        my_done = i_rx_aligned;
      end
      LINK_CREDIT_INIT: begin
        my_kind = MSG_CREDIT;
        for (int s = 0; s < MAX_STREAMS; s++) begin
          if (s < NUM_PORTS) begin
            my_payload[POOL_FIELD_W*s+:POOL_FIELD_W] = POOL_FIELD_W'(POOL_SLOTS);
          end
        end
      end
      LINK_ACTIVE: begin
        my_kind = MSG_CREDIT_ACK;
      end
      default: begin
      end
    endcase
  end

  assign target        = msg_level(my_kind, 1'b1);
  assign step_complete = my_done && (far_level_r >= target) && (far_ack_r >= target);
  assign timed_out     = (timer_r >= i_train_timeout);

  // ACTIVE sends until the far side has been seen in ACTIVE, has seen this
  // side there, and has been sent that this side saw it. Without the last
  // condition a side can stop while the far side still waits for that news.
  always_comb begin
    unique case (state_r)
      LINK_HANDSHAKE,
      LINK_PRBS,
      LINK_MAP_XCHG,
      LINK_ALIGN,
      LINK_CREDIT_INIT,
      LINK_RETRAIN:     o_tx_req = 1'b1;
      LINK_ACTIVE:      o_tx_req = !step_complete || (ack_sent_r < target);
      default:          o_tx_req = 1'b0;
    endcase
  end

  always_comb begin
    o_tx_msg             = '0;
    o_tx_msg.kind        = my_kind;
    o_tx_msg.flags.done  = my_done;
    o_tx_msg.flags.full  = full_r;
    o_tx_msg.flags.round = round_r;
    o_tx_msg.tag         = my_tag_r;
    o_tx_msg.echo        = far_tag_valid_r ? far_tag_r : 8'h00;
    o_tx_msg.ack         = 8'(far_level_r);
    o_tx_msg.payload     = my_payload;

    o_tx_msg.flags.upper[FLAG_FEC] = FEC;
  end

  // ---------------------------------------------------------------------------
  // Far message classification
  // ---------------------------------------------------------------------------
  logic               rx_hello;
  logic               session_ok;
  logic               accept;
  logic               far_restart;
  logic               retrain_in;
  logic               hello_new;
  logic               hello_echo;
  logic               hello_restart;
  logic [LEVEL_W-1:0] rx_level;
  logic [LEVEL_W-1:0] rx_ack;
  logic               up_state;
  logic               train_state;
  logic               mode_mismatch;

  assign rx_level    = msg_level(i_rx_msg.kind, i_rx_msg.flags.done);
  assign rx_ack      = i_rx_msg.ack[LEVEL_W-1:0];
  assign rx_hello    = i_rx_valid && (i_rx_msg.kind == MSG_HELLO);
  assign session_ok  = far_tag_valid_r && (i_rx_msg.tag == far_tag_r) && (i_rx_msg.echo == my_tag_r);
  assign accept      = i_rx_valid && !rx_hello && session_ok
                    && (i_rx_msg.flags.full == full_r) && (i_rx_msg.flags.round == round_r);
  assign retrain_in  = i_rx_valid && (i_rx_msg.kind == MSG_RETRAIN) && session_ok
                    && !i_rx_msg.flags.full && (i_rx_msg.flags.round != round_r);
  assign hello_new   = !far_tag_valid_r || (i_rx_msg.tag != far_tag_r);
  assign hello_echo  = (i_rx_msg.echo == my_tag_r) && i_rx_msg.flags.full;

  assign up_state    = (state_r == LINK_CREDIT_INIT) || (state_r == LINK_ACTIVE)
                    || (state_r == LINK_RETRAIN);
  assign train_state = (state_r == LINK_PRBS) || (state_r == LINK_MAP_XCHG)
                    || (state_r == LINK_ALIGN);

  // A handshake while up, or one during training that has a new tag or does
  // not echo the local tag, means the far adapter started over. The echo
  // catches a core reset, which gives the far side its old tag again.
  assign hello_restart = hello_new || (i_rx_msg.echo != my_tag_r);
  assign far_restart   = rx_hello && (up_state || (train_state && hello_restart));

  // A FEC build takes no HELLO of the other mode and goes down instead
  assign mode_mismatch = FEC && (state_r == LINK_HANDSHAKE) && rx_hello
                      && !i_rx_msg.flags.upper[FLAG_FEC];

  // ---------------------------------------------------------------------------
  // Lane map check
  // ---------------------------------------------------------------------------
  // Two registered stages count the failing lanes of the applied maps. The
  // maps settle on entering ALIGN, and the result is used from MAP_CHECK_AT
  // clocks into that step.
  logic [GROUPS-1:0][3:0] tx_group_r;
  logic [GROUPS-1:0][3:0] rx_group_r;
  logic [8*GROUPS-1:0]    tx_padded;
  logic [8*GROUPS-1:0]    rx_padded;
  logic [7:0]             tx_sum;
  logic [7:0]             rx_sum;

  assign tx_padded = (8*GROUPS)'(tx_map_r);
  assign rx_padded = (8*GROUPS)'(rx_map_r);

  always_comb begin
    tx_sum = '0;
    rx_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      tx_sum = tx_sum + 8'(tx_group_r[g]);
      rx_sum = rx_sum + 8'(rx_group_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_group_r <= '0;
      rx_group_r <= '0;
      map_over_r <= 1'b0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        tx_group_r[g] <= 4'($countones(tx_padded[8*g+:8]));
        rx_group_r[g] <= 4'($countones(rx_padded[8*g+:8]));
      end
      map_over_r <= (tx_sum > 8'(SPARE_LANES)) || (rx_sum > 8'(SPARE_LANES));
    end
  end

  // ---------------------------------------------------------------------------
  // Retrain triggers
  // ---------------------------------------------------------------------------
  // A request waits in ACTIVE until the far side has been seen there, so that
  // the far side never gets a RETRAIN message while still in CREDIT_INIT.
  logic stall_hit;
  logic no_good_flit;
  logic retrain_want;
  logic far_active;
  logic go_down;
  logic go_retrain;

  assign stall_hit    = (i_retrain_threshold != '0) && (stall_count_r >= i_retrain_threshold);
  assign no_good_flit = (state_r == LINK_ACTIVE) && !i_rx_synced && timed_out;
  assign retrain_want = retrain_pending_r || i_retrain_req || stall_hit || i_rx_bad_run || no_good_flit;
  assign far_active   = (far_level_r >= msg_level(MSG_CREDIT_ACK, 1'b1));
  assign go_down      = far_restart || i_fatal;
  assign go_retrain   = retrain_in || (retrain_want && far_active);

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic map_fail;
  logic train_fail;
  logic retrain_fail;
  logic leave_down;

  assign map_fail     = map_over_r && (timer_r >= TIMER_W'(MAP_CHECK_AT));
  assign train_fail   = far_restart || timed_out || (up_state && i_fatal)
                     || ((state_r == LINK_ALIGN) && map_fail);
  assign retrain_fail = far_restart || timed_out || i_fatal || ((step_r == LINK_ALIGN) && map_fail);
  assign leave_down   = (state_r == LINK_DISABLED) || (timer_r >= TIMER_W'(DOWN_CLOCKS));

  always_comb begin
    state_nxt = state_r;
    step_nxt  = step_r;
    if (!i_enable) begin
      state_nxt = LINK_DISABLED;
    end else begin
      unique case (state_r)
        LINK_DISABLED, LINK_DOWN: begin
          if (leave_down) begin
            state_nxt = LINK_HANDSHAKE;
          end
        end

        LINK_HANDSHAKE: begin
          if (mode_mismatch) begin
            state_nxt = LINK_DOWN;
          end else if (step_complete) begin
            state_nxt = LINK_PRBS;
          end
        end

        LINK_PRBS, LINK_MAP_XCHG, LINK_ALIGN, LINK_CREDIT_INIT: begin
          if (train_fail) begin
            state_nxt = LINK_DOWN;
          end else if (step_complete) begin
            unique case (state_r)
              LINK_PRBS:     state_nxt = LINK_MAP_XCHG;
              LINK_MAP_XCHG: state_nxt = LINK_ALIGN;
              LINK_ALIGN:    state_nxt = LINK_CREDIT_INIT;
              default:       state_nxt = LINK_ACTIVE;
            endcase
          end
        end

        LINK_ACTIVE: begin
          if (go_down) begin
            state_nxt = LINK_DOWN;
          end else if (go_retrain) begin
            state_nxt = LINK_RETRAIN;
            step_nxt  = LINK_HANDSHAKE;
          end
        end

        LINK_RETRAIN: begin
          if (retrain_fail) begin
            state_nxt = LINK_DOWN;
          end else if (step_complete) begin
            unique case (step_r)
              LINK_HANDSHAKE: step_nxt = LINK_PRBS;
              LINK_PRBS:      step_nxt = LINK_MAP_XCHG;
              LINK_MAP_XCHG:  step_nxt = LINK_ALIGN;
              default:        state_nxt = LINK_ACTIVE;
            endcase
          end
        end

        default: begin
          state_nxt = LINK_DOWN;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------
  function automatic logic [7:0] next_tag(logic [7:0] tag);
    return (tag == 8'hFF) ? 8'h01 : tag + 8'h01;
  endfunction

  function automatic logic [LEVEL_W-1:0] level_max(logic [LEVEL_W-1:0] a, logic [LEVEL_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= LINK_DISABLED;
      step_r            <= LINK_HANDSHAKE;
      my_tag_r          <= '0;
      far_tag_r         <= '0;
      far_tag_valid_r   <= 1'b0;
      full_r            <= 1'b1;
      round_r           <= 1'b0;
      far_level_r       <= '0;
      far_ack_r         <= '0;
      timer_r           <= '0;
      my_map_r          <= '0;
      far_map_r         <= '0;
      tx_map_r          <= '0;
      rx_map_r          <= '0;
      far_pool_r        <= '0;
      credit_init_r     <= 1'b0;
      stall_count_r     <= '0;
      retrain_pending_r <= 1'b0;
      ack_sent_r        <= '0;
    end else begin
      state_r       <= state_nxt;
      step_r        <= step_nxt;
      credit_init_r <= 1'b0;
      if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end

      // Replays without acknowledge progress, counted only in ACTIVE
      if (state_r != LINK_ACTIVE) begin
        stall_count_r <= '0;
      end else if (i_replay_start && !i_replay_no_progress) begin
        stall_count_r <= 8'd1;
      end else if (i_replay_start && (stall_count_r < i_retrain_threshold)) begin
        stall_count_r <= stall_count_r + 8'd1;
      end

      // Acknowledge level sent in ACTIVE
      if (state_r != LINK_ACTIVE) begin
        ack_sent_r <= '0;
      end else if (i_tx_take) begin
        ack_sent_r <= far_level_r;
      end

      // A request is kept only while ACTIVE lasts
      retrain_pending_r <= (state_r == LINK_ACTIVE) && retrain_want;

      // Far progress within the session
      if (accept) begin
        far_level_r <= level_max(far_level_r, rx_level);
        far_ack_r   <= level_max(far_ack_r, rx_ack);
        if (i_rx_msg.kind == MSG_LANE_MAP) begin
          far_map_r <= i_rx_msg.payload[PHYS_LANES-1:0];
        end
        if (i_rx_msg.kind == MSG_CREDIT) begin
          for (int s = 0; s < MAX_STREAMS; s++) begin
            far_pool_r[s] <= i_rx_msg.payload[POOL_FIELD_W*s+:FREED_W];
          end
        end
      end

      // Handshake latches the far tag and restarts progress on a new one
      if ((state_r == LINK_HANDSHAKE) && rx_hello && !mode_mismatch) begin
        far_tag_r       <= i_rx_msg.tag;
        far_tag_valid_r <= 1'b1;
        if (hello_new) begin
          far_level_r <= hello_echo ? rx_level : '0;
          far_ack_r   <= hello_echo ? rx_ack : '0;
        end else if (hello_echo) begin
          far_level_r <= level_max(far_level_r, rx_level);
          far_ack_r   <= level_max(far_ack_r, rx_ack);
        end
      end

      if (i_enable) begin
        unique case (state_r)
          LINK_DISABLED, LINK_DOWN: begin
            if (leave_down) begin
              my_tag_r        <= next_tag(my_tag_r);
              far_tag_valid_r <= 1'b0;
              full_r          <= 1'b1;
              round_r         <= 1'b0;
              far_level_r     <= '0;
              far_ack_r       <= '0;
              my_map_r        <= '0;
              far_map_r       <= '0;
              tx_map_r        <= '0;
              rx_map_r        <= '0;
              timer_r         <= '0;
            end
          end

          LINK_HANDSHAKE: begin
            if (step_complete || mode_mismatch) begin
              timer_r <= '0;
            end
          end

          LINK_PRBS, LINK_MAP_XCHG, LINK_ALIGN, LINK_CREDIT_INIT: begin
            if (train_fail) begin
              timer_r <= '0;
            end else if (step_complete) begin
              timer_r <= '0;
              unique case (state_r)
                LINK_PRBS: begin
                  my_map_r <= i_rx_prbs_fail;
                end
                LINK_MAP_XCHG: begin
                  tx_map_r <= far_map_r;
                  rx_map_r <= my_map_r;
                end
                LINK_ALIGN: begin
                end
                default: begin
                  credit_init_r <= 1'b1;
                end
              endcase
            end
          end

          LINK_ACTIVE: begin
            if (go_down) begin
              timer_r           <= '0;
              retrain_pending_r <= 1'b0;
            end else if (go_retrain) begin
              // The requester moves to the next round, and the far side
              // follows the round of its request.
              full_r            <= 1'b0;
              round_r           <= retrain_in ? i_rx_msg.flags.round : !round_r;
              far_level_r       <= retrain_in ? rx_level : '0;
              far_ack_r         <= retrain_in ? rx_ack : '0;
              timer_r           <= '0;
              stall_count_r     <= '0;
              retrain_pending_r <= 1'b0;
            end
          end

          LINK_RETRAIN: begin
            if (retrain_fail) begin
              timer_r <= '0;
            end else if (step_complete) begin
              timer_r <= '0;
              unique case (step_r)
                LINK_PRBS: begin
                  my_map_r <= i_rx_prbs_fail;
                end
                LINK_MAP_XCHG: begin
                  tx_map_r <= far_map_r;
                  rx_map_r <= my_map_r;
                end
                default: begin
                end
              endcase
            end
          end

          default: begin
            timer_r <= '0;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane modes
  // ---------------------------------------------------------------------------
  // The retrain request step keeps the lanes in DATA until both sides agree.
  // The receiver stops checking once its map is latched, while the far
  // receiver may still be checking this transmitter.
  link_state_e step_after;
  lane_mode_e  tx_mode_nxt;
  lane_mode_e  rx_mode_nxt;
  logic        tx_retrain_nxt;

  assign step_after = (state_nxt == LINK_RETRAIN) ? step_nxt : state_nxt;

  always_comb begin
    unique case (step_after)
      LINK_PRBS: begin
        tx_mode_nxt = LANE_PRBS;
        rx_mode_nxt = LANE_PRBS;
      end
      LINK_MAP_XCHG: begin
        tx_mode_nxt = LANE_PRBS;
        rx_mode_nxt = LANE_OFF;
      end
      LINK_ALIGN: begin
        tx_mode_nxt = LANE_ALIGN;
        rx_mode_nxt = LANE_ALIGN;
      end
      LINK_CREDIT_INIT, LINK_ACTIVE: begin
        tx_mode_nxt = LANE_DATA;
        rx_mode_nxt = LANE_DATA;
      end
      default: begin
        tx_mode_nxt = (state_nxt == LINK_RETRAIN) ? LANE_DATA : LANE_OFF;
        rx_mode_nxt = (state_nxt == LINK_RETRAIN) ? LANE_DATA : LANE_OFF;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Transmit link layer hold
  // ---------------------------------------------------------------------------
  // The far receiver counts bad flits until it enters RETRAIN, so flits keep
  // flowing in the request step until the far side is seen in the new round.
  // The lanes then stay in DATA for DRAIN_CLOCKS, which covers the link
  // layer and gearbox flits still on their way to the lanes.
  assign tx_retrain_nxt = (state_nxt == LINK_RETRAIN)
                       && (((state_r == LINK_ACTIVE) && retrain_in)
                           || ((state_r == LINK_RETRAIN) && far_in_round));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else if (!tx_retrain_r) begin
      drain_r <= '0;
    end else if (!tx_drained) begin
      drain_r <= drain_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // Decoded from the next state, so they change in the same clock as state_r
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r     <= 1'b0;
      link_active_r <= 1'b0;
      retrain_r     <= 1'b0;
      tx_retrain_r  <= 1'b0;
      tx_mode_r     <= LANE_OFF;
      rx_mode_r     <= LANE_OFF;
    end else begin
      link_up_r     <= (state_nxt == LINK_CREDIT_INIT) || (state_nxt == LINK_ACTIVE)
                    || (state_nxt == LINK_RETRAIN);
      link_active_r <= (state_nxt == LINK_ACTIVE) || (state_nxt == LINK_RETRAIN);
      retrain_r     <= (state_nxt == LINK_RETRAIN);
      tx_retrain_r  <= tx_retrain_nxt;
      tx_mode_r     <= tx_mode_nxt;
      rx_mode_r     <= rx_mode_nxt;
    end
  end

  assign o_state         = state_r;
  assign o_link_up       = link_up_r;
  assign o_link_active   = link_active_r;
  assign o_retrain       = retrain_r;
  assign o_tx_retrain    = tx_retrain_r;
  assign o_tx_mode       = tx_mode_r;
  assign o_rx_mode       = rx_mode_r;
  assign o_credit_init   = credit_init_r;
  assign o_far_pool      = far_pool_r;
  assign o_mode_mismatch = mode_mismatch;
  assign o_tx_fail_map   = tx_map_r;
  assign o_rx_fail_map   = rx_map_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic legal_move(link_state_e from, link_state_e to);
    if (to == LINK_DISABLED) begin
      return 1'b1;
    end
    unique case (from)
      LINK_DISABLED:    return to == LINK_HANDSHAKE;
      LINK_HANDSHAKE:   return to == LINK_PRBS || (FEC && to == LINK_DOWN);
      LINK_PRBS:        return to == LINK_MAP_XCHG || to == LINK_DOWN;
      LINK_MAP_XCHG:    return to == LINK_ALIGN || to == LINK_DOWN;
      LINK_ALIGN:       return to == LINK_CREDIT_INIT || to == LINK_DOWN;
      LINK_CREDIT_INIT: return to == LINK_ACTIVE || to == LINK_DOWN;
      LINK_ACTIVE:      return to == LINK_RETRAIN || to == LINK_DOWN;
      LINK_RETRAIN:     return to == LINK_ACTIVE || to == LINK_DOWN;
      LINK_DOWN:        return to == LINK_HANDSHAKE;
      default:          return 1'b0;
    endcase
  endfunction

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_fsm_legal_transition: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (state_r != $past(state_r)) |-> legal_move($past(state_r), state_r));

  snz_fsm_credit_init_on_active: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && o_credit_init
    |-> (state_r == LINK_ACTIVE) && ($past(state_r) == LINK_CREDIT_INIT));

  snz_fsm_credit_init_before_active: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (state_r == LINK_ACTIVE) && ($past(state_r) == LINK_CREDIT_INIT)
    |-> o_credit_init);

  snz_fsm_active_is_up: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_active |-> o_link_up);

  snz_fsm_map_stable_in_data: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_mode == LANE_DATA) && $past(i_rst_n && (o_tx_mode == LANE_DATA)) |-> $stable(tx_map_r));

  // Link down wins over every retrain request
  snz_fsm_down_wins: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_ACTIVE) && i_enable && go_down |=> (state_r == LINK_DOWN));

  snz_fsm_retrain_cause: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (state_r == LINK_RETRAIN) && ($past(state_r) == LINK_ACTIVE)
    |-> $past(go_retrain) && !$past(go_down));

  snz_fsm_retrain_far_active: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_ACTIVE) && !retrain_in && !far_active |=> (state_r != LINK_RETRAIN));

  snz_fsm_stall_retrain: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_ACTIVE) && i_enable && stall_hit && far_active && !go_down
    |=> (state_r == LINK_RETRAIN));

  // Entering retrain starts a new no-progress count
  snz_fsm_stall_clear: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_RETRAIN) |-> (stall_count_r == '0));

  // Receiver health requests act like a register request
  snz_fsm_bad_run_retrain: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_ACTIVE) && i_enable && i_rx_bad_run && far_active && !go_down
    |=> (state_r == LINK_RETRAIN));

  snz_fsm_bad_run_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_ACTIVE) && i_enable && i_rx_bad_run && !go_retrain && !go_down
    |=> retrain_pending_r);

  snz_fsm_no_good_retrain: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_ACTIVE) && i_enable && !i_rx_synced && timed_out && far_active && !go_down
    |=> (state_r == LINK_RETRAIN));

  snz_fsm_no_good_quiet: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_ACTIVE) && !retrain_pending_r && !i_retrain_req && !stall_hit && !i_rx_bad_run
    && !timed_out && !retrain_in |=> (state_r != LINK_RETRAIN));

  snz_fsm_pending_only_active: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && retrain_pending_r |-> $past(state_r == LINK_ACTIVE));

  // Maps are latched at the end of PRBS and applied at the end of the exchange
  snz_fsm_own_map_at_prbs_end: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $changed(my_map_r)
    |-> $past(step == LINK_PRBS) || $past(state_r == LINK_DISABLED) || $past(state_r == LINK_DOWN));

  snz_fsm_map_applied_after_xchg: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && ($changed(tx_map_r) || $changed(rx_map_r))
    |-> $past(step == LINK_MAP_XCHG) || $past(state_r == LINK_DISABLED) || $past(state_r == LINK_DOWN));

  snz_fsm_map_over_down: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == LINK_ALIGN) || ((state_r == LINK_RETRAIN) && (step_r == LINK_ALIGN)))
    && i_enable && map_over_r && (timer_r >= TIMER_W'(MAP_CHECK_AT)) |=> (state_r == LINK_DOWN));

  // Registered outputs follow the state without delay
  snz_fsm_link_up_decode: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_up == up_state);

  snz_fsm_active_decode: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_link_active == ((state_r == LINK_ACTIVE) || (state_r == LINK_RETRAIN)))
    && (o_retrain == (state_r == LINK_RETRAIN)));

  snz_fsm_mode_decode: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((step == LINK_PRBS) == (o_tx_mode == LANE_PRBS && o_rx_mode == LANE_PRBS))
    && ((step == LINK_ALIGN) == (o_tx_mode == LANE_ALIGN))
    && ((o_rx_mode == LANE_DATA) == ((step == LINK_CREDIT_INIT) || (step == LINK_ACTIVE)
                                     || ((state_r == LINK_RETRAIN) && (step_r == LINK_HANDSHAKE)))));

  // A HELLO of the other mode latches nothing and takes the link down
  snz_fsm_mode_mismatch_down: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_mismatch && i_enable |=> (state_r == LINK_DOWN));

  snz_fsm_mode_mismatch_no_tag: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_mismatch |=> $stable({far_tag_r, far_tag_valid_r, far_level_r, far_ack_r}));

  snz_fsm_prbs_check_in_prbs: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rx_mode == LANE_PRBS) |-> (step == LINK_PRBS));

  // Flits stop only once the far side is in the round, and the lanes leave
  // DATA only after the last flit has drained
  snz_fsm_tx_retrain_far_in_round: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_retrain |-> (state_r == LINK_RETRAIN) && far_in_round);

  snz_fsm_tx_retrain_follows: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_RETRAIN) && far_in_round && (state_nxt == LINK_RETRAIN) |=> o_tx_retrain);

  snz_fsm_tx_retrain_on_far_request: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_ACTIVE) && (state_nxt == LINK_RETRAIN) && retrain_in |=> o_tx_retrain);

  snz_fsm_retrain_modes_after_drain: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_RETRAIN) && (o_tx_mode != LANE_DATA) |-> o_tx_retrain && tx_drained);

  snz_fsm_request_done_after_drain: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LINK_RETRAIN) && (step_r == LINK_HANDSHAKE) && my_done |-> tx_drained);
  // verilog_format: on
`endif

endmodule
