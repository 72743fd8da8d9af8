// =============================================================================
// snz_tb_reg_tests.svh
// Register, counter and interrupt tests
// =============================================================================

// -----------------------------------------------------------------------------
// One CXS flit driven by the test on an ingress port
// -----------------------------------------------------------------------------
class snz_tb_reg_flit;
  bit [511:0] data;
  bit [35:0]  cntl;
  bit [2:0]   prcltype;
  bit         last;
  bit         bad_data;
  bit         bad_cntl;
  bit         bad_prcltype;
  bit         bad_last;
  bit         no_credit;
  longint     at = -1;
  longint     sent_at = -1;
endclass

// -----------------------------------------------------------------------------
// Ingress port driven flit by flit, with parity and placement faults
// -----------------------------------------------------------------------------
// Takes over the pins from the CXS driver of its port. Flits leave in order,
// each on a credit unless marked otherwise, or in the exact clock given.
class snz_tb_reg_port;
  snz_tb_cfg            cfg;
  virtual snz_tb_cxs_if vif;
  virtual snz_tb_die_if dif;
  string                name;
  int                   credits;
  bit                   req;
  bit                   bad_valid;
  snz_tb_reg_flit       queue[$];
  longint               sent;

  function new(snz_tb_cfg c, virtual snz_tb_cxs_if v, virtual snz_tb_die_if d, string port_name);
    cfg  = c;
    vif  = v;
    dif  = d;
    name = port_name;
  endfunction

  // Flit builders
  function snz_tb_reg_flit blank(bit last);
    snz_tb_reg_flit f;
    f = new();
    for (int i = 0; i < 16; i++) f.data[32*i+:32] = $urandom();
    f.cntl     = '0;
    f.prcltype = 3'd0;
    f.last     = last;
    return f;
  endfunction

  function void set_field(snz_tb_reg_flit f, int unsigned pos, int unsigned width, int unsigned value);
    for (int unsigned k = 0; k < width; k++) f.cntl[pos+k] = value[k];
  endfunction

  // Packets of one slot each in slots 0 to count - 1
  function snz_tb_reg_flit single_slots(int unsigned count, bit last);
    snz_tb_reg_flit f;
    f = blank(last);
    for (int unsigned n = 0; n < count; n++) begin
      f.cntl[cfg.start_pos(n)] = 1'b1;
      set_field(f, cfg.start_ptr_pos(n), cfg.start_ptr_w, n);
      f.cntl[cfg.end_pos(n)] = 1'b1;
      set_field(f, cfg.end_ptr_pos(n), cfg.end_ptr_w, 4 * n + 3);
    end
    return f;
  endfunction

  // One packet of one slot that starts in the given slot
  function snz_tb_reg_flit at_slot(int unsigned slot, bit last);
    snz_tb_reg_flit f;
    f = blank(last);
    f.cntl[cfg.start_pos(0)] = 1'b1;
    set_field(f, cfg.start_ptr_pos(0), cfg.start_ptr_w, slot);
    f.cntl[cfg.end_pos(0)] = 1'b1;
    set_field(f, cfg.end_ptr_pos(0), cfg.end_ptr_w, 4 * slot + 3);
    return f;
  endfunction

  // First, middle and closing flits of a packet that fills whole flits
  function snz_tb_reg_flit long_first();
    snz_tb_reg_flit f;
    f = blank(1'b0);
    f.cntl[cfg.start_pos(0)] = 1'b1;
    set_field(f, cfg.start_ptr_pos(0), cfg.start_ptr_w, 0);
    return f;
  endfunction

  function snz_tb_reg_flit long_end(bit last);
    snz_tb_reg_flit f;
    f = blank(last);
    f.cntl[cfg.end_pos(0)] = 1'b1;
    set_field(f, cfg.end_ptr_pos(0), cfg.end_ptr_w, cfg.cxs_bytes / 4 - 1);
    return f;
  endfunction

  function void push(snz_tb_reg_flit f);
    queue.push_back(f);
  endfunction

  task wait_empty(int unsigned timeout);
    int unsigned count;
    count = 0;
    while (queue.size() != 0 && count < timeout) begin
      @(posedge vif.clk);
      count++;
    end
    snz_tb_log::check(queue.size() == 0, $sformatf("%s: %0d flit(s) not sent within %0d clocks (%0d credits)",
                                                   name, queue.size(), timeout, credits));
    repeat (2) @(posedge vif.clk);
  endtask

  task activate(int unsigned timeout);
    int unsigned count;
    req   = 1'b1;
    count = 0;
    while (!(vif.activeack === 1'b1 && credits > 0) && count < timeout) begin
      @(posedge vif.clk);
      count++;
    end
    snz_tb_log::check(vif.activeack === 1'b1 && credits > 0,
                      $sformatf("%s: no CXSACTIVEACK with a credit within %0d clocks", name, timeout));
  endtask

  function void drive();
    snz_tb_reg_flit f;
    bit             valid;
    f     = null;
    valid = 1'b0;
    if (queue.size() != 0) begin
      if (queue[0].at >= 0) begin
        if (snz_tb_cycle >= queue[0].at) begin
          f = queue.pop_front();
          snz_tb_log::check(snz_tb_cycle == f.at && credits > 0,
                            $sformatf("%s: timed flit for clock %0d sent in clock %0d with %0d credits",
                                      name, f.at, snz_tb_cycle, credits));
        end
      end else if (queue[0].no_credit || credits > 0) begin
        f = queue.pop_front();
      end
    end
    if (f != null) begin
      valid     = 1'b1;
      f.sent_at = snz_tb_cycle;
      if (credits > 0) credits--;
      sent++;
      vif.data        = f.data;
      vif.datachk     = odd_parity(f.data, 8 * cfg.cxs_bytes) ^ 64'(f.bad_data);
      vif.cntl        = f.cntl;
      vif.cntlchk     = 5'(odd_parity({476'b0, f.cntl}, cfg.cntl_w)) ^ 5'(f.bad_cntl);
      vif.prcltype    = f.prcltype;
      vif.prcltypechk = ~^f.prcltype ^ f.bad_prcltype;
      vif.last        = f.last;
      vif.lastchk     = ~f.last ^ f.bad_last;
    end else begin
      vif.data        = '0;
      vif.datachk     = odd_parity('0, 8 * cfg.cxs_bytes);
      vif.cntl        = '0;
      vif.cntlchk     = 5'(odd_parity('0, cfg.cntl_w));
      vif.prcltype    = '0;
      vif.prcltypechk = 1'b1;
      vif.last        = 1'b0;
      vif.lastchk     = 1'b1;
    end
    vif.valid        = valid;
    vif.validchk     = bad_valid ? valid : ~valid;
    bad_valid        = 1'b0;
    vif.crdrtn       = 1'b0;
    vif.crdrtnchk    = 1'b1;
    vif.activereq    = req;
    vif.activereqchk = ~req;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!dif.rst_n) credits = 0;
      else if (vif.crdgnt === 1'b1) credits++;
      @(negedge vif.clk);
      drive();
    end
  endtask
endclass

class snz_tb_reg_tests;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  static string     map_name [$];
  static bit [11:0] map_addr [$];
  static string     map_access [$];
  static bit [31:0] map_reset [$];
  static bit [31:0] map_fields [$];

  static function string die_name(int unsigned d);
    return d == 0 ? "die A" : "die B";
  endfunction

  // BUILD as given by the parameter table of the interface section, release 1.0
  static function bit [31:0] build_value(snz_tb_env env);
    return {4'd1, 4'd0, 4'b0, 4'(env.cfg.spare_lanes), 8'(env.cfg.data_lanes), 4'(env.cfg.ports), 3'b0, env.cfg.is_small};
  endfunction

  // PRBS_FAIL[n] before the first PRBS step: every physical lane failing
  static function bit [31:0] lane_bits(snz_tb_env env, int unsigned n);
    bit [95:0] lanes;
    lanes = '0;
    for (int l = 0; l < int'(env.cfg.phys_lanes); l++) lanes[l] = 1'b1;
    return lanes[32*n+:32];
  endfunction

  static function bit [31:0] irq_bits(snz_tb_env env);
    bit [31:0] mask;
    mask = 32'h0000_007F;
    for (int p = 0; p < env.cfg.ports; p++) mask |= 32'h0111_1100 << p;
    return mask;
  endfunction

  static function bit [31:0] port_status_bits(snz_tb_env env);
    bit [31:0] mask;
    mask = '0;
    for (int p = 0; p < env.cfg.ports; p++) begin
      mask |= 32'h3 << (2 * p);
      mask |= 32'h3 << (8 + 2 * p);
      mask |= 32'h1 << (16 + p);
      mask |= 32'h1 << (20 + p);
    end
    return mask;
  endfunction

  // Reset table of dv/tests/cases/registers.txt, the part after the link-up
  // values
  static task load_map(snz_tb_env env);
    int    fd;
    bit    in_table;
    string line;
    map_name.delete();
    map_addr.delete();
    map_access.delete();
    map_reset.delete();
    map_fields.delete();
    fd = $fopen("dv/tests/cases/registers.txt", "r");
    if (fd == 0) begin
      snz_tb_log::fail("register map: dv/tests/cases/registers.txt not found, reset values unchecked");
      return;
    end
    in_table = 1'b0;
    while (!$feof(fd)) begin
      string     name;
      string     access;
      string     reset_text;
      string     fields_text;
      bit [11:0] addr;
      bit [31:0] value;
      int        count;
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0) continue;
      if (line.substr(0, 0) == "#") begin
        if (line.len() > 8 && line.substr(0, 7) == "# Reset ") in_table = 1'b1;
        continue;
      end
      if (!in_table) continue;
      count = $sscanf(line, "%s %h %s %s %s", name, addr, access, reset_text, fields_text);
      if (count <= 0) continue;
      if (count != 5) begin
        snz_tb_log::fail({"register map: unparsed line ", line});
        continue;
      end
      map_name.push_back(name);
      map_addr.push_back(addr);
      map_access.push_back(access);
      if (reset_text == "build") value = build_value(env);
      else if (reset_text == "lanes") value = lane_bits(env, (addr - 12'h080) / 4);
      else void'($sscanf(reset_text, "%h", value));
      map_reset.push_back(value);
      if (fields_text == "irq") value = irq_bits(env);
      else if (fields_text == "ports") value = port_status_bits(env);
      else void'($sscanf(fields_text, "%h", value));
      map_fields.push_back(value);
    end
    $fclose(fd);
    snz_tb_log::check(map_name.size() >= 40, $sformatf("register map: only %0d registers in the reset table",
                                                       map_name.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Access helpers
  // ---------------------------------------------------------------------------
  static task read_ok(snz_tb_env env, int unsigned d, bit [11:0] addr, output bit [31:0] value, input string label);
    bit slverr;
    env.apb[d].read(addr, value, slverr);
    snz_tb_log::check(!slverr, $sformatf("%s: read of 0x%03x ended with PSLVERR (%s)", env.apb[d].name, addr, label));
  endtask

  static task write_ok(snz_tb_env env, int unsigned d, bit [11:0] addr, bit [31:0] value, bit [3:0] strb,
                       string label);
    bit slverr;
    env.apb[d].write(addr, value, slverr, strb);
    snz_tb_log::check(!slverr, $sformatf("%s: write of %08x with PSTRB %h to 0x%03x ended with PSLVERR (%s)",
                                         env.apb[d].name, value, strb, addr, label));
  endtask

  static task expect_reg(snz_tb_env env, int unsigned d, bit [11:0] addr, bit [31:0] expected, string label);
    bit [31:0] value;
    read_ok(env, d, addr, value, label);
    snz_tb_log::check(value == expected, $sformatf("%s: 0x%03x reads %08x, expected %08x (%s)", env.apb[d].name,
                                                   addr, value, expected, label));
  endtask

  static task expect_error(snz_tb_env env, int unsigned d, bit write, bit [11:0] addr, bit [31:0] wdata,
                           string label);
    bit [31:0] rdata;
    bit        slverr;
    bit        done;
    env.apb[d].access(write, addr, wdata, rdata, slverr, done);
    snz_tb_log::check(done && slverr, $sformatf("%s: %s of 0x%03x completed without PSLVERR (%s)", env.apb[d].name,
                                                write ? "write" : "read", addr, label));
  endtask

  static function bit [31:0] strobe_merge(bit [31:0] old_value, bit [31:0] wdata, bit [3:0] strb,
                                          bit [31:0] fields);
    bit [31:0] bytes;
    for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
    return ((old_value & ~bytes) | (wdata & bytes)) & fields;
  endfunction

  // o_irq sampled on falling edges, where it is stable
  static task irq_level(snz_tb_env env, int unsigned d, bit level, string label);
    int unsigned wrong;
    wrong = 0;
    repeat (3) @(negedge env.dif[d].clk);
    repeat (24) begin
      @(negedge env.dif[d].clk);
      if (env.dif[d].irq !== level) wrong++;
    end
    snz_tb_log::check(wrong == 0, $sformatf("%s: o_irq not %0d in %0d of 24 clocks (%s)", env.apb[d].name, level,
                                            wrong, label));
  endtask

  // Status must read as expected, and o_irq follows status and enable for
  // every single-bit enable of the causes named, and for the whole set
  static task check_irq(snz_tb_env env, int unsigned d, bit [31:0] status, bit [31:0] causes, string label);
    bit [31:0] value;
    read_ok(env, d, 12'h050, value, label);
    snz_tb_log::check(value == status, $sformatf("%s: IRQ_STATUS reads %08x, expected %08x (%s)", env.apb[d].name,
                                                 value, status, label));
    for (int b = 0; b < 32; b++) begin
      if (!causes[b]) continue;
      write_ok(env, d, 12'h054, 32'h1 << b, 4'hF, label);
      irq_level(env, d, status[b], $sformatf("%s, only bit %0d enabled", label, b));
    end
    write_ok(env, d, 12'h054, ~causes, 4'hF, label);
    irq_level(env, d, |(status & ~causes & irq_bits(env)), $sformatf("%s, every other cause enabled", label));
    write_ok(env, d, 12'h054, 32'h0, 4'hF, label);
    irq_level(env, d, 1'b0, $sformatf("%s, nothing enabled", label));
  endtask

  // W1C of the causes named, with the enable set: status and o_irq drop
  static task clear_irq(snz_tb_env env, int unsigned d, ref bit [31:0] status, input bit [31:0] causes,
                        input string label);
    write_ok(env, d, 12'h054, causes, 4'hF, label);
    write_ok(env, d, 12'h050, causes, 4'hF, label);
    status &= ~causes;
    expect_reg(env, d, 12'h050, status, {label, ", after W1C"});
    irq_level(env, d, 1'b0, {label, ", after W1C with the causes enabled"});
    write_ok(env, d, 12'h054, 32'h0, 4'hF, label);
  endtask

  static task read_link_counters(snz_tb_env env, int unsigned d, output bit [31:0] value [9]);
    for (int i = 0; i < 9; i++) read_ok(env, d, 12'(12'h100 + 4 * i), value[i], "link counters");
  endtask

  static function string link_counter_name(int unsigned i);
    string names [9] = '{"CRC_ERRORS", "SEQ_ERRORS", "DUPLICATES", "NAKS_SENT", "NAKS_RECEIVED", "REPLAYS",
                         "REPLAY_TIMEOUTS", "RETRAINS", "LINK_DOWNS"};
    return names[i];
  endfunction

  // Lane monitor totals of one direction: replays seen on the wire
  static function longint wire_replays(snz_tb_env env, int unsigned d);
    return env.lmon[d].replay_starts + env.lmon[d].replay_restarts;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset values, access types, unmapped addresses and resets
  // ---------------------------------------------------------------------------
  static task reg_reset(snz_tb_env env);
    bit [31:0] value;
    bit [31:0] rdata;
    bit        slverr;
    bit        done;
    bit [11:0] unmapped [] = '{12'h008, 12'h00C, 12'h01C, 12'h028, 12'h058, 12'h06C, 12'h07C, 12'h08C, 12'h0FC,
                               12'h1FC, 12'h214, 12'h21C, 12'h280, 12'h308, 12'h340, 12'h444, 12'h500, 12'hFFC};
    bit [11:0] misaligned [] = '{12'h001, 12'h012, 12'h037, 12'h052, 12'h101, 12'h206};

    // PHY not ready, so the link stays in DISABLED
    env.reset(1'b0);
    env.clocks(50);
    load_map(env);

    // Reset values
    for (int d = 0; d < 2; d++) begin
      foreach (map_name[i]) begin
        env.apb[d].read(map_addr[i], value, slverr);
        snz_tb_log::check(!slverr && value == map_reset[i],
                          $sformatf("%s: %s at 0x%03x reads %08x (PSLVERR %0d) after reset, expected %08x",
                                    env.apb[d].name, map_name[i], map_addr[i], value, slverr, map_reset[i]));
      end
    end

    // Access types
    for (int d = 0; d < 2; d++) begin
      foreach (map_name[i]) begin
        string     label;
        bit [31:0] wdata;
        bit [3:0]  strb;
        label = $sformatf("%s at 0x%03x", map_name[i], map_addr[i]);
        case (map_access[i])
          "RO": begin
            expect_error(env, d, 1'b1, map_addr[i], ~map_reset[i], {label, ", read-only"});
            expect_reg(env, d, map_addr[i], map_reset[i], {label, " after a write to a read-only register"});
          end
          "RW": begin
            write_ok(env, d, map_addr[i], 32'hFFFF_FFFF, 4'hF, label);
            expect_reg(env, d, map_addr[i], map_fields[i], {label, " written with all ones"});
            write_ok(env, d, map_addr[i], 32'h0, 4'hF, label);
            expect_reg(env, d, map_addr[i], 32'h0, {label, " written with zero"});
            value = 32'h0;
            for (int k = 0; k < 4; k++) begin
              wdata = $urandom();
              strb  = 4'($urandom());
              write_ok(env, d, map_addr[i], wdata, strb, label);
              value = strobe_merge(value, wdata, strb, map_fields[i]);
              expect_reg(env, d, map_addr[i], value,
                         $sformatf("%s written with %08x under PSTRB %h", label, wdata, strb));
            end
            write_ok(env, d, map_addr[i], map_reset[i], 4'hF, label);
            expect_reg(env, d, map_addr[i], map_reset[i], {label, " restored"});
          end
          "W1C": begin
            write_ok(env, d, map_addr[i], 32'hFFFF_FFFF, 4'hF, label);
            expect_reg(env, d, map_addr[i], 32'h0, {label, " after a W1C of all ones with nothing set"});
          end
          "WC": begin
            write_ok(env, d, map_addr[i], $urandom(), 4'($urandom()), label);
            expect_reg(env, d, map_addr[i], 32'h0, {label, " after a write"});
          end
          default: snz_tb_log::fail({"register map: unknown access type ", map_access[i], " for ", map_name[i]});
        endcase
      end
    end

    // Unmapped and misaligned addresses: PSLVERR both ways and no effect
    for (int d = 0; d < 2; d++) begin
      foreach (unmapped[i]) begin
        expect_error(env, d, 1'b0, unmapped[i], '0, "unmapped address");
        expect_error(env, d, 1'b1, unmapped[i], 32'hFFFF_FFFF, "unmapped address");
      end
      foreach (misaligned[i]) begin
        expect_error(env, d, 1'b0, misaligned[i], '0, "misaligned address");
        expect_error(env, d, 1'b1, misaligned[i], 32'hFFFF_FFFE, "misaligned address");
      end
      foreach (map_name[i]) begin
        if (map_access[i] == "RW") begin
          expect_reg(env, d, map_addr[i], map_reset[i], $sformatf("%s after writes to unmapped and misaligned addresses",
                                                                  map_name[i]));
        end
      end
    end

    // Accesses in a core reset alone: PSLVERR and no effect
    write_ok(env, 0, 12'h034, 32'h0000_0345, 4'hF, "NAK_TIMEOUT before the core reset");
    @(posedge env.dif[0].clk);
    for (int d = 0; d < 2; d++) env.dif[d].rst_n <= 1'b0;
    env.clocks(20);
    for (int d = 0; d < 2; d++) begin
      expect_error(env, d, 1'b0, 12'h000, '0, "read of ID in core reset");
      expect_error(env, d, 1'b1, 12'h030, 32'h0000_0777, "write of REPLAY_TIMEOUT in core reset");
      expect_error(env, d, 1'b1, 12'h054, 32'h0000_0001, "write of IRQ_ENABLE in core reset");
      expect_error(env, d, 1'b1, 12'h100, 32'h0, "write of CRC_ERRORS in core reset");
      expect_error(env, d, 1'b0, 12'h034, '0, "read of NAK_TIMEOUT in core reset");
    end

    // First PCLK cycle after the core reset ends: an access completes normally
    @(posedge env.dif[0].clk);
    for (int d = 0; d < 2; d++) env.dif[d].rst_n <= 1'b1;
    fork
      env.apb[0].access(1'b1, 12'h030, 32'h0000_0123, rdata, slverr, done);
      begin
        bit [31:0] id_value;
        bit        id_error;
        bit        id_done;
        env.apb[1].access(1'b0, 12'h000, '0, id_value, id_error, id_done);
        snz_tb_log::check(id_done && !id_error && id_value == 32'h534E_5A44,
                          $sformatf("die B APB: ID read in the first PCLK cycle after the core reset gives %08x, PSLVERR %0d",
                                    id_value, id_error));
      end
    join
    snz_tb_log::check(done && !slverr, "die A APB: REPLAY_TIMEOUT write in the first PCLK cycle after the core reset ended with PSLVERR");
    expect_reg(env, 0, 12'h030, 32'h0000_0123, "REPLAY_TIMEOUT written in the first PCLK cycle after the core reset");
    expect_reg(env, 0, 12'h034, 32'h0000_0200, "NAK_TIMEOUT after the core reset");
    expect_reg(env, 1, 12'h030, 32'h0000_0200, "REPLAY_TIMEOUT of die B after the core reset");

    // APB reset alone: registers kept, the first PCLK cycle carries an access
    for (int d = 0; d < 2; d++) begin
      @(negedge env.aif[d].pclk);
      env.aif[d].presetn = 1'b0;
      env.apb[d].idle();
      repeat (3) @(negedge env.aif[d].pclk);
      env.aif[d].presetn = 1'b1;
      env.aif[d].psel    = 1'b1;
      env.aif[d].penable = 1'b0;
      env.aif[d].pwrite  = 1'b1;
      env.aif[d].paddr   = 12'h038;
      env.aif[d].pwdata  = 32'h0000_0009;
      env.aif[d].pstrb   = 4'hF;
      @(negedge env.aif[d].pclk);
      env.aif[d].penable = 1'b1;
      done   = 1'b0;
      slverr = 1'b0;
      for (int i = 0; i < 256 && !done; i++) begin
        @(posedge env.aif[d].pclk);
        if (env.aif[d].pready) begin
          done   = 1'b1;
          slverr = env.aif[d].pslverr;
        end
      end
      @(negedge env.aif[d].pclk);
      env.apb[d].idle();
      snz_tb_log::check(done && !slverr, $sformatf("%s: write in the first PCLK cycle after an APB reset: PREADY %0d, PSLVERR %0d",
                                                   env.apb[d].name, done, slverr));
      expect_reg(env, d, 12'h038, 32'h0000_0009, "RETRAIN_THRESHOLD written in the first PCLK cycle after an APB reset");
      expect_reg(env, d, 12'h030, d == 0 ? 32'h0000_0123 : 32'h0000_0200, "REPLAY_TIMEOUT kept through an APB reset");
      write_ok(env, d, 12'h038, 32'h0000_0004, 4'hF, "RETRAIN_THRESHOLD restored");
    end
    write_ok(env, 0, 12'h030, 32'h0000_0200, 4'hF, "REPLAY_TIMEOUT restored");

    // Link up with the registers back at their reset values
    for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;
    env.wait_link(300000);
    for (int d = 0; d < 2; d++) begin
      expect_reg(env, d, 12'h014, 32'h0000_00B6, "LINK_STATUS after link up");
      expect_reg(env, d, 12'h050, 32'h0000_0001, "IRQ_STATUS after link up");
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Link counters against the flits corrupted on the lanes
  // ---------------------------------------------------------------------------
  static longint silent [2];
  static longint seq_expect [2];
  static longint retrain_expect;

  // Every link counter of both dies against the lane monitors. replay_slack
  // allows one replay start per retrain that found nothing to replay, which
  // the lanes cannot show. The replay after a retrain resends flits whose
  // acknowledge was still on its way, which the far die drops as duplicates,
  // so after a retrain DUPLICATES is bounded by the flits replayed.
  static task check_link_counters(snz_tb_env env, string label, int unsigned replay_slack);
    bit [31:0] value [9];
    for (int d = 0; d < 2; d++) begin
      longint expected [9];
      read_link_counters(env, d, value);
      expected[0] = env.lmon[1-d].corrupted - silent[1-d];
      expected[1] = seq_expect[d];
      expected[2] = retrain_expect == 0 ? 0 : env.lmon[1-d].replays;
      expected[3] = env.lmon[d].naks;
      expected[4] = env.lmon[1-d].naks;
      expected[5] = wire_replays(env, d);
      expected[6] = 0;
      expected[7] = retrain_expect;
      expected[8] = 0;
      $display("MEASURE %s %s: CRC_ERRORS %0d SEQ_ERRORS %0d DUPLICATES %0d NAKS_SENT %0d NAKS_RECEIVED %0d REPLAYS %0d REPLAY_TIMEOUTS %0d RETRAINS %0d LINK_DOWNS %0d",
               label, die_name(d), value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7],
               value[8]);
      for (int i = 0; i < 9; i++) begin
        bit ok;
        string range_text;
        range_text = "";
        if (i == 5) begin
          ok = value[i] >= expected[i] && value[i] <= expected[i] + replay_slack;
          if (replay_slack != 0) range_text = $sformatf(" to %0d", expected[i] + replay_slack);
        end else if (i == 2 && retrain_expect != 0) begin
          ok = value[i] <= expected[i];
        end else begin
          ok = value[i] == expected[i];
        end
        snz_tb_log::check(ok, $sformatf("%s: %s %s is %0d, expected%s %0d%s", label, die_name(d),
                                        link_counter_name(i), value[i], i == 2 && retrain_expect != 0 ? " at most" : "",
                                        expected[i], i == 5 ? range_text : ""));
      end
      snz_tb_log::check(value[5] <= value[4] + value[6] + retrain_expect,
                        $sformatf("%s: %s REPLAYS %0d above NAKs received, timer expiries and retrains", label,
                                  die_name(d), value[5]));
    end
  endtask

  // One data flit of die t corrupted in each of three bursts
  static task data_errors(snz_tb_env env, int unsigned t);
    longint corrupted0;
    corrupted0 = env.lmon[t].corrupted_data;
    for (int k = 0; k < 3; k++) begin
      env.clocks(1500);
      env.lmon[t].corrupt_seq(8'(env.lmon[t].next_seq + 8'd10), 0);
    end
    env.clocks(2000);
    snz_tb_log::check(env.lmon[t].corrupted_data - corrupted0 == 3,
                      $sformatf("reg_link_counters: %0d of 3 data flits of %s corrupted", env.lmon[t].corrupted_data - corrupted0,
                                env.lmon[t].name));
  endtask

  static task reg_link_counters(snz_tb_env env);
    bit [31:0] status [2];
    longint    start_cycle;
    longint    corrupted0;
    longint    data0;
    longint    idles0;
    longint    flits0;
    bit [31:0] value [9];
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      silent[d]     = 0;
      seq_expect[d] = 0;
      status[d]     = 32'h0000_0001;
    end
    retrain_expect = 0;
    check_link_counters(env, "reg_link_counters after link up", 0);

    // Idle flits corrupted each way
    for (int t = 0; t < 2; t++) begin
      env.lmon[t].idle_every = env.cfg.is_small ? 150 : 500;
      env.clocks(6000);
      env.lmon[t].idle_every = 0;
      env.clocks(2000);
    end
    check_link_counters(env, "reg_link_counters after idle flit errors", 0);

    // Data flits corrupted under traffic, one direction at a time
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    data_errors(env, 0);
    data_errors(env, 1);
    env.stop_traffic();
    env.drain(300000);
    check_link_counters(env, "reg_link_counters after data flit errors", 0);
    for (int d = 0; d < 2; d++) begin
      status[d] |= 32'h0000_0010;
      check_irq(env, d, status[d], 32'h0000_0011, "crc_error after flit errors");
    end

    // Register retrain under traffic
    env.add_packets(64'd1_000_000_000);
    env.clocks(1000);
    write_ok(env, 0, 12'h010, 32'h0000_0003, 4'hF, "retrain request");
    retrain_expect = 1;
    start_cycle = snz_tb_cycle;
    while (!(env.lmon[0].data_breaks == 1 && env.lmon[1].data_breaks == 1 && env.lmon[0].in_data
             && env.lmon[1].in_data) && snz_tb_cycle - start_cycle < 40000) begin
      env.clocks(16);
    end
    env.clocks(2000);
    env.stop_traffic();
    env.drain(300000);
    check_link_counters(env, "reg_link_counters after a retrain", 0);
    for (int d = 0; d < 2; d++) begin
      status[d] |= 32'h0000_0004;
      check_irq(env, d, status[d], 32'h0000_0007, "retrain");
    end

    // Retrain with every flit A->B corrupted from its end until data has been
    // sent. Those flits come before the first good flit, so they count
    // nothing, and the first good flit, an idle flit ahead, is a sequence
    // error outside discard state.
    write_ok(env, 0, 12'h010, 32'h0000_0003, 4'hF, "second retrain request");
    retrain_expect = 2;
    start_cycle = snz_tb_cycle;
    while (env.lmon[0].in_data && snz_tb_cycle - start_cycle < 20000) env.clocks(1);
    env.lmon[0].corrupt_all = 1'b1;
    corrupted0 = env.lmon[0].corrupted;
    while (!env.lmon[0].in_data && snz_tb_cycle - start_cycle < 40000) env.clocks(1);
    flits0 = env.lmon[0].flits;
    while (env.lmon[0].flits - flits0 < 8 && snz_tb_cycle - start_cycle < 40000) env.clocks(1);
    data0 = env.lmon[0].data_new;
    env.drv[0][0].pkt_limit += 2;
    env.model.last_progress = snz_tb_cycle;
    while (env.lmon[0].data_new == data0 && snz_tb_cycle - start_cycle < 40000) env.clocks(1);
    idles0 = env.lmon[0].idles;
    while (env.lmon[0].idles - idles0 < 2 && snz_tb_cycle - start_cycle < 40000) env.clocks(1);
    env.lmon[0].corrupt_all = 1'b0;
    silent[0] += env.lmon[0].corrupted - corrupted0;
    seq_expect[1] = 1;
    snz_tb_log::check(env.lmon[0].data_new > data0 && env.lmon[0].corrupted > corrupted0,
                      $sformatf("reg_link_counters: the second retrain did not end with data flits corrupted (%0d data flits, %0d corrupted)",
                                env.lmon[0].data_new - data0, env.lmon[0].corrupted - corrupted0));
    $display("MEASURE reg_link_counters: %0d flits A->B corrupted before the first good flit after the retrain",
             env.lmon[0].corrupted - corrupted0);
    env.drain(300000);
    check_link_counters(env, "reg_link_counters after a retrain with lost flits", 1);
    check_irq(env, 0, status[0], 32'h0000_0004, "second retrain");
    check_irq(env, 1, status[1], 32'h0000_0014, "second retrain");

    // W1C of each cause, then every counter cleared by one write
    for (int d = 0; d < 2; d++) begin
      clear_irq(env, d, status[d], 32'h0000_0015, "link causes");
      for (int i = 0; i < 9; i++) begin
        write_ok(env, d, 12'(12'h100 + 4 * i), $urandom(), 4'($urandom()), "counter clear");
      end
      read_link_counters(env, d, value);
      for (int i = 0; i < 9; i++) begin
        snz_tb_log::check(value[i] == 0, $sformatf("reg_link_counters: %s %s reads %0d after a clear", die_name(d),
                                                   link_counter_name(i), value[i]));
      end
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Replay timer below the round trip
  // ---------------------------------------------------------------------------
  // With no flit corrupted, every replay of die A is started by its timer and
  // every replayed flit reaches die B after its original, as a duplicate.
  static task reg_replay_timeout(snz_tb_env env);
    bit [31:0] value [2][9];
    bit [31:0] status [2];
    env.bring_up();
    write_ok(env, 0, 12'h030, 32'd64, 4'hF, "REPLAY_TIMEOUT");
    env.traffic(64, 64, 1, 0, 0);
    for (int burst = 0; burst < 8; burst++) begin
      for (int p = 0; p < env.cfg.ports; p++) env.drv[0][p].pkt_limit += 40;
      env.model.last_progress = snz_tb_cycle;
      env.drain(100000);
      env.clocks(1000);
    end
    for (int d = 0; d < 2; d++) read_link_counters(env, d, value[d]);
    $display("MEASURE reg_replay_timeout: die A REPLAY_TIMEOUTS %0d REPLAYS %0d RETRAINS %0d, die B DUPLICATES %0d, lanes A->B %0d replay(s) of %0d flits",
             value[0][6], value[0][5], value[0][7], value[1][2], wire_replays(env, 0), env.lmon[0].replays);
    snz_tb_log::check(value[0][6] != 0, "reg_replay_timeout: die A REPLAY_TIMEOUTS is 0 with a 64-clock timer");
    snz_tb_log::check(value[0][5] == wire_replays(env, 0),
                      $sformatf("reg_replay_timeout: die A REPLAYS %0d, %0d replays on the lanes", value[0][5],
                                wire_replays(env, 0)));
    if (value[0][7] == 0) begin
      snz_tb_log::check(value[0][6] == value[0][5],
                        $sformatf("reg_replay_timeout: die A REPLAY_TIMEOUTS %0d, REPLAYS %0d with no retrain",
                                  value[0][6], value[0][5]));
    end else begin
      snz_tb_log::check(value[0][6] <= value[0][5],
                        $sformatf("reg_replay_timeout: die A REPLAY_TIMEOUTS %0d above REPLAYS %0d", value[0][6],
                                  value[0][5]));
    end
    snz_tb_log::check(value[1][2] == env.lmon[0].replays,
                      $sformatf("reg_replay_timeout: die B DUPLICATES %0d, %0d flits replayed on the lanes",
                                value[1][2], env.lmon[0].replays));
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(value[d][7] == env.lmon[d].data_breaks && value[1-d][7] == value[d][7],
                        $sformatf("reg_replay_timeout: %s RETRAINS %0d, %0d break(s) in data on %s", die_name(d),
                                  value[d][7], env.lmon[d].data_breaks, env.lmon[d].name));
      for (int i = 0; i < 5; i++) begin
        bit [31:0] expected;
        if (d == 1 && i == 2) continue;
        expected = 0;
        snz_tb_log::check(value[d][i] == expected, $sformatf("reg_replay_timeout: %s %s is %0d, expected 0",
                                                             die_name(d), link_counter_name(i), value[d][i]));
      end
      snz_tb_log::check(value[d][8] == 0, $sformatf("reg_replay_timeout: %s LINK_DOWNS %0d", die_name(d), value[d][8]));
    end
    snz_tb_log::check(value[1][5] == wire_replays(env, 1) && value[1][6] == 0,
                      $sformatf("reg_replay_timeout: die B REPLAYS %0d and REPLAY_TIMEOUTS %0d with no data from B",
                                value[1][5], value[1][6]));
    for (int d = 0; d < 2; d++) begin
      status[d] = 32'h0000_0001;
      if (value[d][7] != 0) status[d] |= 32'h0000_0004;
    end
    status[0] |= 32'h0000_0020;
    check_irq(env, 0, status[0], 32'h0000_0020, "replay_timeout");
    check_irq(env, 1, status[1], 32'h0000_0020, "replay_timeout on die A only");
    clear_irq(env, 0, status[0], 32'h0000_0020, "replay_timeout");
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Link down by disable and by a far core reset
  // ---------------------------------------------------------------------------
  static task reg_link_down(snz_tb_env env);
    bit [31:0] value [9];
    bit [31:0] status [2];
    bit [31:0] link_status;
    bit        up;
    bit        down;
    longint    start_cycle;
    env.link_down_ok = 1'b1;
    env.bring_up();
    for (int d = 0; d < 2; d++) begin
      status[d] = 32'h0000_0001;
      check_irq(env, d, status[d], 32'h0000_0003, "after link up");
      clear_irq(env, d, status[d], 32'h0000_0001, "link_up");
    end

    // Disable from ACTIVE: DISABLED, a link_down interrupt but no LINK_DOWNS
    write_ok(env, 0, 12'h010, 32'h0000_0000, 4'hF, "link disable");
    start_cycle = snz_tb_cycle;
    link_status = 32'hFFFF_FFFF;
    while (link_status[5:0] != 6'd0 && snz_tb_cycle - start_cycle < 20000) begin
      env.model.last_progress = snz_tb_cycle;
      read_ok(env, 0, 12'h014, link_status, "LINK_STATUS after disable");
    end
    snz_tb_log::check(link_status[5:0] == 6'd0, $sformatf("reg_link_down: die A LINK_STATUS %08x after disable, expected DISABLED",
                                                          link_status));
    env.clocks(500);
    read_link_counters(env, 0, value);
    snz_tb_log::check(value[8] == 0 && value[7] == 0,
                      $sformatf("reg_link_down: die A LINK_DOWNS %0d and RETRAINS %0d after a disable from ACTIVE",
                                value[8], value[7]));
    status[0] |= 32'h0000_0002;
    check_irq(env, 0, status[0], 32'h0000_0003, "link disabled from ACTIVE");
    write_ok(env, 0, 12'h010, 32'h0000_0001, 4'hF, "link enable");
    env.wait_relink(300000, up);
    status[0] |= 32'h0000_0001;
    expect_reg(env, 0, 12'h050, status[0], "IRQ_STATUS after the link came back from a disable");
    expect_reg(env, 0, 12'h014, 32'h0000_00B6, "LINK_STATUS after the link came back from a disable");
    clear_irq(env, 0, status[0], 32'h0000_0003, "link_up and link_down after a disable");
    read_ok(env, 1, 12'h050, status[1], "IRQ_STATUS of die B after the far disable");
    write_ok(env, 1, 12'h050, status[1], 4'hF, "IRQ_STATUS of die B cleared");
    status[1] = 32'h0;
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < 9; i++) write_ok(env, d, 12'(12'h100 + 4 * i), 32'h0, 4'hF, "link counters cleared");
    end

    // Core reset of die B: die A goes through LINK_DOWN once
    @(posedge env.dif[1].clk);
    env.dif[1].rst_n <= 1'b0;
    env.clocks(200);
    @(posedge env.dif[1].clk);
    env.dif[1].rst_n <= 1'b1;
    env.wait_relink(300000, up);
    env.clocks(500);
    read_link_counters(env, 0, value);
    snz_tb_log::check(value[8] == 1 && value[7] == 0,
                      $sformatf("reg_link_down: die A LINK_DOWNS %0d and RETRAINS %0d after a far core reset, expected 1 and 0",
                                value[8], value[7]));

    // Flits cut by the far reset can reach die A with a bad CRC before its
    // link goes down, so crc_error follows CRC_ERRORS
    $display("MEASURE reg_link_down: die A CRC_ERRORS %0d after the far core reset", value[0]);
    if (value[0] != 0) status[0] |= 32'h0000_0010;
    read_link_counters(env, 1, value);
    for (int i = 0; i < 9; i++) begin
      snz_tb_log::check(value[i] == 0, $sformatf("reg_link_down: die B %s %0d after its own core reset", link_counter_name(i),
                                                 value[i]));
    end
    status[0] |= 32'h0000_0003;
    status[1] = 32'h0000_0001;
    check_irq(env, 0, status[0], 32'h0000_0013, "far core reset");
    check_irq(env, 1, status[1], 32'h0000_0013, "own core reset");
    clear_irq(env, 0, status[0], 32'h0000_0012, "link_down after a far core reset");
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // PRBS error counts per lane
  // ---------------------------------------------------------------------------
  // Bit 0 of a receive word is inverted, which breaks that word alone, so
  // each flip during the PRBS step is one bad word. One lane of A->B gets
  // more than 7 and fails, the others stay in use.
  static task reg_lane_errors(snz_tb_env env);
    int unsigned flips [2][68];
    bit [67:0]   failing [2];
    int unsigned lanes [$];
    longint      start_cycle;
    bit [31:0]   value;
    bit          up;
    int unsigned fail_lane;
    env.reset(1'b0);
    for (int d = 0; d < 2; d++) begin
      failing[d] = '0;
      for (int l = 0; l < 68; l++) flips[d][l] = 0;
    end

    // Lanes and counts, spares included
    for (int d = 0; d < 2; d++) begin
      lanes.delete();
      for (int k = 0; k < 6; k++) lanes.push_back(env.rng.range(0, env.cfg.phys_lanes - 1));
      foreach (lanes[k]) flips[d][lanes[k]] = 1 + k;
    end
    fail_lane = env.rng.range(0, env.cfg.data_lanes - 1);
    flips[0][fail_lane] = 9;
    failing[0][fail_lane] = 1'b1;
    for (int d = 0; d < 2; d++) begin
      string text;
      text = "";
      for (int l = 0; l < env.cfg.phys_lanes; l++) if (flips[d][l] != 0) text = {text, $sformatf(" %0d:%0d", l, flips[d][l])};
      snz_tb_log::info($sformatf("%s: PRBS word errors (lane:count)%s", env.lmon[d].name, text));
    end

    // Flips 80 clocks into the PRBS step, one word in four
    for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;
    start_cycle = snz_tb_cycle;
    while (!(env.lmon[0].prbs_on && env.lmon[1].prbs_on) && snz_tb_cycle - start_cycle < 100000) env.clocks(1);
    snz_tb_log::check(env.lmon[0].prbs_on && env.lmon[1].prbs_on, "reg_lane_errors: no PRBS step within 100000 clocks");
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < env.cfg.phys_lanes; l++) begin
        for (int unsigned k = 0; k < flips[d][l]; k++) begin
          env.pif[d].flip_cycle[env.pif[d].flip_count] = env.lmon[d].prbs_start + 80 + 4 * k;
          env.pif[d].flip_lane[env.pif[d].flip_count]  = l;
          env.pif[d].flip_count++;
        end
      end
    end
    env.wait_link(300000);
    for (int d = 0; d < 2; d++) snz_tb_log::check(env.lmon[d].prbs_runs == 1, $sformatf("reg_lane_errors %s: %0d PRBS steps",
                                                                                     env.lmon[d].name, env.lmon[d].prbs_runs));

    // Counts at the receiving die, failing lanes in the maps
    for (int d = 0; d < 2; d++) begin
      for (int n = 0; n < 17; n++) begin
        bit [31:0] expected;
        expected = '0;
        for (int k = 0; k < 4; k++) begin
          if (4 * n + k < int'(env.cfg.phys_lanes)) expected[8*k+:8] = 8'(flips[d][4*n+k]);
        end
        expect_reg(env, 1 - d, 12'(12'h400 + 4 * n), expected,
                   $sformatf("LANE_ERRORS[%0d] for the words corrupted on %s", n, env.lmon[d].name));
      end
    end
    for (int d = 0; d < 2; d++) begin
      bit [95:0] wide;
      wide = 96'(failing[d]);
      for (int n = 0; n < 3; n++) begin
        expect_reg(env, d, 12'(12'h060 + 4 * n), wide[32*n+:32], $sformatf("TX_FAIL_MAP[%0d] of %s", n, env.lmon[d].name));
        expect_reg(env, 1 - d, 12'(12'h070 + 4 * n), wide[32*n+:32], $sformatf("RX_FAIL_MAP[%0d] of %s", n, env.lmon[d].name));
        expect_reg(env, 1 - d, 12'(12'h080 + 4 * n), wide[32*n+:32], $sformatf("PRBS_FAIL[%0d] of %s", n, env.lmon[d].name));
      end
      foreach (env.lmon[d].used[i]) begin
        snz_tb_log::check(!failing[d][env.lmon[d].used[i]],
                          $sformatf("reg_lane_errors %s: failing lane %0d in use", env.lmon[d].name, env.lmon[d].used[i]));
      end
    end

    // Counts are kept through traffic and cleared by the next PRBS step
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(env.cfg.is_small ? 60 : 100);
    env.drain(300000);
    for (int d = 0; d < 2; d++) begin
      for (int n = 0; n < 17; n++) begin
        bit [31:0] expected;
        expected = '0;
        for (int k = 0; k < 4; k++) begin
          if (4 * n + k < int'(env.cfg.phys_lanes)) expected[8*k+:8] = 8'(flips[d][4*n+k]);
        end
        expect_reg(env, 1 - d, 12'(12'h400 + 4 * n), expected,
                   $sformatf("LANE_ERRORS[%0d] for %s after traffic", n, env.lmon[d].name));
      end
    end
    write_ok(env, 0, 12'h010, 32'h0000_0003, 4'hF, "retrain request");
    start_cycle = snz_tb_cycle;
    while (!(env.lmon[0].data_breaks == 1 && env.lmon[0].in_data && env.lmon[1].in_data)
           && snz_tb_cycle - start_cycle < 40000) env.clocks(16);
    env.clocks(500);
    for (int d = 0; d < 2; d++) begin
      for (int n = 0; n < 17; n++) expect_reg(env, d, 12'(12'h400 + 4 * n), 32'h0, $sformatf("LANE_ERRORS[%0d] after a clean retrain", n));
      for (int n = 0; n < 3; n++) begin
        expect_reg(env, d, 12'(12'h060 + 4 * n), 32'h0, $sformatf("TX_FAIL_MAP[%0d] after a clean retrain", n));
        expect_reg(env, d, 12'(12'h070 + 4 * n), 32'h0, $sformatf("RX_FAIL_MAP[%0d] after a clean retrain", n));
        expect_reg(env, d, 12'(12'h080 + 4 * n), 32'h0, $sformatf("PRBS_FAIL[%0d] after a clean retrain", n));
      end
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Port counters and causes
  // ---------------------------------------------------------------------------
  // Expected port counters: ingress (dropped, data parity, control errors,
  // placement, group overflow) and egress (closed, control errors)
  static longint exp_ing [2][4][5];
  static longint exp_egr [2][4][2];

  static task check_port_counters(snz_tb_env env, string label);
    string ing_names [5] = '{"ING_DROPPED", "ING_DATA_PARITY", "ING_CTRL_PARITY", "ING_PLACEMENT", "ING_GROUP_OVERFLOW"};
    string egr_names [2] = '{"EGR_CLOSED", "EGR_CTRL_PARITY"};
    bit [31:0] value;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < 4; p++) begin
        for (int i = 0; i < 5; i++) begin
          read_ok(env, d, 12'(12'h200 + 12'h020 * p + 4 * i), value, label);
          snz_tb_log::check(value == exp_ing[d][p][i], $sformatf("%s: %s %s[%0d] is %0d, expected %0d", label,
                                                                 die_name(d), ing_names[i], p, value, exp_ing[d][p][i]));
        end
        for (int i = 0; i < 2; i++) begin
          read_ok(env, d, 12'(12'h300 + 12'h010 * p + 4 * i), value, label);
          snz_tb_log::check(value == exp_egr[d][p][i], $sformatf("%s: %s %s[%0d] is %0d, expected %0d", label,
                                                                 die_name(d), egr_names[i], p, value, exp_egr[d][p][i]));
        end
      end
    end
  endtask

  // Die A ingress port p is driven by the test. Stream A->B p is kept out of
  // the scoreboard, and the CXS driver of die B ingress p stays idle, so the
  // ingress monitor of die A port p is moved onto those quiet pins.
  static function snz_tb_reg_port take_port(snz_tb_env env, int unsigned p);
    snz_tb_reg_port port;
    port = new(env.cfg, env.ing_vif[0][p], env.dif[0], $sformatf("die A ingress %0d (test)", p));
    env.drv[0][p].enabled = 1'b0;
    env.imon[0][p].vif    = env.ing_vif[1][p];
    env.emon[1][p].sink   = null;
    fork
      port.run();
    join_none
    return port;
  endfunction

  static task reg_port_counters(snz_tb_env env);
    snz_tb_reg_port port [4];
    bit [31:0]      status [2];
    bit [31:0]      value;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < 4; p++) begin
        for (int i = 0; i < 5; i++) exp_ing[d][p][i] = 0;
        for (int i = 0; i < 2; i++) exp_egr[d][p][i] = 0;
      end
    end

    // Die A egress ports get no credit, so a quarantine clear that resets
    // them leaves their responders nothing to take back
    for (int p = 0; p < env.cfg.ports; p++) env.rsp[0][p].max_credit = 0;
    env.bring_up();
    env.lmon[0].model = null;
    for (int p = 0; p < env.cfg.ports; p++) port[p] = take_port(env, p);
    for (int d = 0; d < 2; d++) begin
      status[d] = 32'h0000_0001;
      clear_irq(env, d, status[d], 32'h0000_0001, "link_up");
    end
    check_port_counters(env, "reg_port_counters after link up");

    for (int p = 0; p < env.cfg.ports; p++) begin
      string          label;
      snz_tb_reg_flit f;
      int unsigned    n;
      label = $sformatf("reg_port_counters port %0d", p);

      // A flit in STOP: dropped whole, a control error without quarantine
      f = port[p].single_slots(2, 1'b1);
      f.no_credit = 1'b1;
      port[p].push(f);
      port[p].wait_empty(100);
      exp_ing[0][p][0] += 2;
      exp_ing[0][p][2] += 1;
      env.clocks(20);
      check_port_counters(env, {label, ", flit in STOP"});
      expect_reg(env, 0, 12'h050, status[0], {label, ", IRQ_STATUS after a flit in STOP"});

      // A wrong ing_quarantine bit is cleared here so that it is reported once
      write_ok(env, 0, 12'h050, 32'h1 << (8 + p), 4'hF, label);

      // Good flits, then one parity error on each of CXSDATA, CXSCNTL,
      // CXSPRCLTYPE and CXSLAST
      port[p].activate(2000);
      port[p].push(port[p].single_slots(1, 1'b1));
      port[p].push(port[p].single_slots(env.cfg.pkts_per_flit, 1'b1));
      for (int k = 0; k < 4; k++) begin
        f = port[p].single_slots(1, 1'b1);
        f.bad_data     = k == 0;
        f.bad_cntl     = k == 1;
        f.bad_prcltype = k == 2;
        f.bad_last     = k == 3;
        port[p].push(f);
      end
      port[p].wait_empty(1000);
      exp_ing[0][p][1] += 4;
      env.clocks(20);
      check_port_counters(env, {label, ", data parity"});
      status[0] |= 32'h1 << (12 + p);
      check_irq(env, 0, status[0], 32'h1 << (12 + p), {label, ", ing_data_parity"});
      clear_irq(env, 0, status[0], 32'h1 << (12 + p), {label, ", ing_data_parity"});

      // Placement: a packet that starts in slot 1 of an empty flit
      port[p].push(port[p].at_slot(1, 1'b1));
      port[p].push(port[p].single_slots(1, 1'b1));
      port[p].wait_empty(1000);
      exp_ing[0][p][3] += 1;
      exp_ing[0][p][0] += 1;
      env.clocks(20);
      check_port_counters(env, {label, ", placement"});
      status[0] |= 32'h1 << (16 + p);
      check_irq(env, 0, status[0], 32'h1 << (16 + p), {label, ", ing_placement"});
      clear_irq(env, 0, status[0], 32'h1 << (16 + p), {label, ", ing_placement"});

      // Group overflow on a packet end, then inside a packet of 40 slots,
      // which the far egress cuts and counts as closed
      n = 32 / env.cfg.pkts_per_flit;
      for (int k = 0; k <= n; k++) port[p].push(port[p].single_slots(env.cfg.pkts_per_flit, k == n));
      port[p].push(port[p].long_first());
      for (int k = 1; k < 40 / env.cfg.cxs_slots - 1; k++) port[p].push(port[p].blank(1'b0));
      port[p].push(port[p].long_end(1'b1));
      port[p].wait_empty(4000);
      exp_ing[0][p][4] += 2;
      exp_egr[1][p][0] += 1;
      env.clocks(3000);
      check_port_counters(env, {label, ", group overflow"});
      status[0] |= 32'h1 << (20 + p);
      check_irq(env, 0, status[0], 32'h1 << (20 + p), {label, ", ing_group_overflow"});
      clear_irq(env, 0, status[0], 32'h1 << (20 + p), {label, ", ing_group_overflow"});

      // Parity on CXSVALID: quarantine, then a flit dropped whole
      port[p].bad_valid = 1'b1;
      env.clocks(20);
      exp_ing[0][p][2] += 1;
      read_ok(env, 0, 12'h018, value, label);
      snz_tb_log::check(value[16+p], $sformatf("%s: PORT_STATUS %08x without ing_quarantined after CXSVALID parity",
                                              label, value));
      f = port[p].single_slots(env.cfg.pkts_per_flit, 1'b1);
      f.no_credit = 1'b1;
      port[p].push(f);
      port[p].wait_empty(100);
      exp_ing[0][p][0] += env.cfg.pkts_per_flit;
      env.clocks(20);
      check_port_counters(env, {label, ", quarantine"});
      status[0] |= 32'h1 << (8 + p);
      check_irq(env, 0, status[0], 32'h1 << (8 + p), {label, ", ing_quarantine"});
      clear_irq(env, 0, status[0], 32'h1 << (8 + p), {label, ", ing_quarantine"});

      // Quarantine clear: the port is reset to STOP with no credit, and
      // both of its CXS interfaces with it
      port[p].req = 1'b0;
      env.clocks(4);
      write_ok(env, 0, 12'h020, 32'h1 << (4 + p), 4'hF, {label, ", quarantine_clear"});
      port[p].credits = 0;
      env.clocks(20);
      read_ok(env, 0, 12'h018, value, label);
      snz_tb_log::check(!value[16+p] && value[2*p+:2] == 2'd0,
                        $sformatf("%s: PORT_STATUS %08x after quarantine_clear, expected ingress %0d in STOP and not quarantined",
                                  label, value, p));
      expect_reg(env, 0, 12'h020, 32'h0, {label, ", PORT_CTRL reads quarantine_clear as zero"});
      port[p].activate(2000);
      port[p].push(port[p].single_slots(1, 1'b1));
      port[p].wait_empty(1000);
      env.clocks(20);
      check_port_counters(env, {label, ", after quarantine_clear"});

      // Parity on CXSCRDGNT at die B egress p, which is idle
      @(negedge env.dif[1].clk);
      #1;
      env.egr_vif[1][p].crdgntchk = env.egr_vif[1][p].crdgnt;
      env.clocks(20);
      exp_egr[1][p][1] += 1;
      read_ok(env, 1, 12'h018, value, label);
      snz_tb_log::check(value[20+p], $sformatf("%s: die B PORT_STATUS %08x without egr_quarantined after CXSCRDGNT parity",
                                              label, value));
      check_port_counters(env, {label, ", egress quarantine"});
      status[1] |= 32'h1 << (24 + p);
      check_irq(env, 1, status[1], 32'h1 << (24 + p), {label, ", egr_quarantine"});
      clear_irq(env, 1, status[1], 32'h1 << (24 + p), {label, ", egr_quarantine"});
      expect_reg(env, 0, 12'h050, status[0], {label, ", die A IRQ_STATUS at the end"});
    end

    // Every port counter cleared by one write
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < env.cfg.ports; p++) begin
        for (int i = 0; i < 5; i++) begin
          write_ok(env, d, 12'(12'h200 + 12'h020 * p + 4 * i), $urandom(), 4'($urandom()), "port counter clear");
          exp_ing[d][p][i] = 0;
        end
        for (int i = 0; i < 2; i++) begin
          write_ok(env, d, 12'(12'h300 + 12'h010 * p + 4 * i), $urandom(), 4'($urandom()), "port counter clear");
          exp_egr[d][p][i] = 0;
        end
      end
    end
    check_port_counters(env, "reg_port_counters after clears");
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // APB accesses that meet an event in the same clock
  // ---------------------------------------------------------------------------
  // A write of die A with its setup phase driven on the falling PCLK edge
  // seen in clock start, and o_irq watched on falling i_clk edges. fall is
  // the first clock in which o_irq reads low, or -1.
  static task timed_write(snz_tb_env env, bit [11:0] addr, bit [31:0] wdata, output longint start,
                          output longint fall, output bit slverr);
    bit [31:0] rdata;
    bit        done;
    bit        finished;
    fall     = -1;
    finished = 1'b0;
    @(negedge env.aif[0].pclk);
    start = snz_tb_cycle;
    fork
      begin
        env.apb[0].access(1'b1, addr, wdata, rdata, slverr, done);
        finished = 1'b1;
      end
      begin
        for (int i = 0; i < 120 && fall < 0; i++) begin
          @(negedge env.dif[0].clk);
          if (env.dif[0].irq !== 1'b1) fall = snz_tb_cycle;
        end
      end
    join
  endtask

  // Clock of the first falling edge with o_irq high, counted from the clock
  // in which a flit with bad CXSDATA parity is driven
  static task event_latency(snz_tb_env env, snz_tb_reg_port port, output longint latency);
    snz_tb_reg_flit f;
    longint         at;
    @(negedge env.dif[0].clk);
    at = snz_tb_cycle + 2;
    f = port.single_slots(1, 1'b1);
    f.bad_data = 1'b1;
    f.at = at;
    port.push(f);
    latency = -1;
    for (int i = 0; i < 60 && latency < 0; i++) begin
      @(negedge env.dif[0].clk);
      if (env.dif[0].irq === 1'b1) latency = snz_tb_cycle - at;
    end
  endtask

  // Status bit set again, o_irq high
  static task arm(snz_tb_env env, snz_tb_reg_port port);
    longint latency;
    event_latency(env, port, latency);
    env.clocks(10);
  endtask

  static task reg_meet(snz_tb_env env);
    snz_tb_reg_port port;
    longint         rise;
    longint         fall_delay;
    longint         start;
    longint         fall;
    bit             slverr;
    bit [31:0]      value;
    int unsigned    judged;
    bit [11:0]      parity_counter;
    int             first_kept;
    int             last_seen;
    parity_counter = 12'h204;
    env.bring_up();
    env.lmon[0].model = null;
    port = take_port(env, 0);
    port.activate(2000);
    write_ok(env, 0, 12'h050, 32'hFFFF_FFFF, 4'hF, "IRQ_STATUS cleared");
    write_ok(env, 0, 12'h054, 32'h0000_1000, 4'hF, "ing_data_parity of port 0 enabled");

    // Latency from the bad flit to o_irq, and from a W1C setup to o_irq
    event_latency(env, port, rise);
    snz_tb_log::check(rise > 0, "reg_meet: o_irq never rose for a data parity error on port 0");
    env.clocks(10);
    timed_write(env, 12'h050, 32'h0000_1000, start, fall, slverr);
    fall_delay = fall - start;
    snz_tb_log::check(fall > 0 && !slverr, "reg_meet: o_irq never fell for a W1C of ing_data_parity");
    $display("MEASURE reg_meet: o_irq rises %0d clocks after the bad flit and falls %0d clocks after the W1C setup phase",
             rise, fall_delay);

    // W1C against the event, offsets -2 to +2 from the clock in which both
    // would change o_irq. Each trial is judged only when a W1C alone just
    // before and just after gives the same delay, because PCLK and i_clk
    // drift against each other.
    judged = 0;
    for (int trial = 0; trial < 40 && rise > 0 && fall > 0; trial++) begin
      int        offset;
      longint    delay_before;
      longint    delay_after;
      longint    trial_start;
      longint    trial_fall;
      bit        slverr_trial;
      bit [31:0] status;
      offset = trial % 5 - 2;
      arm(env, port);
      timed_write(env, 12'h050, 32'h0000_1000, start, fall, slverr);
      delay_before = fall - start;
      arm(env, port);
      fork
        timed_write(env, 12'h050, 32'h0000_1000, trial_start, trial_fall, slverr_trial);
        begin
          snz_tb_reg_flit f;
          @(negedge env.aif[0].pclk);
          f = port.single_slots(1, 1'b1);
          f.bad_data = 1'b1;
          f.at = snz_tb_cycle + delay_before - rise + offset;
          port.push(f);
        end
      join
      env.clocks(40);
      read_ok(env, 0, 12'h050, status, "IRQ_STATUS after a W1C against its source");
      write_ok(env, 0, 12'h050, 32'h0000_1000, 4'hF, "IRQ_STATUS cleared");
      env.clocks(10);
      arm(env, port);
      timed_write(env, 12'h050, 32'h0000_1000, start, fall, slverr);
      delay_after = fall - start;
      if (delay_before != delay_after) continue;
      judged++;
      snz_tb_log::check(status[12] == (offset >= 0),
                        $sformatf("reg_meet: W1C with the source %0d clock(s) %s the clearing clock leaves ing_data_parity %0d, expected %0d",
                                  offset < 0 ? -offset : offset, offset < 0 ? "before" : "after or in", status[12],
                                  offset >= 0));
      if (offset == 0) begin
        snz_tb_log::check(trial_fall < 0, $sformatf("reg_meet: o_irq fell in clock %0d for a W1C in the clock of its source",
                                                    trial_fall));
      end
    end
    $display("MEASURE reg_meet: %0d of 40 W1C trials judged with a stable delay", judged);
    snz_tb_log::check(judged >= 10, $sformatf("reg_meet: only %0d W1C trials with a stable delay", judged));

    // Counter clear and counter read against the event. The clock in which
    // the counter takes an event is not visible at the pins, so each sweep
    // must give 0 up to one offset and 1 from the next, with no other value.
    // Each access is placed by a W1C probe just before it and judged only if
    // a probe just after gives the same delay.
    // A clear keeps the events from offset first_kept on, and a read shows
    // those up to last_seen. Both are performed in the same clock for the
    // same PCLK phase, and a read in the clock of an event returns the value
    // before it, so last_seen is first_kept - 1.
    first_kept = 99;
    last_seen  = 99;
    for (int kind = 0; kind < 2; kind++) begin
      bit step_seen;
      bit single_step;
      step_seen   = 1'b0;
      single_step = 1'b1;
      for (int offset = -8; offset <= 8; offset++) begin
        snz_tb_reg_flit f;
        bit [31:0]      rdata;
        bit             done;
        bit             expect_first;
        longint         delay_before;
        longint         delay_after;
        arm(env, port);
        timed_write(env, 12'h050, 32'h0000_1000, start, fall, slverr);
        delay_before = fall - start;
        write_ok(env, 0, parity_counter, 32'h0, 4'hF, "ING_DATA_PARITY cleared");
        fork
          begin
            @(negedge env.aif[0].pclk);
            env.apb[0].access(kind == 0, parity_counter, 32'h0, rdata, slverr, done);
          end
          begin
            @(negedge env.aif[0].pclk);
            f = port.single_slots(1, 1'b1);
            f.bad_data = 1'b1;
            f.at = snz_tb_cycle + delay_before - rise + offset;
            port.push(f);
          end
        join
        snz_tb_log::check(done && !slverr, "reg_meet: counter access ended with PSLVERR");
        env.clocks(40);
        if (kind == 0) begin
          read_ok(env, 0, parity_counter, value, "ING_DATA_PARITY after a clear against its event");
        end else begin
          value = rdata;
          expect_reg(env, 0, parity_counter, 32'h1, "ING_DATA_PARITY after a read against its event");
        end
        snz_tb_log::check(value <= 1, $sformatf("reg_meet: ING_DATA_PARITY %s at offset %0d gives %0d",
                                                kind == 0 ? "clear" : "read", offset, value));
        write_ok(env, 0, 12'h050, 32'h0000_1000, 4'hF, "IRQ_STATUS cleared");
        arm(env, port);
        timed_write(env, 12'h050, 32'h0000_1000, start, fall, slverr);
        delay_after = fall - start;
        if (delay_before != delay_after) continue;

        // The clear sweep steps from 0 to 1, the read sweep from 1 to 0
        expect_first = kind == 0 ? 1'b0 : 1'b1;
        if (value[0] != expect_first && !step_seen) begin
          step_seen = 1'b1;
          if (kind == 0) first_kept = offset;
          else last_seen = offset - 1;
        end else if (value[0] == expect_first && step_seen) begin
          single_step = 1'b0;
        end
      end
      snz_tb_log::check(single_step && step_seen,
                        $sformatf("reg_meet: ING_DATA_PARITY %s sweep from -8 to 8 is not a single step",
                                  kind == 0 ? "clear" : "read"));
    end
    $display("MEASURE reg_meet: a counter clear keeps an event from offset %0d, a read shows it up to offset %0d",
             first_kept, last_seen);
    snz_tb_log::check(first_kept != 99 && last_seen == first_kept - 1,
                      $sformatf("reg_meet: a clear keeps events from offset %0d but a read shows them up to %0d",
                                first_kept, last_seen));
    env.clocks(2000);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "reg_reset":          reg_reset(env);
      "reg_link_counters":  reg_link_counters(env);
      "reg_replay_timeout": reg_replay_timeout(env);
      "reg_link_down":      reg_link_down(env);
      "reg_lane_errors":    reg_lane_errors(env);
      "reg_port_counters":  reg_port_counters(env);
      "reg_meet":           reg_meet(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
