-- =============================================================================
-- selective_replay.m
-- Selective replay model of FEC-mode link_tx and link_rx
-- =============================================================================

const
  SEQ_MOD     : 8;
  RETRY_DEPTH : 4;
  FIRST_ID    : 3;
  NUM_PACKETS : 6;
  QUEUE_DEPTH : 2;
  NAK_DEPTH   : 1;
  FWD_DEPTH   : 2;
  REV_DEPTH   : 1;

type
  id_t         : FIRST_ID..FIRST_ID+NUM_PACKETS;
  seq_t        : 0..SEQ_MOD-1;
  row_t        : 0..RETRY_DEPTH-1;
  offset_t     : 0..RETRY_DEPTH;
  run_len_t    : 1..RETRY_DEPTH;
  queue_slot_t : 0..QUEUE_DEPTH-1;
  queue_cnt_t  : 0..QUEUE_DEPTH;
  nak_slot_t   : 0..NAK_DEPTH-1;
  nak_cnt_t    : 0..NAK_DEPTH;
  fwd_slot_t   : 0..FWD_DEPTH-1;
  fwd_cnt_t    : 0..FWD_DEPTH;
  rev_slot_t   : 0..REV_DEPTH-1;
  rev_cnt_t    : 0..REV_DEPTH;
  kind_t       : enum { DATA, IDLE };

  -- The sequence field is id mod SEQ_MOD. The id itself is a checker value.
  -- An idle flit carries the next new id.
  flit_t : record
    kind : kind_t;
    id   : id_t;
  end;

  run_t : record
    first : seq_t;
    count : run_len_t;
  end;

  -- Header fields of a reverse flit, with the acknowledge as the next
  -- expected id (acknowledge + 1).
  back_t : record
    ack_next : id_t;
    nak      : boolean;
    run      : run_t;
  end;

var
  retrain_on     : boolean;
  retraining     : boolean;

  -- Transmitter
  tx_next        : id_t;
  tx_oldest      : id_t;
  tx_retry       : array [row_t] of id_t;
  tx_queue       : array [queue_slot_t] of run_t;
  tx_queue_count : queue_cnt_t;

  -- Receiver
  rx_expected    : id_t;
  rx_next_seen   : id_t;
  rx_held        : array [row_t] of boolean;
  rx_buffer      : array [row_t] of id_t;
  rx_nak         : array [nak_slot_t] of run_t;
  rx_nak_count   : nak_cnt_t;

  -- Channels
  fwd            : array [fwd_slot_t] of flit_t;
  fwd_count      : fwd_cnt_t;
  rev            : array [rev_slot_t] of back_t;
  rev_count      : rev_cnt_t;

-- -----------------------------------------------------------------------------
-- Sequence arithmetic as the RTL does it
-- -----------------------------------------------------------------------------
function seq(id : id_t) : seq_t;
begin
  return id % SEQ_MOD;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function outstanding() : seq_t;
begin
  return seq_diff(seq(tx_next), seq(tx_oldest));
end;

-- Receive buffer row of the number at an offset from e
function rx_row(offset : offset_t) : row_t;
begin
  return ((seq(rx_expected) + offset) % SEQ_MOD) % RETRY_DEPTH;
end;

function rx_offset(id : id_t) : seq_t;
begin
  return seq_diff(seq(id), seq(rx_expected));
end;

function missing(offset : offset_t) : boolean;
begin
  return offset < rx_offset(rx_next_seen) & !rx_held[rx_row(offset)];
end;

function run_length(start : offset_t) : offset_t;
var
  length : offset_t;
begin
  length := 0;
  for k : offset_t do
    if k >= start & k = start + length & missing(k) then
      length := length + 1;
    endif;
  endfor;
  return length;
end;

function missing_runs() : offset_t;
var
  runs : offset_t;
begin
  runs := 0;
  for k : offset_t do
    if missing(k) & (k = 0 | !missing(k-1)) then
      runs := runs + 1;
    endif;
  endfor;
  return runs;
end;

function held_count() : offset_t;
var
  held : offset_t;
begin
  held := 0;
  for r : row_t do
    if rx_held[r] then held := held + 1; endif;
  endfor;
  return held;
end;

-- -----------------------------------------------------------------------------
-- Transmitter helpers
-- -----------------------------------------------------------------------------
function read_retry(number : seq_t) : id_t;
begin
  assert seq_diff(number, seq(tx_oldest)) < outstanding()
    "replay of a number outside the retry window";
  return tx_retry[number % RETRY_DEPTH];
end;

procedure free_acknowledged(advance : seq_t);
begin
  for i : row_t do
    if i < advance then
      undefine tx_retry[(seq(tx_oldest) + i) % SEQ_MOD % RETRY_DEPTH];
    endif;
  endfor;
  tx_oldest := tx_oldest + advance;
end;

procedure pop_queue();
begin
  for i : queue_slot_t do
    if i > 0 & i < tx_queue_count then tx_queue[i-1] := tx_queue[i]; endif;
  endfor;
  tx_queue_count := tx_queue_count - 1;
  undefine tx_queue[tx_queue_count];
end;

-- Numbers acknowledged after their run was queued are skipped at the head.
-- Their rows are free, and the receiver has already delivered them.
procedure skip_acknowledged();
var
  offset : seq_t;
  behind : seq_t;
begin
  for i : queue_slot_t do
    if tx_queue_count > 0 then
      offset := seq_diff(tx_queue[0].first, seq(tx_oldest));
      if offset >= RETRY_DEPTH then
        behind := SEQ_MOD - offset;
        if tx_queue[0].count <= behind then
          cover true "queued run wholly acknowledged before its replay";
          pop_queue();
        else
          cover true "queued run partly acknowledged before its replay";
          tx_queue[0].first := (tx_queue[0].first + behind) % SEQ_MOD;
          tx_queue[0].count := tx_queue[0].count - behind;
        endif;
      endif;
    endif;
  endfor;
end;

function queued(number : seq_t) : boolean;
begin
  for i : queue_slot_t do
    if i < tx_queue_count &
       seq_diff(number, tx_queue[i].first) < tx_queue[i].count then
      return true;
    endif;
  endfor;
  return false;
end;

-- Keep the numbers of a received run that are sent and unacknowledged
procedure take_run(run : run_t);
var
  ahead  : seq_t;
  behind : seq_t;
  sent   : seq_t;
  first  : seq_t;
  count  : offset_t;
begin
  ahead  := seq_diff(run.first, seq(tx_oldest));
  behind := seq_diff(seq(tx_oldest), run.first);
  sent   := outstanding();
  if ahead < sent then
    first := run.first;
    count := (run.count < sent - ahead) ? run.count : sent - ahead;
  elsif behind < run.count then
    first := seq(tx_oldest);
    count := (run.count - behind < sent) ? run.count - behind : sent;
  else
    first := 0;
    count := 0;
  endif;

  cover count > 0 & first != run.first "stale run clipped at the transmitter";
  cover count = 0 & sent > 0 "stale run wholly acknowledged on arrival";
  if count > 0 then
    assert seq_diff(first, seq(tx_oldest)) + count <= sent
      "NAK run outside the retry window";
    if tx_queue_count = QUEUE_DEPTH then
      cover true "NAK dropped at a full replay queue";
    else
      cover tx_queue_count > 0 "second NAK run queued";
      tx_queue[tx_queue_count].first := first;
      tx_queue[tx_queue_count].count := count;
      tx_queue_count := tx_queue_count + 1;
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Receiver helpers
-- -----------------------------------------------------------------------------
-- A run is requested only for numbers that are missing when it is queued
procedure queue_nak(start : offset_t; count : offset_t; timer : boolean);
begin
  for k : offset_t do
    if k >= start & k < start + count then
      assert missing(k) "NAK run requests a number that is not missing";
    endif;
  endfor;
  cover seq(rx_expected) + start + count > SEQ_MOD "NAK run across the sequence wrap";

  if rx_nak_count = NAK_DEPTH then
    cover !timer "found run dropped at a full NAK send queue";
    cover timer "timer run dropped at a full NAK send queue";
  else
    rx_nak[rx_nak_count].first := (seq(rx_expected) + start) % SEQ_MOD;
    rx_nak[rx_nak_count].count := count;
    rx_nak_count := rx_nak_count + 1;
  endif;
end;

-- Every good flit shows the sender's next number. Anything that is not ahead
-- of the highest number seen so far, or not inside the window, shows nothing.
-- The numbers newly shown, less a data flit's own, form one found run.
procedure note_next(next_id : id_t; own : boolean);
var
  ahead : seq_t;
  start : offset_t;
  count : offset_t;
begin
  ahead := rx_offset(next_id);
  if ahead <= RETRY_DEPTH & ahead > rx_offset(rx_next_seen) then
    assert rx_expected + ahead = next_id "next number misread across the wrap";
    cover ahead = RETRY_DEPTH "idle flit a whole window ahead";
    start := rx_offset(rx_next_seen);
    count := ahead - start - (own ? 1 : 0);
    rx_next_seen := rx_expected + ahead;

    if count > 0 then
      if retraining then
        cover true "run found during a retrain";
      else
        queue_nak(start, count, false);
      endif;
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
ruleset retrain_enabled : boolean do
  startstate "reset"
    retrain_on     := retrain_enabled;
    retraining     := false;
    tx_next        := FIRST_ID;
    tx_oldest      := FIRST_ID;
    undefine tx_retry;
    undefine tx_queue;
    tx_queue_count := 0;
    rx_expected    := FIRST_ID;
    rx_next_seen   := FIRST_ID;
    for r : row_t do rx_held[r] := false; endfor;
    undefine rx_buffer;
    undefine rx_nak;
    rx_nak_count   := 0;
    undefine fwd;
    fwd_count      := 0;
    undefine rev;
    rev_count      := 0;
  endstartstate;
endruleset;

-- -----------------------------------------------------------------------------
-- Transmit flit cycle
-- -----------------------------------------------------------------------------
-- A flit cycle carries the timer replay of the oldest flit, or else the head
-- of the replay queue, new data when offered and the window has room, or an
-- idle flit. The timer replay leaves the queue unchanged, so a flit can be
-- sent twice and the receiver drops the second copy.
ruleset offer : boolean; timer_expired : boolean do
  rule "transmit tick"
    !retraining & fwd_count < FWD_DEPTH & (!timer_expired | tx_oldest != tx_next)
  ==>
    var built : flit_t;
  begin
    if timer_expired then
      cover queued(seq(tx_oldest)) "timer replay of a flit in a queued NAK run";
      built.kind := DATA;
      built.id   := read_retry(seq(tx_oldest));
    else
      skip_acknowledged();
      if tx_queue_count > 0 then
        built.kind := DATA;
        built.id   := read_retry(tx_queue[0].first);
        if tx_queue[0].count = 1 then
          pop_queue();
        else
          tx_queue[0].first := (tx_queue[0].first + 1) % SEQ_MOD;
          tx_queue[0].count := tx_queue[0].count - 1;
        endif;
      elsif offer & tx_next < FIRST_ID + NUM_PACKETS & outstanding() < RETRY_DEPTH then
        built.kind := DATA;
        built.id   := tx_next;
        tx_retry[seq(tx_next) % RETRY_DEPTH] := tx_next;
        tx_next    := tx_next + 1;
      else
        built.kind := IDLE;
        built.id   := tx_next;
      endif;
    endif;
    fwd[fwd_count] := built;
    fwd_count := fwd_count + 1;
  endrule;
endruleset;

-- -----------------------------------------------------------------------------
-- Receive side
-- -----------------------------------------------------------------------------
-- A bad flit is counted and nothing else, so a lost flit and a corrupted
-- flit look the same.
ruleset good : boolean do
  rule "receive flit"
    fwd_count > 0
  ==>
    var f      : flit_t;
    var offset : seq_t;
    var replay : boolean;
    var r      : row_t;
  begin
    f := fwd[0];
    for i : fwd_slot_t do
      if i > 0 & i < fwd_count then fwd[i-1] := fwd[i]; endif;
    endfor;
    fwd_count := fwd_count - 1;
    undefine fwd[fwd_count];

    if good then
      if f.kind = IDLE then
        note_next(f.id, false);
      else
        -- A data flit below the highest number seen is a replay, because
        -- the wire keeps order.
        offset := rx_offset(f.id);
        replay := offset < RETRY_DEPTH & offset < rx_offset(rx_next_seen);
        note_next(f.id + 1, true);

        if offset = 0 then
          if rx_held[rx_row(0)] then
            -- The held copy goes out on the next delivery step.
            cover true "flit at e while its held copy waits";
          else
            assert f.id = rx_expected "data flit delivered out of order or twice";
            cover seq(f.id) = 0 & f.id > 0 "delivery across the sequence wrap";
            rx_expected := rx_expected + 1;
          endif;
        elsif offset < RETRY_DEPTH then
          assert f.id > rx_expected & f.id < rx_expected + RETRY_DEPTH
            "flit held outside the receive window";
          r := rx_row(offset);
          if rx_held[r] then
            assert rx_buffer[r] = f.id "held entry holds another flit";
            cover true "held flit received again";
          else
            cover replay & rx_held[rx_row(0)]
              "replay written while held flits drain";
            rx_held[r]   := true;
            rx_buffer[r] := f.id;
          endif;
        else
          assert f.id < rx_expected & f.id + RETRY_DEPTH >= rx_expected
            "flit classified as duplicate is not a duplicate";
          cover f.id + RETRY_DEPTH = rx_expected "duplicate a whole window behind";
        endif;
      endif;
    endif;
  endrule;
endruleset;

-- One held flit per flit cycle
rule "deliver held flit"
  rx_held[rx_row(0)]
==>
  assert rx_buffer[rx_row(0)] = rx_expected
    "held flit delivered out of order or twice";
  rx_held[rx_row(0)] := false;
  undefine rx_buffer[rx_row(0)];
  rx_expected := rx_expected + 1;
endrule;

-- The NAK timer runs while e is missing. Its run is formed and queued in the
-- step in which it fires.
rule "NAK timer fires"
  !retraining & missing(0)
==>
  cover held_count() > 0 "NAK timer run stops before a held number";
  cover missing_runs() >= 2 "two missing runs in the window";
  queue_nak(0, run_length(0), true);
endrule;

-- Every reverse flit carries the acknowledge and the run at the head of the
-- NAK send queue, if any.
rule "reverse tick"
  !retraining & rev_count < REV_DEPTH
==>
  var back : back_t;
begin
  back.ack_next := rx_expected;
  back.nak      := rx_nak_count > 0;
  if back.nak then
    back.run := rx_nak[0];
    for i : nak_slot_t do
      if i > 0 & i < rx_nak_count then rx_nak[i-1] := rx_nak[i]; endif;
    endfor;
    rx_nak_count := rx_nak_count - 1;
    undefine rx_nak[rx_nak_count];
  else
    undefine back.run;
  endif;

  rev[rev_count] := back;
  rev_count := rev_count + 1;
endrule;

-- -----------------------------------------------------------------------------
-- Acknowledge and NAK at the transmitter
-- -----------------------------------------------------------------------------
ruleset good : boolean do
  rule "receive reverse flit"
    rev_count > 0
  ==>
    var b       : back_t;
    var advance : seq_t;
  begin
    b := rev[0];
    for i : rev_slot_t do
      if i > 0 & i < rev_count then rev[i-1] := rev[i]; endif;
    endfor;
    rev_count := rev_count - 1;
    undefine rev[rev_count];

    if good then
      -- Acknowledge first, modulo the sequence space
      advance := seq_diff(seq(b.ack_next), seq(tx_oldest));
      assert advance <= outstanding() "acknowledge ahead of the transmitted sequence";
      assert tx_oldest + advance = b.ack_next "acknowledge misread across the wrap";
      assert b.ack_next <= rx_expected "acknowledge ahead of delivery";
      free_acknowledged(advance);

      if b.nak then
        if retraining then
          cover true "NAK run ignored during a retrain";
        else
          take_run(b.run);
        endif;
      endif;
    endif;
  endrule;
endruleset;

-- -----------------------------------------------------------------------------
-- Retrain
-- -----------------------------------------------------------------------------
-- Flits already on the wires may still arrive while the retrain lasts. The
-- receiver keeps e, h and its held flits, and both queues are emptied.
rule "retrain starts"
  retrain_on & !retraining
==>
  cover held_count() > 0 "retrain during a backlog";
  retraining := true;
  rx_nak_count := 0;
  undefine rx_nak;
  tx_queue_count := 0;
  undefine tx_queue;
endrule;

-- Whatever is left on the wires is lost. The transmitter then replays every
-- unacknowledged flit as one run.
rule "retrain ends"
  retraining
==>
  retraining := false;
  fwd_count := 0;
  undefine fwd;
  rev_count := 0;
  undefine rev;
  if tx_oldest != tx_next then
    tx_queue[0].first := seq(tx_oldest);
    tx_queue[0].count := outstanding();
    tx_queue_count    := 1;
  endif;
endrule;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "acknowledge behind delivery"
  tx_oldest <= rx_expected;

invariant "highest number seen between e and the window end"
  rx_expected <= rx_next_seen & rx_next_seen <= rx_expected + RETRY_DEPTH;

invariant "highest number seen was sent"
  rx_next_seen <= tx_next;

invariant "retry window"
  tx_next - tx_oldest <= RETRY_DEPTH;

invariant "held flits inside the receive window"
  forall r : row_t do
    !rx_held[r] |
    (!isundefined(rx_buffer[r]) &
     rx_buffer[r] >= rx_expected & rx_buffer[r] < rx_next_seen &
     rx_buffer[r] % RETRY_DEPTH = r)
  endforall;

liveness "every packet delivered and acknowledged"
  tx_oldest = FIRST_ID + NUM_PACKETS & rx_expected = FIRST_ID + NUM_PACKETS;
