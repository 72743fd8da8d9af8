// =============================================================================
// snz_link_sideband.sv
// Sideband message framing and CRC-8
// =============================================================================

module snz_link_sideband
  import snz_pkg::*;
  import snz_link_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Message to send, taken at a message boundary
  input  logic              i_tx_req,
  input  sb_msg_t           i_tx_msg,
  output logic              o_tx_take,

  // Received message, one-clock strobe
  output logic              o_rx_valid,
  output sb_msg_t           o_rx_msg,

  // PHY sideband
  output logic              o_sb_tx_valid,
  output logic [SB_W-1:0]   o_sb_tx_data,
  input  logic              i_sb_rx_valid,
  input  logic [SB_W-1:0]   i_sb_rx_data
);

  localparam int unsigned COUNT_W = $clog2(MSG_BYTES + 1);

  // ---------------------------------------------------------------------------
  // Transmit framer
  // ---------------------------------------------------------------------------
  // The body shifts out from byte 0. Bytes 0 to 13 carry the body, byte 14 the CRC, and one idle clock follows
  // every message so the receiver can frame on gaps.
  logic [COUNT_W-1:0]   tx_count_r;
  logic                 tx_busy_r;
  sb_msg_t              tx_msg_r;
  logic [7:0]           tx_crc_r;
  logic                 tx_valid_r;
  logic [SB_W-1:0]      tx_data_r;
  logic [SB_W-1:0]      tx_byte;
  logic                 tx_last;
  logic                 tx_take;

  assign tx_byte = tx_msg_r[7:0];
  assign tx_last = (tx_count_r == COUNT_W'(MSG_BODY));
  assign tx_take = !tx_busy_r && i_tx_req && !tx_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_busy_r  <= 1'b0;
      tx_count_r <= '0;
      tx_crc_r   <= CRC8_INIT;
      tx_valid_r <= 1'b0;
      tx_data_r  <= '0;
      tx_msg_r   <= '0;
    end else begin
      tx_valid_r <= 1'b0;
      tx_data_r  <= '0;
      if (!tx_busy_r) begin
        if (tx_take) begin
          tx_busy_r  <= 1'b1;
          tx_msg_r   <= i_tx_msg;
          tx_count_r <= '0;
          tx_crc_r   <= CRC8_INIT;
        end
      end else begin
        tx_valid_r <= 1'b1;
        if (tx_last) begin
          tx_data_r <= tx_crc_r;
          tx_busy_r <= 1'b0;
        end else begin
          tx_data_r  <= tx_byte;
          tx_msg_r   <= sb_msg_t'({8'h00, tx_msg_r[8*MSG_BODY-1:8]});
          tx_crc_r   <= crc8_byte(tx_crc_r, tx_byte);
          tx_count_r <= tx_count_r + 1'b1;
        end
      end
    end
  end

  assign o_tx_take     = tx_take;
  assign o_sb_tx_valid = tx_valid_r;
  assign o_sb_tx_data  = tx_data_r;

  // ---------------------------------------------------------------------------
  // Receive deframer
  // ---------------------------------------------------------------------------
  // A gap restarts framing, so a message cut short by a far reset is dropped
  // by its length or its CRC.
  logic [COUNT_W-1:0]   rx_count_r;
  logic [8*MSG_BODY-1:0] rx_body_r;
  logic [7:0]           rx_crc_r;
  logic                 rx_valid_r;
  sb_msg_t              rx_msg_r;
  logic [7:0]           rx_crc_nxt;

  assign rx_crc_nxt = crc8_byte(rx_crc_r, i_sb_rx_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_count_r <= '0;
      rx_crc_r   <= CRC8_INIT;
      rx_valid_r <= 1'b0;
    end else begin
      rx_valid_r <= 1'b0;
      if (!i_sb_rx_valid) begin
        rx_count_r <= '0;
        rx_crc_r   <= CRC8_INIT;
      end else if (rx_count_r == COUNT_W'(MSG_BODY)) begin
        rx_valid_r <= (rx_crc_nxt == '0);
        rx_count_r <= '0;
        rx_crc_r   <= CRC8_INIT;
      end else begin
        rx_count_r <= rx_count_r + 1'b1;
        rx_crc_r   <= rx_crc_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sb_rx_valid && (rx_count_r < COUNT_W'(MSG_BODY))) begin
      rx_body_r <= {i_sb_rx_data, rx_body_r[8*MSG_BODY-1:8]};
    end
    if (i_sb_rx_valid && (rx_count_r == COUNT_W'(MSG_BODY))) begin
      rx_msg_r <= sb_msg_t'(rx_body_r);
    end
  end

  assign o_rx_valid = rx_valid_r;
  assign o_rx_msg   = rx_msg_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  snz_sb_tx_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_count_r <= COUNT_W'(MSG_BODY));

  snz_sb_tx_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tx_valid_r && !tx_busy_r |=> !tx_valid_r);

  snz_sb_rx_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_count_r <= COUNT_W'(MSG_BODY));
`endif

endmodule
