// =============================================================================
// tb_selftest.sv
// Testbench component checks without the adapter
// =============================================================================

module tb_selftest #(
  parameter bit SMALL = 1'b1
);
  import snz_tb_pkg::*;

  logic clk = 1'b0;

  always #833 clk = ~clk;

  always @(posedge clk) snz_tb_cycle <= snz_tb_cycle + 1;

  snz_tb_cxs_if cxs_if (clk);
  snz_tb_die_if die_if (clk);
  snz_tb_phy_if phy_if [2] (clk);
  snz_tb_phy_if fec_if [2] (clk);

  virtual snz_tb_phy_if phy_vif [2];
  virtual snz_tb_phy_if fec_vif [2];

  for (genvar d = 0; d < 2; d++) begin : g_phy
    initial phy_vif[d] = phy_if[d];
  end

  // FEC mode lanes through a behavioral PHY of their own
  for (genvar d = 0; d < 2; d++) begin : g_fec_phy
    initial fec_vif[d] = fec_if[d];

    snz_tb_phy #(
      .LANES (SMALL ? 17 : 68)
    ) u_phy (
      .pif (fec_if[d])
    );
  end

  // ---------------------------------------------------------------------------
  // Driver packets against what the monitor decodes
  // ---------------------------------------------------------------------------
  class loop_sink extends snz_tb_sink;
    snz_tb_cxs_driver driver;
    snz_tb_model      model;
    longint           count;

    virtual function void put(int unsigned die, int unsigned port, snz_tb_pkt pkt);
      snz_tb_pkt sent;
      count++;
      if (driver.started.size() == 0) begin
        snz_tb_log::fail("loop: monitor decoded a packet the driver never started");
        return;
      end
      sent           = driver.started.pop_front();
      sent.group_end      = sent.group_last;
      sent.wire_group_end = sent.group_last;
      model.compare(sent, pkt, "loop", 1'b1);
    endfunction
  endclass

  task automatic run_clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic crc_checks(snz_tb_cfg cfg);
    snz_tb_rng   rng;
    bit [2015:0] bits;
    rng = new(cfg.seed, 7);
    snz_tb_log::check(snz_tb_crc32_str("123456789") == 32'hCBF4_3926, "crc: zlib check value of 123456789");
    bits = '0;
    snz_tb_log::check(snz_tb_crc32(bits) == crc32_reference(bits), "crc: zero flit, DPI against bitwise reference");
    repeat (32) begin
      for (int i = 0; i < 63; i++) bits[32*i+:32] = rng.next();
      snz_tb_log::check(snz_tb_crc32(bits) == crc32_reference(bits), "crc: random flit, DPI against bitwise reference");
    end
  endtask

  // ---------------------------------------------------------------------------
  // FEC code, bitwise against the DPI code
  // ---------------------------------------------------------------------------
  // Shift and add, reduced by x^8 + x^4 + x^3 + x^2 + 1
  function automatic bit [7:0] rs_mul(bit [7:0] a, bit [7:0] b);
    bit [7:0] product;
    product = '0;
    for (int k = 7; k >= 0; k--) begin
      product = {product[6:0], 1'b0} ^ (product[7] ? 8'h1D : 8'h00);
      if (b[k]) product ^= a;
    end
    return product;
  endfunction

  function automatic bit [7:0] rs_power(bit [7:0] base, int unsigned exponent);
    bit [7:0] result;
    result = 8'h01;
    repeat (exponent) result = rs_mul(result, base);
    return result;
  endfunction

  function automatic bit [7:0] rs_inverse(bit [7:0] a);
    return rs_power(a, 254);
  endfunction

  function automatic bit [7:0] rs_symbol(bit [2047:0] flit, int unsigned c, int unsigned j);
    return flit[32*j+8*c+:8];
  endfunction

  // S0 by direct sum, S1 by Horner from symbol 63 down, packed {S1, S0}
  function automatic bit [15:0] rs_syndromes(bit [2047:0] flit, int unsigned c);
    bit [7:0] sum;
    bit [7:0] weighted;
    sum      = '0;
    weighted = '0;
    for (int j = 63; j >= 0; j--) begin
      sum ^= rs_symbol(flit, c, j);
      weighted = rs_mul(weighted, 8'h02) ^ rs_symbol(flit, c, j);
    end
    return {weighted, sum};
  endfunction

  // With A and B the syndromes of the flit with zero parity, the parity
  // satisfies p58 + p59 = A and p58 + alpha * p59 = B / alpha^58, so
  // p59 = (A + B / alpha^58) / (1 + alpha). Packed {p59, p58}.
  function automatic bit [15:0] rs_parity(bit [2047:0] flit, int unsigned c);
    bit [15:0] sums;
    bit [7:0]  high;
    flit[32*58+8*c+:8] = '0;
    flit[32*59+8*c+:8] = '0;
    sums = rs_syndromes(flit, c);
    high = rs_mul(sums[7:0] ^ rs_mul(sums[15:8], rs_inverse(rs_power(8'h02, 58))), rs_inverse(8'h03));
    return {high, sums[7:0] ^ high};
  endfunction

  // CRC with zero parity, then the parity
  function automatic bit [2047:0] rs_encode(bit [2047:0] data);
    bit [2047:0] flit;
    flit = data;
    for (int c = 0; c < 4; c++) begin
      flit[32*58+8*c+:8] = '0;
      flit[32*59+8*c+:8] = '0;
    end
    flit[2047:2016] = crc32_reference(flit[2015:0]);
    for (int c = 0; c < 4; c++) {flit[32*59+8*c+:8], flit[32*58+8*c+:8]} = rs_parity(flit, c);
    return flit;
  endfunction

  // The decode rule, with log(S1) - log(S0) found by stepping S0 through
  // the powers of alpha
  function automatic void rs_expect(bit [2047:0] flit, int unsigned c, output bit [1:0] status,
                                    output int unsigned position, output bit [2047:0] corrected);
    bit [15:0] syndromes;
    bit [7:0]  step;
    syndromes = rs_syndromes(flit, c);
    status    = FEC_UNCORRECTABLE;
    position  = 0;
    corrected = flit;
    if (syndromes == '0) status = FEC_CLEAN;
    if (syndromes[7:0] == '0 || syndromes[15:8] == '0) return;
    step = syndromes[7:0];
    for (int j = 0; j < 255; j++) begin
      if (step == syndromes[15:8]) begin
        if (j < 64) begin
          status   = FEC_CORRECTED;
          position = j;
          corrected[32*j+8*c+:8] ^= syndromes[7:0];
        end
        return;
      end
      step = rs_mul(step, 8'h02);
    end
  endfunction

  // Decimal numbers only, so that failures of one kind are counted together
  function automatic string rs_outcome(bit [7:0] status, bit [23:0] positions);
    string text;
    text = "";
    for (int c = 0; c < 4; c++) begin
      if (c != 0) text = {text, ", "};
      case (status[2*c+:2])
        FEC_CLEAN:     text = {text, "clean"};
        FEC_CORRECTED: text = {text, $sformatf("corrected at %0d", positions[6*c+:6])};
        default:       text = {text, $sformatf("status %0d", status[2*c+:2])};
      endcase
    end
    return text;
  endfunction

  function automatic bit [2047:0] random_flit(snz_tb_rng rng);
    bit [2047:0] flit;
    for (int i = 0; i < 64; i++) flit[32*i+:32] = rng.next();
    return flit;
  endfunction

  function automatic bit [7:0] random_symbol(snz_tb_rng rng);
    return 8'(rng.range(1, 255));
  endfunction

  task automatic fec_checks(snz_tb_cfg cfg);
    snz_tb_rng   rng;
    bit [2047:0] data;
    bit [2047:0] flit;
    bit [2047:0] damaged;
    bit [2047:0] fixed;
    bit [2047:0] expected;
    bit [2047:0] restored;
    bit [63:0]   syndromes;
    bit [7:0]    status;
    bit [23:0]   positions;
    bit [7:0]    power;
    int unsigned order;
    int unsigned outcomes [3];

    rng = new(cfg.seed, 11);

    // Field
    snz_tb_log::check(rs_power(8'h02, 8) == 8'h1D, "fec: alpha^8 is not x^4+x^3+x^2+1");
    power = 8'h01;
    order = 0;
    for (int i = 1; i <= 255 && order == 0; i++) begin
      power = rs_mul(power, 8'h02);
      if (power == 8'h01) order = i;
    end
    snz_tb_log::check(order == 255, $sformatf("fec: alpha has order %0d, not 255", order));

    // Example flits of the datasheet's Reed-Solomon section
    snz_tb_fec_encode('0, flit);
    snz_tb_log::check(flit[2016+:32] == 32'hA663_59F1, "fec: example flit CRC differs from 0xA66359F1");
    snz_tb_log::check(flit[1856+:64] == 64'hBE75_999D_1816_C06C,
                      "fec: example flit parity differs from 6C C0 16 18 9D 99 75 BE");
    damaged = flit;
    damaged[8*77+:8] ^= 8'h5A;
    snz_tb_fec_syndromes(damaged, syndromes);
    snz_tb_log::check(syndromes == 64'h0000_0000_945A_0000,
                      $sformatf("fec: example byte 77 error, syndromes %0d", syndromes));
    snz_tb_fec_decode(damaged, fixed, status, positions);
    snz_tb_log::check(fixed == flit && status == 8'b0000_0100 && positions == 24'(19) << 6,
                      $sformatf("fec: example byte 77 error decoded as %s", rs_outcome(status, positions)));
    damaged = flit;
    damaged[0]  = ~damaged[0];
    damaged[32] = ~damaged[32];
    snz_tb_fec_syndromes(damaged, syndromes);
    snz_tb_log::check(syndromes[15:0] == 16'h0300,
                      $sformatf("fec: example bytes 0 and 4 error, syndromes %0d", syndromes));
    snz_tb_fec_decode(damaged, fixed, status, positions);
    snz_tb_log::check(status == 8'b0000_0010,
                      $sformatf("fec: example bytes 0 and 4 error decoded as %s", rs_outcome(status, positions)));

    // Encoded flits against the bitwise encoder
    repeat (200) begin
      data = random_flit(rng);
      snz_tb_fec_encode(data, flit);
      expected = rs_encode(data);
      snz_tb_log::check(flit[1855:0] == data[1855:0] && flit[2015:1920] == data[2015:1920],
                        "fec: encoder changed a data byte");
      snz_tb_log::check(flit[2047:2016] == expected[2047:2016],
                        $sformatf("fec: CRC %0d, the bitwise CRC with zero parity gives %0d",
                                  flit[2047:2016], expected[2047:2016]));
      snz_tb_log::check(flit[1919:1856] == expected[1919:1856],
                        $sformatf("fec: parity %0d, the closed form gives %0d",
                                  flit[1919:1856], expected[1919:1856]));
      snz_tb_fec_syndromes(flit, syndromes);
      snz_tb_log::check(syndromes == '0, $sformatf("fec: DPI syndromes %0d of an encoded flit", syndromes));
      for (int c = 0; c < 4; c++) begin
        snz_tb_log::check(rs_syndromes(flit, c) == '0,
                          $sformatf("fec: bitwise syndromes of codeword %0d of an encoded flit not zero", c));
      end
      snz_tb_fec_decode(flit, fixed, status, positions);
      snz_tb_log::check(fixed == flit && status == '0 && positions == '0,
                        $sformatf("fec: encoded flit decoded as %s", rs_outcome(status, positions)));
    end

    // Random flits against the decode rule
    repeat (200) begin
      damaged = random_flit(rng);
      snz_tb_fec_syndromes(damaged, syndromes);
      snz_tb_fec_decode(damaged, fixed, status, positions);
      restored = damaged;
      for (int c = 0; c < 4; c++) begin
        bit [1:0]    want_status;
        int unsigned want_position;
        snz_tb_log::check(syndromes[16*c+:16] == rs_syndromes(damaged, c),
                          $sformatf("fec: random flit, codeword %0d, DPI syndromes %0d, bitwise %0d",
                                    c, syndromes[16*c+:16], rs_syndromes(damaged, c)));
        rs_expect(restored, c, want_status, want_position, restored);
        snz_tb_log::check(status[2*c+:2] == want_status && positions[6*c+:6] == 6'(want_position),
                          $sformatf("fec: random flit, codeword %0d decoded as %0d at %0d, the rule gives %0d at %0d",
                                    c, status[2*c+:2], positions[6*c+:6], want_status, want_position));
      end
      snz_tb_log::check(fixed == restored, "fec: random flit corrected differently from the rule");
    end

    // Every single symbol error
    flit = rs_encode(random_flit(rng));
    for (int c = 0; c < 4; c++) begin
      for (int j = 0; j < 64; j++) begin
        for (int v = 1; v < 256; v++) begin
          damaged = flit;
          damaged[32*j+8*c+:8] ^= 8'(v);
          snz_tb_fec_decode(damaged, fixed, status, positions);
          snz_tb_log::check(fixed == flit && status == 8'(FEC_CORRECTED) << (2 * c)
                            && positions == 24'(j) << (6 * c),
                            $sformatf("fec: error %0d in codeword %0d symbol %0d decoded as %s%s",
                                      v, c, j, rs_outcome(status, positions), fixed == flit ? "" : ", flit not restored"));
        end
      end
    end

    // Every pair of symbols in one codeword, a tenth with equal errors
    outcomes = '{default: 0};
    for (int c = 0; c < 4; c++) begin
      flit = rs_encode(random_flit(rng));
      for (int i = 0; i < 64; i++) begin
        for (int j = i + 1; j < 64; j++) begin
          bit [1:0]    want_status;
          int unsigned want_position;
          bit [7:0]    first;
          bit [7:0]    second;
          first   = random_symbol(rng);
          second  = rng.percent(10) ? first : random_symbol(rng);
          damaged = flit;
          damaged[32*i+8*c+:8] ^= first;
          damaged[32*j+8*c+:8] ^= second;
          snz_tb_fec_decode(damaged, fixed, status, positions);
          rs_expect(damaged, c, want_status, want_position, expected);
          outcomes[status[2*c+:2]]++;
          snz_tb_log::check(status[2*c+:2] != FEC_CLEAN,
                            $sformatf("fec: errors in codeword %0d symbols %0d and %0d decoded clean", c, i, j));
          snz_tb_log::check(status == 8'(want_status) << (2 * c) && positions == 24'(want_position) << (6 * c)
                            && fixed == expected,
                            $sformatf("fec: errors in codeword %0d symbols %0d and %0d decoded as %s, the rule gives status %0d at %0d",
                                      c, i, j, rs_outcome(status, positions), want_status, want_position));
        end
      end
    end
    snz_tb_log::info($sformatf("fec: double errors %0d uncorrectable, %0d miscorrected",
                               outcomes[FEC_UNCORRECTABLE], outcomes[FEC_CORRECTED]));

    // One 32-bit word wholly corrupted, one byte of each codeword
    flit = rs_encode(random_flit(rng));
    for (int w = 0; w < 64; w++) begin
      for (int n = 0; n < 4; n++) begin
        damaged = flit;
        if (n == 0) damaged[32*w+:32] = ~damaged[32*w+:32];
        else for (int c = 0; c < 4; c++) damaged[32*w+8*c+:8] ^= random_symbol(rng);
        snz_tb_fec_decode(damaged, fixed, status, positions);
        snz_tb_log::check(fixed == flit && status == 8'b0101_0101 && positions == {4{6'(w)}},
                          $sformatf("fec: word %0d corrupted, decoded as %s%s",
                                    w, rs_outcome(status, positions), fixed == flit ? "" : ", flit not restored"));
      end
    end
  endtask

  task automatic cxs_loop(snz_tb_cfg cfg);
    snz_tb_cxs_driver    drv;
    snz_tb_cxs_responder rsp;
    snz_tb_cxs_monitor   mon;
    snz_tb_model         model;
    loop_sink            sink;
    int unsigned         caught;

    model       = new(cfg);
    drv         = new(cfg, cxs_if, die_if, 0, 0);
    rsp         = new(cfg, cxs_if, die_if, 1, 0);
    mon         = new(cfg, cxs_if, die_if, 0, 0, 1'b0);
    sink        = new();
    sink.driver = drv;
    sink.model  = model;
    mon.sink    = sink;

    drv.len_min        = 4;
    drv.len_max        = 512;
    drv.group_pkts_max = 4;
    drv.early_last_pct = 30;
    drv.prcltype_mask  = 3'b111;
    drv.end_error_pct  = 20;
    drv.gap_pct        = 20;
    drv.gap_max        = 40;
    drv.skew_pct       = 30;
    drv.return_ppm     = 20000;
    drv.idle_deact     = 20;
    rsp.grant_pct      = 50;
    rsp.max_credit     = 7;
    rsp.hint_ppm       = 1000;
    rsp.race_grant_pct = 50;
    rsp.ack_delay_max  = 6;
    rsp.req_skew_ok    = 1'b1;

    die_if.rst_n = 1'b0;
    fork
      drv.run();
      rsp.run();
      mon.run();
    join_none
    run_clocks(10);
    die_if.rst_n  = 1'b1;
    drv.pkt_limit = 600;
    for (int i = 0; i < 400 && sink.count < 600; i++) run_clocks(500);
    snz_tb_log::check(sink.count == 600, $sformatf("loop: %0d of 600 packets decoded", sink.count));
    snz_tb_log::check(drv.activations > 2, $sformatf("loop: %0d activations", drv.activations));
    snz_tb_log::info($sformatf("loop: %0d packets in %0d flits, %0d activations, %0d credits returned",
                               sink.count, drv.flits_sent, drv.activations, rsp.returns));

    // A start pointer past the first free boundary must be flagged
    drv.enabled = 1'b0;
    @(negedge clk);
    cxs_if.valid     = 1'b0;
    cxs_if.validchk  = 1'b1;
    cxs_if.crdrtn    = 1'b0;
    cxs_if.crdrtnchk = 1'b1;
    run_clocks(2);
    snz_tb_log::expect_begin();
    @(negedge clk);
    cxs_if.valid    = 1'b1;
    cxs_if.validchk = 1'b0;
    cxs_if.cntl     = '0;
    cxs_if.cntl[cfg.start_pos(0)] = 1'b1;
    cxs_if.cntl[cfg.start_ptr_pos(0)] = 1'b1;
    cxs_if.cntl[cfg.end_pos(0)] = 1'b1;
    cxs_if.cntl[cfg.end_ptr_pos(0)+:3] = 3'd7;
    cxs_if.cntlchk  = 5'(odd_parity({476'b0, cxs_if.cntl}, cfg.cntl_w));
    @(negedge clk);
    cxs_if.valid    = 1'b0;
    cxs_if.validchk = 1'b1;
    run_clocks(2);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "loop: misplaced START0PTR not flagged by the monitor");
  endtask

  // PRBS-31 by the bit-serial rule of the link format, every lane from its seed
  task automatic prbs_drive(snz_tb_cfg cfg, int unsigned count, int unsigned bad_clock, int unsigned bad_lane);
    bit [30:0] history [68];
    for (int l = 0; l < int'(cfg.phys_lanes); l++) history[l] = 31'(32'h5A5A_5A5A ^ l);
    for (int unsigned c = 0; c < count; c++) begin
      @(negedge clk);
      for (int l = 0; l < int'(cfg.phys_lanes); l++) begin
        bit [31:0] word;
        for (int j = 0; j < 32; j++) begin
          bit next;
          next       = history[l][3] ^ history[l][0];
          history[l] = {next, history[l][30:1]};
          word[j]    = next;
        end
        if (c == bad_clock && l == int'(bad_lane)) word[7] = ~word[7];
        phy_vif[0].tx[l] = word;
      end
    end
    @(negedge clk);
    phy_vif[0].tx = '0;
  endtask

  task automatic prbs_checks(snz_tb_cfg cfg);
    snz_tb_lane_monitor lmon;
    int unsigned        caught;
    snz_tb_log::check(snz_tb_lane_monitor::prbs_first_word(0) == 32'hC111_1111,
                      $sformatf("prbs: first word of lane 0 is %08x, the link format gives C1111111",
                                snz_tb_lane_monitor::prbs_first_word(0)));
    lmon = new(cfg, phy_vif[0], die_if, 0);
    die_if.rst_n     = 1'b1;
    phy_vif[0].tx    = '0;
    fork
      lmon.run();
    join_none
    run_clocks(4);

    // A clean run of 300 clocks
    prbs_drive(cfg, 300, 1000, 0);
    run_clocks(4);
    snz_tb_log::check(lmon.prbs_runs == 1, $sformatf("prbs: %0d runs seen for one", lmon.prbs_runs));

    // A broken word, then a run shorter than the PRBS time
    snz_tb_log::expect_begin();
    prbs_drive(cfg, 300, 150, cfg.phys_lanes - 1);
    run_clocks(4);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "prbs: a broken PRBS word not flagged");
    snz_tb_log::expect_begin();
    prbs_drive(cfg, 100, 1000, 0);
    run_clocks(4);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "prbs: a PRBS run of 100 clocks not flagged");
    lmon.active = 1'b0;
    die_if.rst_n = 1'b0;
  endtask

  task automatic lane_checks(snz_tb_cfg cfg);
    snz_tb_model        model;
    snz_tb_flit_source  source [2];
    snz_tb_lane_monitor lmon [2];
    int unsigned        caught;
    bit [67:0]          failing;

    model = new(cfg);
    for (int d = 0; d < 2; d++) begin
      source[d] = new(cfg, phy_vif[d], model, d);
      lmon[d]   = new(cfg, phy_vif[d], die_if, d);
      lmon[d].model = model;
      for (int l = 0; l < MAX_LANES; l++) phy_vif[d].delay_bits[l] = 0;
    end
    source[0].partner = source[1];
    source[1].partner = source[0];
    lmon[0].partner   = lmon[1];
    lmon[1].partner   = lmon[0];

    // One failing lane in A to B, so the spare is in use
    failing    = '0;
    failing[3] = 1'b1;
    source[0].set_failing(failing);

    // Groups of one to three packets
    for (int d = 0; d < 2; d++) begin
      for (int n = 0; n < 300; n++) begin
        int unsigned stream;
        int unsigned count;
        stream = source[d].rng.range(0, cfg.ports - 1);
        count  = source[d].rng.range(1, 3);
        for (int k = 0; k < int'(count); k++) begin
          source[d].add_packet(stream, 4 * source[d].rng.range(1, 40), k + 1 == int'(count));
        end
      end
    end

    die_if.rst_n = 1'b0;
    run_clocks(4);
    die_if.rst_n = 1'b1;
    fork
      source[0].run();
      source[1].run();
      lmon[0].run();
      lmon[1].run();
    join_none
    run_clocks(6000);
    snz_tb_log::check(model.pending_wire() == 0,
                      $sformatf("lanes: %0d packets not seen on the lanes", model.pending_wire()));
    snz_tb_log::check(lmon[0].used.size() == cfg.data_lanes && lmon[0].used[3] == 4,
                      $sformatf("lanes: lane map with lane 3 failing read as %p", lmon[0].used));
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(lmon[d].data_new != 0 && lmon[d].idles != 0,
                        $sformatf("%s: %0d data and %0d idle flits", lmon[d].name, lmon[d].data_new, lmon[d].idles));
      for (int s = 0; s < int'(cfg.ports); s++) begin
        snz_tb_log::check(lmon[d].consumed[s] == lmon[1-d].freed_abs[s],
                          $sformatf("%s: stream %0d conservation at rest", lmon[d].name, s));
      end
    end
    snz_tb_log::info($sformatf("lanes: %0d and %0d data flits checked", lmon[0].data_new, lmon[1].data_new));

    // Stale acknowledges: a new data flit beyond the retry window
    source[1].frozen_ack = source[1].ack_value();
    source[1].freeze_ack = 1'b1;
    snz_tb_log::expect_begin();
    for (int n = 0; n < 14 * (int'(cfg.retry_depth) + 4) / 4; n++) source[0].add_packet(0, 64, 1'b1);
    for (int i = 0; i < 1000 && model.pending_wire() != 0; i++) run_clocks(16);
    source[1].freeze_ack = 1'b0;
    run_clocks(16 * cfg.beats);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "lanes: flits beyond the retry window not flagged");

    // Stale freed counts: the far pool overruns
    for (int s = 0; s < 4; s++) source[1].frozen_freed[s] = source[0].consumed_done[s];
    source[1].freeze_freed = 1'b1;
    snz_tb_log::expect_begin();
    for (int n = 0; n < int'(cfg.pool_slots) / 4 + 8; n++) source[0].add_packet(1, 64, 1'b1);
    for (int i = 0; i < 1000 && model.pending_wire() != 0; i++) run_clocks(16);
    source[1].freeze_freed = 1'b0;
    run_clocks(16 * cfg.beats);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "lanes: far pool overrun not flagged");
    snz_tb_log::check(model.pending_wire() == 0,
                      $sformatf("lanes: %0d packets not seen after the window and pool runs", model.pending_wire()));

    // One bad CRC, last because the monitor loses the sequence after it
    snz_tb_log::expect_begin();
    source[0].add_packet(0, 64, 1'b1);
    source[0].corrupt_next = 1'b1;
    run_clocks(8 * cfg.beats);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "lanes: corrupted flit not flagged");
    lmon[0].active = 1'b0;
    lmon[1].active = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // FEC mode lane monitor, faults placed through the PHY
  // ---------------------------------------------------------------------------
  // Far side of one direction: reads the PHY's output on the source's lanes
  // and decodes each flit with the testbench's code
  class fec_probe;
    snz_tb_cfg            cfg;
    virtual snz_tb_phy_if pif;
    int unsigned          lanes [$];
    bit                   locked;
    longint               phase;
    bit [2047:0]          window;
    bit [31:0]            previous [68];
    longint               flits;
    longint               clean;
    longint               corrected_flits;
    longint               uncorrectable;
    longint               bad_crc;
    longint               lane_symbols [64];
    int unsigned          corrections [$];

    function new(snz_tb_cfg c, virtual snz_tb_phy_if p, int unsigned source_lanes [$]);
      cfg   = c;
      pif   = p;
      lanes = source_lanes;
      for (int l = 0; l < 64; l++) lane_symbols[l] = 0;
    endfunction

    // Lane words as sent, undoing the bit offset of each lane's delay
    function void sample();
      int unsigned markers;
      int unsigned beat;
      bit [31:0]   word [68];
      foreach (lanes[i]) begin
        bit [63:0] pair;
        pair            = {pif.rx[lanes[i]], previous[lanes[i]]};
        word[lanes[i]]  = pair[pif.delay_bits[lanes[i]]%32+:32];
        previous[lanes[i]] = pif.rx[lanes[i]];
      end
      markers = 0;
      foreach (lanes[i]) if (word[lanes[i]] == ALIGN_MARKER) markers++;
      if (markers == cfg.data_lanes) begin
        locked = 1'b1;
        phase  = snz_tb_cycle;
        return;
      end
      if (!locked) return;
      beat = int'((snz_tb_cycle - phase) % cfg.beats);
      foreach (lanes[i]) window[512*beat+32*i+:32] = word[lanes[i]];
      if (beat == cfg.beats - 1 && window != '0) decode();
    endfunction

    function void decode();
      bit [2047:0] fixed;
      bit [7:0]    status;
      bit [23:0]   positions;
      bit          bad;
      bit          corrected;
      flits++;
      snz_tb_fec_decode(window, fixed, status, positions);
      bad       = 1'b0;
      corrected = 1'b0;
      for (int c = 0; c < 4; c++) begin
        int unsigned position;
        position = positions[6*c+:6];
        if (status[2*c+:2] == FEC_UNCORRECTABLE) bad = 1'b1;
        if (status[2*c+:2] == FEC_CORRECTED) begin
          corrected = 1'b1;
          lane_symbols[((4*position+c)%(4*cfg.data_lanes))/4]++;
          corrections.push_back(64 * c + position);
        end
      end
      fixed[1919:1856] = '0;
      if (bad) begin
        uncorrectable++;
      end else if (snz_tb_crc32(fixed[2015:0]) != fixed[2047:2016]) begin
        bad_crc++;
      end else if (corrected) begin
        corrected_flits++;
      end else begin
        clean++;
      end
    endfunction

    task run();
      forever begin
        @(posedge pif.clk);
        sample();
      end
    endtask
  endclass

  // What the monitor placed against what the far decoder saw
  function automatic void fec_compare(snz_tb_lane_monitor lmon, fec_probe probe, string label);
    int unsigned lane_diff;
    snz_tb_log::check(probe.corrected_flits == lmon.fec_corrected_flits,
                      $sformatf("fec lanes %s: %0d corrected flits at the far decoder, %0d placed", label,
                                probe.corrected_flits, lmon.fec_corrected_flits));
    snz_tb_log::check(probe.uncorrectable == lmon.fec_bad_uncorrectable,
                      $sformatf("fec lanes %s: %0d uncorrectable flits at the far decoder, %0d placed", label,
                                probe.uncorrectable, lmon.fec_bad_uncorrectable));
    snz_tb_log::check(probe.bad_crc == lmon.fec_bad_after_correction,
                      $sformatf("fec lanes %s: %0d flits bad after correction at the far decoder, %0d placed",
                                label, probe.bad_crc, lmon.fec_bad_after_correction));
    lane_diff = 0;
    for (int l = 0; l < 64; l++) if (probe.lane_symbols[l] != lmon.fec_corrected_lane[l]) lane_diff++;
    snz_tb_log::check(lane_diff == 0,
                      $sformatf("fec lanes %s: corrected symbols differ on %0d logical lanes", label, lane_diff));
  endfunction

  task automatic fec_wait_placed(snz_tb_lane_monitor lmon, snz_tb_flit_source source, int unsigned limit);
    for (int i = 0; i < int'(limit) && lmon.faults_pending() != 0; i++) begin
      if (source.slot_map[0].size() < 64) source.add_packet(0, 64, 1'b1);
      run_clocks(16);
    end
    snz_tb_log::check(lmon.faults_pending() == 0,
                      $sformatf("fec lanes: %0d fault request(s) not placed", lmon.faults_pending()));
    run_clocks(64);
  endtask

  task automatic fec_expect(string label, snz_tb_flit_source source, snz_tb_flit_source::spoil_e spoil);
    int unsigned caught;
    snz_tb_log::expect_begin();
    source.spoil = spoil;
    for (int i = 0; i < 64 && source.spoil != snz_tb_flit_source::SPOIL_NONE; i++) run_clocks(4);
    run_clocks(16 * cfg_beats);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, {"fec lanes: ", label, " not flagged"});
  endtask

  int unsigned cfg_beats;

  task automatic fec_lane_checks(snz_tb_cfg cfg);
    snz_tb_model        model;
    snz_tb_flit_source  source [2];
    snz_tb_lane_monitor lmon [2];
    fec_probe           probe [2];
    int unsigned        requested [$];
    int unsigned        caught;
    longint             bits;
    longint             errors;
    real                expected;
    real                rate;

    cfg_beats = cfg.beats;
    model     = new(cfg);
    for (int d = 0; d < 2; d++) begin
      source[d] = new(cfg, fec_vif[d], model, d);
      lmon[d]   = new(cfg, fec_vif[d], die_if, d);
      lmon[d].model = model;
      fec_vif[d].stuck           = '0;
      fec_vif[d].stuck_value     = '0;
      fec_vif[d].error_ppm       = 0;
      fec_vif[d].error_lanes     = cfg.phys_lanes;
      fec_vif[d].sb_delay        = 0;
      fec_vif[d].seed            = cfg.seed * 2 + d + 1;
      fec_vif[d].errors_injected = 0;
      for (int l = 0; l < MAX_LANES; l++) fec_vif[d].delay_bits[l] = 32 * 6 + (l == 0 ? 0 : source[d].rng.range(0, 31));
      probe[d] = new(cfg, fec_vif[d], source[d].lanes);
    end
    source[0].partner = source[1];
    source[1].partner = source[0];
    lmon[0].partner   = lmon[1];
    lmon[1].partner   = lmon[0];
    snz_tb_log::check(lmon[0].fec && lmon[1].fec && source[0].fec, "fec lanes: monitors not in FEC mode");

    for (int d = 0; d < 2; d++) begin
      for (int n = 0; n < 200; n++) begin
        int unsigned stream;
        int unsigned count;
        stream = source[d].rng.range(0, cfg.ports - 1);
        count  = source[d].rng.range(1, 3);
        for (int k = 0; k < int'(count); k++) begin
          source[d].add_packet(stream, 4 * source[d].rng.range(1, 40), k + 1 == int'(count));
        end
      end
    end
    die_if.rst_n = 1'b1;
    fork
      source[0].run();
      source[1].run();
      lmon[0].run();
      lmon[1].run();
      probe[0].run();
      probe[1].run();
    join_none

    // Clean traffic across the sequence wrap, with replays and NAK runs
    for (int i = 0; i < 4000 && (lmon[0].data_new < 600 || lmon[1].data_new < 600); i++) begin
      for (int d = 0; d < 2; d++) begin
        int unsigned stream;
        stream = source[d].rng.range(0, cfg.ports - 1);
        if (source[d].slot_map[stream].size() < 64) begin
          source[d].add_packet(stream, 4 * source[d].rng.range(1, 40), 1'b1);
        end
      end
      if (i == 200) begin
        source[0].replay_q.push_back(9'(source[0].seq - 1));
        source[0].replay_q.push_back(9'(source[0].seq - 3));
        source[0].nak_first_q.push_back(510);
        source[0].nak_count_q.push_back(5);
      end
      run_clocks(4);
    end
    for (int i = 0; i < 2000 && model.pending_wire() != 0; i++) run_clocks(16);
    run_clocks(64);
    snz_tb_log::check(model.pending_wire() == 0,
                      $sformatf("fec lanes: %0d packets not seen on the lanes", model.pending_wire()));
    snz_tb_log::check(lmon[0].replays == 2 && lmon[0].nak_runs == 1,
                      $sformatf("fec lanes: %0d replays and %0d NAK runs seen, 2 and 1 sent", lmon[0].replays,
                                lmon[0].nak_runs));
    for (int d = 0; d < 2; d++) begin
      // A few flits are still in the PHY
      snz_tb_log::check(lmon[d].data_new > 512 && lmon[d].idles != 0 && probe[d].clean == probe[d].flits
                        && probe[d].flits + 8 >= lmon[d].flits && probe[d].flits <= lmon[d].flits,
                        $sformatf("%s: %0d data and %0d idle flits sent, %0d clean of %0d at the far decoder",
                                  lmon[d].name, lmon[d].data_new, lmon[d].idles, probe[d].clean, probe[d].flits));
    end

    // One symbol error per flit, each decoded where it was placed
    for (int n = 0; n < 24; n++) begin
      int unsigned codeword;
      int unsigned symbol;
      codeword = source[0].rng.range(0, 3);
      symbol   = n < 4 ? 56 + 2 * n : source[0].rng.range(0, 63);
      requested.push_back(64 * codeword + symbol);
      lmon[0].symbol_error(codeword, symbol, 8'(source[0].rng.range(1, 255)), n % 2 == 0 ? FLIT_DATA : FLIT_ANY);
    end
    fec_wait_placed(lmon[0], source[0], 400);
    requested.sort();
    probe[0].corrections.sort();
    snz_tb_log::check(probe[0].corrections == requested,
                      $sformatf("fec lanes: symbol errors placed at %p, corrected at %p", requested,
                                probe[0].corrections));
    fec_compare(lmon[0], probe[0], "symbol errors");

    // Bad flits of every kind of request
    lmon[0].two_symbols(1, 5, 40, FLIT_DATA);
    lmon[0].two_symbols(3, 60, 63, FLIT_IDLE);
    lmon[0].lose_data(9'(source[0].seq + 3), 0);
    lmon[0].lose_next(FLIT_IDLE, 3);
    lmon[0].lose_next(FLIT_DATA, 2);
    fec_wait_placed(lmon[0], source[0], 400);
    snz_tb_log::check(lmon[0].fec_bad_data == 4 && lmon[0].fec_bad_idle == 4,
                      $sformatf("fec lanes: %0d data and %0d idle flits made bad, 4 and 4 requested",
                                lmon[0].fec_bad_data, lmon[0].fec_bad_idle));
    fec_compare(lmon[0], probe[0], "bad flits");

    // Replays and NAK runs as kinds
    source[0].add_packet(0, 64, 1'b1);
    run_clocks(4 * cfg.beats);
    lmon[0].lose_data(9'(source[0].seq - 1), 1);
    lmon[0].symbol_error(0, 30, 8'h11, FLIT_REPLAY);
    source[0].replay_q.push_back(9'(source[0].seq - 1));
    source[0].replay_q.push_back(9'(source[0].seq - 1));
    fec_wait_placed(lmon[0], source[0], 400);
    lmon[0].lose_next(FLIT_NAK, 1);
    source[0].nak_first_q.push_back(7);
    source[0].nak_count_q.push_back(2);
    fec_wait_placed(lmon[0], source[0], 400);
    snz_tb_log::check(lmon[0].fec_bad_replay == 1 && lmon[0].fec_bad_nak == 1
                      && lmon[0].fec_bad_data + lmon[0].fec_bad_idle == 10,
                      $sformatf("fec lanes: %0d replays, %0d flits with a NAK run and %0d flits in all made bad, 1, 1 and 10 requested",
                                lmon[0].fec_bad_replay, lmon[0].fec_bad_nak, lmon[0].fec_bad_data + lmon[0].fec_bad_idle));
    fec_compare(lmon[0], probe[0], "replays and NAK runs");

    // One lane inverted: corrected in the large build, bad in the small one
    errors = lmon[0].fec_bad_data + lmon[0].fec_bad_idle;
    bits   = lmon[0].fec_corrected_lane[cfg.data_lanes-1] + lmon[0].fec_corrected_lane[7];
    lmon[0].lane_flit(cfg.data_lanes - 1, FLIT_ANY);
    lmon[0].lane_flit(7, FLIT_DATA);
    fec_wait_placed(lmon[0], source[0], 400);
    errors = lmon[0].fec_bad_data + lmon[0].fec_bad_idle - errors;
    bits   = lmon[0].fec_corrected_lane[cfg.data_lanes-1] + lmon[0].fec_corrected_lane[7] - bits;
    if (!cfg.is_small) begin
      snz_tb_log::check(errors == 0 && bits == 8,
                        $sformatf("fec lanes: two lane flits gave %0d bad flits and %0d corrections on their lanes",
                                  errors, bits));
    end else begin
      snz_tb_log::check(errors == 2, $sformatf("fec lanes: two lane flits gave %0d bad flits", errors));
    end
    fec_compare(lmon[0], probe[0], "lane flits");

    // Flit error rate, then random bit errors
    errors = lmon[0].fec_bad_data + lmon[0].fec_bad_idle;
    bits   = lmon[0].flits;
    lmon[0].lose_rate(50000, 1'b0);
    for (int i = 0; i < 200; i++) begin
      if (source[0].slot_map[1].size() < 64) source[0].add_packet(1, 128, 1'b1);
      run_clocks(16);
    end
    lmon[0].lose_rate(0, 1'b0);
    run_clocks(64);
    errors   = lmon[0].fec_bad_data + lmon[0].fec_bad_idle - errors;
    expected = 0.05 * real'(lmon[0].flits - bits);
    snz_tb_log::check(real'(errors) > expected - 5.0 * $sqrt(expected) && real'(errors) < expected + 5.0 * $sqrt(expected),
                      $sformatf("fec lanes: %0d flits made bad at 5%% of flits, %0.1f expected", errors, expected));
    fec_compare(lmon[0], probe[0], "flit error rate");

    rate   = 1.0e-4;
    errors = fec_vif[0].errors_injected;
    fec_vif[0].ber = rate;
    run_clocks(20000);
    fec_vif[0].ber = 0.0;
    bits     = 20000 * 32 * longint'(cfg.phys_lanes);
    expected = rate * real'(bits);
    errors   = fec_vif[0].errors_injected - errors;
    $display("MEASURE fec lanes: %0d bit errors in %0d bits at %g per bit, %0.1f expected", errors, bits, rate,
             expected);
    snz_tb_log::check(real'(errors) > expected - 5.0 * $sqrt(expected) && real'(errors) < expected + 5.0 * $sqrt(expected),
                      $sformatf("fec lanes: %0d random bit errors, %0.1f expected", errors, expected));
    snz_tb_log::check(probe[0].corrected_flits > lmon[0].fec_corrected_flits,
                      "fec lanes: random bit errors corrected nowhere at the far decoder");

    // Each monitor check fires on a flit spoiled for it
    fec_expect("parity byte", source[0], snz_tb_flit_source::SPOIL_PARITY);
    fec_expect("CRC", source[0], snz_tb_flit_source::SPOIL_CRC);
    fec_expect("reserved extension bit", source[0], snz_tb_flit_source::SPOIL_EXT_RESERVED);
    fec_expect("NAK fields with NAK valid 0", source[0], snz_tb_flit_source::SPOIL_NAK_FIELDS);
    fec_expect("NAK count 0", source[0], snz_tb_flit_source::SPOIL_NAK_COUNT);
    fec_expect("header NAK bit", source[0], snz_tb_flit_source::SPOIL_NAK_BIT);
    fec_expect("slot map entry 13", source[0], snz_tb_flit_source::SPOIL_MAP13);
    source[0].add_packet(0, 64, 1'b1);
    run_clocks(4 * cfg.beats);
    source[0].replay_q.push_back(9'(source[0].seq - 1));
    fec_expect("replay with other content", source[0], snz_tb_flit_source::SPOIL_REPLAY_CONTENT);

    // Replay of a flit acknowledged long before
    source[0].add_packet(2 % cfg.ports, 64, 1'b1);
    run_clocks(400);
    snz_tb_log::expect_begin();
    source[0].replay_q.push_back(9'(source[0].seq - 1));
    run_clocks(16 * cfg.beats);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "fec lanes: replay of an acknowledged flit not flagged");

    // New data flits beyond the retry window
    source[1].frozen_ack = source[1].ack_value();
    source[1].freeze_ack = 1'b1;
    snz_tb_log::expect_begin();
    for (int n = 0; n < 13 * (int'(cfg.retry_depth) + 4) / 4; n++) source[0].add_packet(0, 64, 1'b1);
    for (int i = 0; i < 2000 && model.pending_wire() != 0; i++) run_clocks(16);
    source[1].freeze_ack = 1'b0;
    run_clocks(16 * cfg.beats);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "fec lanes: flits beyond the retry window not flagged");

    // A skipped sequence number, last because the monitor loses the order
    snz_tb_log::expect_begin();
    source[0].seq = 9'(source[0].seq + 1);
    source[0].add_packet(0, 64, 1'b1);
    run_clocks(16 * cfg.beats);
    caught = snz_tb_log::expect_end();
    snz_tb_log::check(caught != 0, "fec lanes: skipped sequence number not flagged");
    lmon[0].active = 1'b0;
    lmon[1].active = 1'b0;
  endtask

  initial begin
    snz_tb_cfg   cfg;
    snz_tb_cfg   fec_cfg;
    string       test_name;
    int unsigned seed;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    cfg = new(SMALL, seed);
    die_if.rst_n = 1'b0;
    #1;
    if (test_name == "all" || test_name == "crc") crc_checks(cfg);
    if (test_name == "all" || test_name == "fec") fec_checks(cfg);
    if (test_name == "all" || test_name == "loop") cxs_loop(cfg);
    if (test_name == "all" || test_name == "prbs") prbs_checks(cfg);
    if (test_name == "all" || test_name == "lanes") lane_checks(cfg);
    if (test_name == "all" || test_name == "fec_lanes") begin
      fec_cfg = new(SMALL, seed, 1'b1, 1'b1);
      fec_lane_checks(fec_cfg);
    end
    snz_tb_log::summary();
    if (snz_tb_log::failed != 0) $fatal(1, "%0d check(s) failed", snz_tb_log::failed);
    $finish;
  end

endmodule
