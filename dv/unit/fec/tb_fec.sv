// =============================================================================
// tb_fec.sv
// FEC encoder and decoder against the reference code
// =============================================================================

module tb_fec;
  import snz_tb_pkg::*;

  parameter bit SMALL = 1'b0;

  // ---------------------------------------------------------------------------
  // Code and bench constants
  // ---------------------------------------------------------------------------
  localparam int unsigned FLIT_BITS   = 2048;
  localparam int unsigned COVER_BITS  = 2016;
  localparam int unsigned CODEWORDS   = 4;
  localparam int unsigned SYMBOLS     = 64;
  localparam int unsigned PARITY_LOW  = 58;
  localparam int unsigned PARITY_HIGH = 59;
  localparam int unsigned CRC_BYTE    = 252;
  localparam int unsigned COVER_LEAD  = 3;
  localparam int unsigned ENC_LATENCY = 1;
  localparam int unsigned DEC_LATENCY = 2;
  localparam int unsigned LANES_SMALL = 16;

  typedef bit [FLIT_BITS-1:0] flit_t;

  // ---------------------------------------------------------------------------
  // Clock and units
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic                      enc_cover_valid;
  logic [COVER_BITS-1:0]     enc_cover;
  logic                      enc_flit_valid;
  logic [FLIT_BITS-1:0]      enc_flit;
  logic                      enc_out_valid;
  logic [FLIT_BITS-1:0]      enc_out;

  logic                      dec_valid;
  logic [FLIT_BITS-1:0]      dec_flit;
  logic                      dec_out_valid;
  logic [FLIT_BITS-1:0]      dec_out;
  logic [CODEWORDS-1:0]      dec_corrected;
  logic [CODEWORDS-1:0]      dec_uncorrectable;
  logic [CODEWORDS-1:0][5:0] dec_symbol;
  logic [CODEWORDS-1:0][5:0] dec_lane;

  snz_fec_enc u_enc (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cover_valid (enc_cover_valid),
    .i_cover       (enc_cover),
    .i_flit_valid  (enc_flit_valid),
    .i_flit        (enc_flit),
    .o_flit_valid  (enc_out_valid),
    .o_flit        (enc_out)
  );

  // Decoder input from the bench, or from the encoder with an error mask
  logic                 loop;
  logic                 drive_valid;
  logic [FLIT_BITS-1:0] drive_flit;
  logic [FLIT_BITS-1:0] loop_mask;

  assign dec_valid = loop ? enc_out_valid : drive_valid;
  assign dec_flit  = loop ? enc_out ^ loop_mask : drive_flit;

  snz_fec_dec #(
    .SMALL (SMALL)
  ) u_dec (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_valid         (dec_valid),
    .i_flit          (dec_flit),
    .o_valid         (dec_out_valid),
    .o_flit          (dec_out),
    .o_corrected     (dec_corrected),
    .o_uncorrectable (dec_uncorrectable),
    .o_symbol        (dec_symbol),
    .o_lane          (dec_lane)
  );

  // ---------------------------------------------------------------------------
  // Flit helpers
  // ---------------------------------------------------------------------------
  snz_tb_rng rng;
  longint    now;

  function automatic flit_t random_flit();
    flit_t flit;
    for (int w = 0; w < FLIT_BITS / 32; w++) flit[32*w+:32] = rng.next();
    return flit;
  endfunction

  function automatic flit_t zero_parity(flit_t flit);
    flit[8*4*PARITY_LOW+:64] = '0;
    return flit;
  endfunction

  function automatic flit_t symbol_error(flit_t flit, int unsigned codeword, int unsigned symbol,
                                         bit [7:0] value);
    flit[8*(4*symbol+codeword)+:8] ^= value;
    return flit;
  endfunction

  function automatic bit [7:0] nonzero_byte();
    return 8'(rng.range(1, 255));
  endfunction

  // Per-codeword fields in decimal, so that failures group by kind
  function automatic string fields(bit [CODEWORDS-1:0][5:0] value);
    return $sformatf("%0d/%0d/%0d/%0d", value[0], value[1], value[2], value[3]);
  endfunction

  // Logical lane of symbol j
  function automatic bit [5:0] lane_of(int unsigned symbol);
    return SMALL ? 6'(symbol % LANES_SMALL) : 6'(symbol);
  endfunction

  // Encoded flit: the reference encoder's output, with the CRC checked
  // against the bench's own CRC-32 of bytes 0 to 251 taken with zero parity.
  function automatic flit_t encode(flit_t data);
    flit_t     flit;
    flit_t     bare;
    bit [31:0] crc;
    snz_tb_fec_encode(data, flit);
    bare = zero_parity(flit);
    crc  = snz_tb_crc32(bare[COVER_BITS-1:0]);
    snz_tb_log::check(flit[8*CRC_BYTE+:32] == crc, $sformatf("reference CRC %0d, bench %0d",
                                                               flit[8*CRC_BYTE+:32], crc));
    return flit;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboards, checked in the clock each result is due
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    flit_t  flit;
    flit_t  sent;
    int     id;
  } enc_expect_t;

  typedef struct {
    longint                    due;
    flit_t                     flit;
    bit [CODEWORDS-1:0]        corrected;
    bit [CODEWORDS-1:0]        uncorrectable;
    bit [CODEWORDS-1:0][5:0]   symbol;
    bit [CODEWORDS-1:0][5:0]   lane;
    string                     what;
  } dec_expect_t;

  enc_expect_t enc_board[$];
  dec_expect_t dec_board[$];
  int unsigned enc_seen;
  int unsigned dec_seen;

  task automatic check_encoder();
    enc_expect_t result;
    flit_t       parity_mask;
    bit [63:0]   syndromes;

    if (enc_board.size() != 0 && enc_board[0].due == now) begin
      result = enc_board.pop_front();
      snz_tb_log::check(enc_out_valid === 1'b1,
                        $sformatf("enc flit %0d: o_flit_valid missing", result.id));
      if (enc_out_valid !== 1'b1) return;
      enc_seen++;
      parity_mask = '0;
      parity_mask[8*4*PARITY_LOW+:64] = '1;
      snz_tb_log::check(enc_out === result.flit,
                        $sformatf("enc flit %0d: o_flit differs from reference", result.id));
      snz_tb_log::check((enc_out & ~parity_mask) === (result.sent & ~parity_mask),
                        $sformatf("enc flit %0d: bytes other than 232 to 239 changed", result.id));
      snz_tb_fec_syndromes(enc_out, syndromes);
      snz_tb_log::check(syndromes == '0,
                        $sformatf("enc flit %0d: syndromes %0d", result.id, syndromes));
    end else if (enc_out_valid !== 1'b0) begin
      snz_tb_log::fail($sformatf("enc: o_flit_valid %b with no flit due", enc_out_valid));
    end
  endtask

  task automatic check_decoder();
    dec_expect_t result;

    if (dec_board.size() != 0 && dec_board[0].due == now) begin
      result = dec_board.pop_front();
      snz_tb_log::check(dec_out_valid === 1'b1, $sformatf("dec %s: o_valid missing", result.what));
      if (dec_out_valid !== 1'b1) return;
      dec_seen++;
      snz_tb_log::check(dec_out === result.flit, $sformatf("dec %s: o_flit differs", result.what));
      snz_tb_log::check(dec_corrected === result.corrected,
                        $sformatf("dec %s: o_corrected %b, expected %b", result.what, dec_corrected,
                                  result.corrected));
      snz_tb_log::check(dec_uncorrectable === result.uncorrectable,
                        $sformatf("dec %s: o_uncorrectable %b, expected %b", result.what,
                                  dec_uncorrectable, result.uncorrectable));
      snz_tb_log::check(dec_symbol === result.symbol,
                        $sformatf("dec %s: o_symbol %s, expected %s", result.what,
                                  fields(dec_symbol), fields(result.symbol)));
      snz_tb_log::check(dec_lane === result.lane,
                        $sformatf("dec %s: o_lane %s, expected %s", result.what, fields(dec_lane),
                                  fields(result.lane)));
    end else if (dec_out_valid !== 1'b0) begin
      snz_tb_log::fail($sformatf("dec: o_valid %b with no flit due", dec_out_valid));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected decoder results
  // ---------------------------------------------------------------------------
  // From the specification: one symbol error in each listed codeword
  function automatic dec_expect_t expect_singles(flit_t encoded, bit [CODEWORDS-1:0] hit,
                                                 bit [CODEWORDS-1:0][5:0] symbol, string what);
    dec_expect_t result;
    result.flit          = zero_parity(encoded);
    result.corrected     = hit;
    result.uncorrectable = '0;
    result.symbol        = '0;
    result.lane          = '0;
    for (int c = 0; c < CODEWORDS; c++) begin
      if (hit[c]) begin
        result.symbol[c] = symbol[c];
        result.lane[c]   = lane_of(symbol[c]);
      end
    end
    result.what = what;
    return result;
  endfunction

  // From the reference decoder, with the lane of section 13.4.4
  function automatic dec_expect_t expect_reference(flit_t received, string what);
    dec_expect_t result;
    flit_t       corrected;
    bit [7:0]    status;
    bit [23:0]   positions;

    snz_tb_fec_decode(received, corrected, status, positions);
    result.flit = zero_parity(corrected);
    result.symbol = '0;
    result.lane = '0;
    for (int c = 0; c < CODEWORDS; c++) begin
      result.corrected[c]     = status[2*c+:2] == FEC_CORRECTED;
      result.uncorrectable[c] = status[2*c+:2] == FEC_UNCORRECTABLE;
      if (result.corrected[c]) begin
        result.symbol[c] = positions[6*c+:6];
        result.lane[c]   = lane_of(positions[6*c+:6]);
      end
    end
    result.what = what;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock stepping
  // ---------------------------------------------------------------------------
  // Staged for the next clock by the tests
  bit    enc_start;
  flit_t enc_data;
  bit    dec_start;
  flit_t dec_input;
  dec_expect_t dec_expect;

  // Covers wait three clocks for their flit
  typedef struct {
    longint due;
    flit_t  flit;
    int     id;
  } cover_t;

  cover_t      cover_pipe[$];
  int unsigned enc_count;
  flit_t       mask_at[longint];
  flit_t       loop_mask_of[int];
  dec_expect_t loop_expect[int];

  task automatic step();
    flit_t       encoded;
    flit_t       junk;
    cover_t      pending;
    dec_expect_t looped;

    // Encoder covers
    enc_cover_valid = enc_start;
    junk            = random_flit();
    enc_cover       = junk[COVER_BITS-1:0];
    if (enc_start) begin
      encoded      = encode(enc_data);
      pending.due  = now + COVER_LEAD;
      pending.flit = encoded;
      pending.id   = enc_count++;
      junk         = zero_parity(encoded);
      enc_cover    = junk[COVER_BITS-1:0];
      cover_pipe.push_back(pending);
    end

    // Encoder flits
    enc_flit_valid = 1'b0;
    enc_flit       = random_flit();
    if (cover_pipe.size() != 0 && cover_pipe[0].due == now) begin
      pending        = cover_pipe.pop_front();
      enc_flit_valid = 1'b1;
      enc_flit       = zero_parity(pending.flit);
      enc_board.push_back('{due: now + ENC_LATENCY, flit: pending.flit, sent: enc_flit,
                            id: pending.id});
      if (loop) begin
        looped = expect_singles(pending.flit, '0, '0, $sformatf("loop %0d clean", pending.id));
        if (loop_expect.exists(pending.id)) begin
          looped = loop_expect[pending.id];
          mask_at[now + ENC_LATENCY] = loop_mask_of[pending.id];
          loop_mask_of.delete(pending.id);
          loop_expect.delete(pending.id);
        end
        looped.due = now + ENC_LATENCY + DEC_LATENCY;
        dec_board.push_back(looped);
      end
    end

    // Error mask on the loop path, in the clock the encoder output is valid
    loop_mask = '0;
    if (mask_at.exists(now)) begin
      loop_mask = mask_at[now];
      mask_at.delete(now);
    end

    // Decoder input
    drive_valid = dec_start;
    drive_flit  = dec_start ? dec_input : random_flit();
    if (dec_start) begin
      dec_expect.due = now + DEC_LATENCY;
      dec_board.push_back(dec_expect);
    end

    enc_start = 1'b0;
    dec_start = 1'b0;

    @(negedge clk);
    now++;
    snz_tb_cycle = now;
    check_encoder();
    check_decoder();
  endtask

  task automatic drain();
    while (enc_board.size() != 0 || dec_board.size() != 0 || cover_pipe.size() != 0) step();
    repeat (4) step();
  endtask

  task automatic send_encoder(flit_t data);
    enc_start = 1'b1;
    enc_data  = data;
  endtask

  task automatic send_decoder(flit_t received, dec_expect_t result);
    dec_start  = 1'b1;
    dec_input  = received;
    dec_expect = result;
  endtask

  // Synchronous reset in mid-stream: results in flight are dropped
  task automatic reset_for(int unsigned clocks);
    rst_n = 1'b0;
    enc_board.delete();
    dec_board.delete();
    cover_pipe.delete();
    mask_at.delete();
    loop_mask_of.delete();
    loop_expect.delete();
    repeat (clocks) begin
      step();
      snz_tb_log::check(enc_out_valid === 1'b0 && dec_out_valid === 1'b0,
                        $sformatf("reset: output valid in reset (enc %b, dec %b)", enc_out_valid,
                                  dec_out_valid));
    end
    rst_n = 1'b1;
  endtask

  task automatic quiet_after_reset(string unit_name);
    repeat (8) begin
      step();
      snz_tb_log::check(enc_out_valid === 1'b0 && dec_out_valid === 1'b0,
                        $sformatf("%s reset: output valid after reset with no input", unit_name));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Encoder tests
  // ---------------------------------------------------------------------------
  task automatic enc_example();
    flit_t data;
    data = '0;
    send_encoder(data);
    repeat (COVER_LEAD) step();
    step();
    // Section 13.4.5: parity bytes of the idle flit
    snz_tb_log::check(enc_out_valid === 1'b1 && enc_out[8*232+:64] === 64'hBE75_999D_1816_C06C,
                      $sformatf("enc example: parity bytes %016h", enc_out[8*232+:64]));
    snz_tb_log::check(enc_out[8*CRC_BYTE+:32] === 32'hA663_59F1,
                      $sformatf("enc example: CRC %08h", enc_out[8*CRC_BYTE+:32]));
    drain();
  endtask

  task automatic enc_random(int unsigned count, int unsigned gap_percent, int unsigned interval);
    int unsigned sent;
    sent = 0;
    while (sent < count) begin
      if (!rng.percent(gap_percent) && (now % interval) == 0) begin
        send_encoder(random_flit());
        sent++;
      end
      step();
    end
    drain();
  endtask

  task automatic enc_patterns();
    send_encoder('0);
    step();
    send_encoder('1);
    step();
    for (int i = 0; i < 64; i++) begin
      send_encoder(i[0] ? '1 : '0);
      step();
    end
    // One byte set at a time, every clock
    for (int b = 0; b < FLIT_BITS / 8; b++) begin
      flit_t data;
      data = '0;
      data[8*b+:8] = 8'hFF;
      send_encoder(data);
      step();
    end
    drain();
  endtask

  task automatic enc_reset();
    repeat (40) begin
      send_encoder(random_flit());
      step();
    end
    reset_for(2);
    quiet_after_reset("enc");
    enc_random(200, 0, 1);

    // New flits from the first clock after reset
    repeat (40) begin
      send_encoder(random_flit());
      step();
    end
    reset_for(1);
    enc_random(200, 0, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Decoder tests
  // ---------------------------------------------------------------------------
  task automatic dec_singles();
    flit_t encoded;
    for (int c = 0; c < CODEWORDS; c++) begin
      for (int j = 0; j < SYMBOLS; j++) begin
        for (int v = 1; v < 256; v++) begin
          bit [CODEWORDS-1:0][5:0] symbol;
          encoded = encode(random_flit());
          symbol = '0;
          symbol[c] = 6'(j);
          send_decoder(symbol_error(encoded, c, j, 8'(v)),
                       expect_singles(encoded, 4'(1 << c), symbol,
                                      $sformatf("single c%0d j%0d v%0d", c, j, v)));
          step();
        end
      end
    end
    drain();
  endtask

  task automatic dec_doubles_random(int unsigned count);
    flit_t       received;
    int unsigned c;
    int unsigned first;
    int unsigned second;
    bit [7:0]    value;
    for (int n = 0; n < count; n++) begin
      c      = rng.range(0, CODEWORDS - 1);
      first  = rng.range(0, SYMBOLS - 1);
      second = (first + rng.range(1, SYMBOLS - 1)) % SYMBOLS;
      value  = nonzero_byte();
      received = symbol_error(encode(random_flit()), c, first, value);
      received = symbol_error(received, c, second, rng.percent(10) ? value : nonzero_byte());
      send_decoder(received, expect_reference(received,
                   $sformatf("double c%0d j%0d j%0d", c, first, second)));
      step();
    end
    drain();
  endtask

  // Every pair of symbols, once with equal errors and once with different
  // ones, the codeword by turns. Equal errors give S0 = 0, so only the
  // different ones can be miscorrected.
  task automatic dec_doubles_pairs();
    flit_t       received;
    int unsigned c;
    bit [7:0]    value;
    bit [7:0]    other;
    c = 0;
    for (int first = 0; first < SYMBOLS; first++) begin
      for (int second = first + 1; second < SYMBOLS; second++) begin
        for (int same = 0; same < 2; same++) begin
          value    = nonzero_byte();
          other    = 8'(rng.range(1, 254));
          other    = same ? value : (other >= value ? other + 1'b1 : other);
          received = symbol_error(encode(random_flit()), c, first, value);
          received = symbol_error(received, c, second, other);
          send_decoder(received, expect_reference(received,
                       $sformatf("pair c%0d j%0d j%0d same %0d", c, first, second, same)));
          step();
        end
        c = (c + 1) % CODEWORDS;
      end
    end
    drain();
  endtask

  task automatic dec_random_values(int unsigned count);
    flit_t received;
    for (int n = 0; n < count; n++) begin
      received = random_flit();
      send_decoder(received, expect_reference(received, $sformatf("random value %0d", n)));
      step();
      while (rng.percent(30)) step();
    end
    drain();
  endtask

  // One error in several codewords, and singles mixed with doubles
  task automatic dec_several(int unsigned count);
    flit_t                   encoded;
    flit_t                   received;
    bit [CODEWORDS-1:0]      hit;
    bit [CODEWORDS-1:0][5:0] symbol;
    bit                      doubles;
    int unsigned             j;
    for (int n = 0; n < count; n++) begin
      encoded  = encode(random_flit());
      received = encoded;
      hit      = 4'(rng.range(1, 15));
      symbol   = '0;
      doubles  = rng.percent(30);
      for (int c = 0; c < CODEWORDS; c++) begin
        if (hit[c]) begin
          symbol[c] = 6'(rng.range(0, SYMBOLS - 1));
          received  = symbol_error(received, c, symbol[c], nonzero_byte());
          if (doubles && rng.percent(50)) begin
            j        = (symbol[c] + rng.range(1, SYMBOLS - 1)) % SYMBOLS;
            received = symbol_error(received, c, j, nonzero_byte());
          end
        end
      end
      if (doubles) begin
        send_decoder(received, expect_reference(received, $sformatf("mixed %0d hit %b", n, hit)));
      end else begin
        send_decoder(received, expect_singles(encoded, hit, symbol,
                                              $sformatf("several %0d hit %b", n, hit)));
      end
      step();
    end
    drain();
  endtask

  // A whole 32-bit lane word is one symbol of each codeword
  task automatic dec_words();
    flit_t                   encoded;
    flit_t                   received;
    bit [CODEWORDS-1:0][5:0] symbol;
    for (int w = 0; w < SYMBOLS; w++) begin
      for (int k = 0; k < 4; k++) begin
        encoded  = encode(random_flit());
        received = encoded;
        for (int c = 0; c < CODEWORDS; c++) begin
          received = symbol_error(received, c, w, k == 0 ? 8'hFF : nonzero_byte());
          symbol[c] = 6'(w);
        end
        send_decoder(received, expect_singles(encoded, '1, symbol,
                                              $sformatf("word %0d pass %0d", w, k)));
        step();
      end
    end
    drain();
  endtask

  task automatic dec_clean(int unsigned count);
    flit_t encoded;
    for (int n = 0; n < count + 2; n++) begin
      encoded = encode(n == 0 ? '0 : n == 1 ? '1 : random_flit());
      send_decoder(encoded, expect_singles(encoded, '0, '0, $sformatf("clean %0d", n)));
      step();
    end
    drain();
  endtask

  // Section 13.4.5 through the decoder
  task automatic dec_example();
    flit_t                   encoded;
    flit_t                   received;
    bit [CODEWORDS-1:0][5:0] symbol;
    encoded = encode('0);
    received = encoded;
    received[8*77+:8] ^= 8'h5A;
    symbol = '0;
    symbol[1] = 6'd19;
    send_decoder(received, expect_singles(encoded, 4'b0010, symbol, "example byte 77"));
    step();
    snz_tb_log::check(lane_of(19) == (SMALL ? 6'd3 : 6'd19), "example lane of symbol 19");
    received = encoded;
    received[0] ^= 1'b1;
    received[32] ^= 1'b1;
    send_decoder(received, expect_reference(received, "example bytes 0 and 4"));
    step();
    snz_tb_log::check(dec_board[$].uncorrectable == 4'b0001, "example bytes 0 and 4 uncorrectable");
    drain();
  endtask

  // Encoder output straight into the decoder, some with an error on the way
  task automatic loop_test(int unsigned count, int unsigned interval);
    flit_t                   encoded;
    flit_t                   mask;
    bit [CODEWORDS-1:0][5:0] symbol;
    int unsigned             c;
    int unsigned             j;
    int unsigned             id;
    int unsigned             sent;
    loop = 1'b1;
    sent = 0;
    while (sent < count) begin
      if ((now % interval) == 0) begin
        id = enc_count;
        send_encoder(random_flit());
        if (rng.percent(50)) begin
          // The encoded flit is known once the reference encodes it
          encoded = encode(enc_data);
          c = rng.range(0, CODEWORDS - 1);
          j = rng.range(0, SYMBOLS - 1);
          mask = symbol_error('0, c, j, nonzero_byte());
          symbol = '0;
          symbol[c] = 6'(j);
          loop_expect[id] = expect_singles(encoded, 4'(1 << c), symbol,
                                           $sformatf("loop %0d c%0d j%0d", id, c, j));
          loop_mask_of[id] = mask;
        end
        sent++;
      end
      step();
    end
    drain();
    loop = 1'b0;
  endtask

  task automatic dec_reset();
    repeat (40) begin
      flit_t encoded;
      encoded = encode(random_flit());
      send_decoder(encoded, expect_singles(encoded, '0, '0, "before reset"));
      step();
    end
    reset_for(2);
    quiet_after_reset("dec");
    dec_clean(100);

    // New flits from the first clock after reset
    repeat (40) begin
      flit_t                   encoded;
      bit [CODEWORDS-1:0][5:0] symbol;
      encoded   = encode(random_flit());
      symbol    = '0;
      symbol[2] = 6'd7;
      send_decoder(symbol_error(encoded, 2, 7, 8'h81),
                   expect_singles(encoded, 4'b0100, symbol, "before reset"));
      step();
    end
    reset_for(1);
    dec_several(200);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng = new(seed, 32'hFEC0_0001);
    now = 0;
    loop = 1'b0;
    enc_start = 1'b0;
    dec_start = 1'b0;
    enc_count = 0;
    enc_seen = 0;
    dec_seen = 0;

    rst_n = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    quiet_after_reset("initial");

    enc_example();
    enc_patterns();
    enc_random(4000, 0, 1);
    enc_random(2000, 40, 1);
    enc_random(1000, 0, 4);
    enc_reset();

    dec_example();
    dec_clean(1000);
    dec_singles();
    dec_doubles_pairs();
    dec_doubles_random(4000);
    dec_random_values(2000);
    dec_several(2000);
    dec_words();
    dec_reset();

    loop_test(2000, 1);
    loop_test(500, 4);

    snz_tb_log::info($sformatf("%0d encoder flits and %0d decoder flits checked", enc_seen,
                               dec_seen));
    snz_tb_log::summary();
    if (snz_tb_log::failed != 0) $fatal(1, "%0d check(s) failed", snz_tb_log::failed);
    $finish;
  end

endmodule
