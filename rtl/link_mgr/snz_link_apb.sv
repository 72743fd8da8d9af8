// =============================================================================
// snz_link_apb.sv
// APB4 slave bridged to the core clock
// =============================================================================

module snz_link_apb
  import snz_link_pkg::*;
(
  // APB clock domain
  input  logic                    i_pclk,
  input  logic                    i_presetn,
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [REG_ADDR_W-1:0]   i_paddr,
  input  logic [31:0]             i_pwdata,
  input  logic [3:0]              i_pstrb,
  output logic [31:0]             o_prdata,
  output logic                    o_pready,
  output logic                    o_pslverr,

  // Core clock domain, answered one clock after o_access
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  output logic                    o_access,
  output logic                    o_write,
  output logic [REG_ADDR_W-1:0]   o_addr,
  output logic [31:0]             o_wdata,
  output logic [3:0]              o_strb,
  input  logic [31:0]             i_rdata,
  input  logic                    i_error
);

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------
  logic        req_r;
  logic        ack_r;
  logic        req_sync;
  logic        ack_sync;
  logic        bridge_reset_r;
  logic        bridge_reset_sync;
  logic        core_reset_sync;
  logic        bridge_rst_n;

  // An APB reset is passed to the core half by a handshake of its own, so a
  // reset pulse of any length resets it, and the APB side waits until the
  // core half is out of reset again. This drops any request still in flight.
  // The core half is never reset by i_rst_n, so a core reset cannot break
  // the handshake, and accesses during it are refused. The bridge reset is a
  // level, so its synchronizer needs no reset of its own.
  snz_sync_bit u_bridge_reset_sync (
    .i_clk   (i_clk),
    .i_rst_n (1'b1),
    .i_d     (bridge_reset_r),
    .o_q     (bridge_reset_sync)
  );

  assign bridge_rst_n = !bridge_reset_sync;

  snz_sync_bit u_core_reset_sync (
    .i_clk   (i_pclk),
    .i_rst_n (i_presetn),
    .i_d     (bridge_reset_sync),
    .o_q     (core_reset_sync)
  );

  snz_sync_bit u_req_sync (
    .i_clk   (i_clk),
    .i_rst_n (bridge_rst_n),
    .i_d     (req_r),
    .o_q     (req_sync)
  );

  snz_sync_bit u_ack_sync (
    .i_clk   (i_pclk),
    .i_rst_n (i_presetn),
    .i_d     (ack_r),
    .o_q     (ack_sync)
  );

  // ---------------------------------------------------------------------------
  // APB side, one-hot phases
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic drain;
    logic request;
    logic idle;
  } phase_t;

  // verilog_format: off (Verible does not align localparam values)
  localparam phase_t PHASE_IDLE    = '{drain: 1'b0, request: 1'b0, idle: 1'b1};
  localparam phase_t PHASE_REQUEST = '{drain: 1'b0, request: 1'b1, idle: 1'b0};
  localparam phase_t PHASE_DRAIN   = '{drain: 1'b1, request: 1'b0, idle: 1'b0};
  // verilog_format: on

  phase_t                  phase_r;
  logic                    pready_r;
  logic                    pslverr_r;
  logic [31:0]             prdata_r;
  logic                    cmd_write_r;
  logic [REG_ADDR_W-1:0]   cmd_addr_r;
  logic [31:0]             cmd_wdata_r;
  logic [3:0]              cmd_strb_r;
  logic                    resp_error_r;
  logic [31:0]             resp_rdata_r;
  logic                    start;

  assign start = phase_r.idle && i_psel && i_penable && !pready_r;

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      phase_r        <= PHASE_DRAIN;
      bridge_reset_r <= 1'b1;
      req_r          <= 1'b0;
      pready_r       <= 1'b0;
      pslverr_r      <= 1'b0;
      prdata_r       <= '0;
    end else begin
      // The response lives for its one PREADY clock, so the pins need no gating
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;

      if (start) begin
        phase_r <= PHASE_REQUEST;
        req_r   <= 1'b1;
      end

      // Response registers have been stable since before ack_r rose
      if (phase_r.request && ack_sync) begin
        phase_r   <= PHASE_DRAIN;
        req_r     <= 1'b0;
        pready_r  <= 1'b1;
        pslverr_r <= resp_error_r;
        prdata_r  <= resp_rdata_r;
      end

      if (core_reset_sync) begin
        bridge_reset_r <= 1'b0;
      end

      if (phase_r.drain && !bridge_reset_r && !core_reset_sync && !ack_sync) begin
        phase_r <= PHASE_IDLE;
      end
    end
  end

  // Command held stable while the request is up
  always_ff @(posedge i_pclk) begin
    if (start) begin
      cmd_write_r <= i_pwrite;
      cmd_addr_r  <= i_paddr;
      cmd_wdata_r <= i_pwdata;
      cmd_strb_r  <= i_pwrite ? i_pstrb : 4'h0;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // ---------------------------------------------------------------------------
  // Core side
  // ---------------------------------------------------------------------------
  logic                    serve;
  logic                    busy_r;
  logic                    access_r;
  logic                    perform_r;
  logic                    performed_r;
  logic                    respond_r;
  logic                    core_write_r;
  logic [REG_ADDR_W-1:0]   core_addr_r;
  logic [31:0]             core_wdata_r;
  logic [3:0]              core_strb_r;
  logic                    refused;

  assign serve   = req_sync && !ack_r && !busy_r;
  assign refused = !performed_r || i_error;

  // Handshake progress
  always_ff @(posedge i_clk) begin
    if (!bridge_rst_n) begin
      ack_r       <= 1'b0;
      busy_r      <= 1'b0;
      access_r    <= 1'b0;
      performed_r <= 1'b0;
      respond_r   <= 1'b0;
    end else begin
      access_r  <= serve;
      respond_r <= access_r;

      if (serve) begin
        busy_r <= 1'b1;
      end

      if (access_r) begin
        performed_r <= o_access;
      end

      if (respond_r) begin
        busy_r <= 1'b0;
        ack_r  <= 1'b1;
      end else if (!req_sync) begin
        ack_r <= 1'b0;
      end
    end
  end

  // A served request is carried out even if a bridge reset follows, so the
  // outcome of an APB reset is decided by the serve alone. A core reset
  // refuses it instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perform_r <= 1'b0;
    end else begin
      perform_r <= serve;
    end
  end

  // Command copied once the request is seen, so the register block decodes
  // flops of its own clock
  always_ff @(posedge i_clk) begin
    if (serve) begin
      core_write_r <= cmd_write_r;
      core_addr_r  <= cmd_addr_r;
      core_wdata_r <= cmd_wdata_r;
      core_strb_r  <= cmd_strb_r;
    end
  end

  // Response held while the acknowledge is up
  always_ff @(posedge i_clk) begin
    if (respond_r) begin
      resp_error_r <= refused;
      resp_rdata_r <= refused ? '0 : i_rdata;
    end
  end

  assign o_access = perform_r && i_rst_n;
  assign o_write  = core_write_r;
  assign o_addr   = core_addr_r;
  assign o_wdata  = core_wdata_r;
  assign o_strb   = core_strb_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_apb_phase_onehot_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    $onehot(phase_r));

  snz_apb_req_in_request_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    req_r |-> phase_r.request);

  snz_apb_req_drop_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    $fell(req_r) && $past(i_presetn) |-> $past(ack_sync));

  snz_apb_req_rise_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    $rose(req_r) |-> !$past(ack_sync));

  snz_apb_cmd_stable_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    req_r && $past(req_r) |-> $stable({cmd_write_r, cmd_addr_r, cmd_wdata_r, cmd_strb_r}));

  snz_apb_ready_pulse_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_pready |=> !o_pready);

  snz_apb_quiet_pins_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    !o_pready |-> !o_pslverr && (o_prdata == '0));

  snz_apb_ready_in_access_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_pready |-> i_psel && i_penable);

  snz_apb_core_ack_rise_a: assert property (@(posedge i_clk) disable iff (!bridge_rst_n || !i_rst_n)
    $rose(ack_r) |-> $past(respond_r));

  snz_apb_core_ack_fall_a: assert property (@(posedge i_clk) disable iff (!bridge_rst_n || !i_rst_n)
    $fell(ack_r) && $past(bridge_rst_n) |-> !$past(req_sync));

  snz_apb_core_one_access_a: assert property (@(posedge i_clk) disable iff (!bridge_rst_n || !i_rst_n)
    access_r && $past(bridge_rst_n) |-> !ack_r && busy_r);

  snz_apb_core_access_served_a: assert property (@(posedge i_clk)
    o_access |-> $past(serve));

  // A served access is carried out unless the core is in reset
  snz_apb_core_serve_performed_a: assert property (@(posedge i_clk)
    serve && i_rst_n |=> o_access || !i_rst_n);

  snz_apb_drain_until_core_up_a: assert property (@(posedge i_pclk) disable iff (!i_presetn)
    (bridge_reset_r || core_reset_sync) |-> !phase_r.idle);

  snz_apb_core_resp_stable_a: assert property (@(posedge i_clk) disable iff (!bridge_rst_n || !i_rst_n)
    ack_r && $past(ack_r) |-> $stable({resp_error_r, resp_rdata_r}));

  snz_apb_core_no_access_in_reset_a: assert property (@(posedge i_clk)
    !i_rst_n |-> !o_access);
  // verilog_format: on
`endif

endmodule
