-- Link layer pipelines, cycle by cycle

-- Two link layers built as the RTL is built, one sending and one receiving,
-- joined by a lossy channel in each direction. One rule is one clock cycle.

const
  SEQ_SPACE: 4;
  HALF_SPACE: SEQ_SPACE / 2;
  ROWS: 4;                     -- replay buffer rows
  MAX_LEN: 2;                  -- rows per TLP, the first shared when packed
  MARGIN: 2 * MAX_LEN;         -- free rows a new start needs, two TLPs
  DATA_SPACE: 8;
  CHANNEL_SIZE: 2;             -- TLPs in flight
  DLLP_CHANNEL_SIZE: 1;        -- DLLPs in flight
  BEAT_TLPS: 2;                -- TLP ends the receiver takes in one beat
  REPLAY_NUM_SPACE: 4;

type
  seq_t: 0..SEQ_SPACE-1;
  data_t: 0..DATA_SPACE-1;
  row_t: 0..ROWS-1;
  rows_t: 0..ROWS;
  len_t: 1..MAX_LEN;
  beat_index_t: 0..BEAT_TLPS-1;
  beat_count_t: 0..BEAT_TLPS;
  channel_index_t: 0..CHANNEL_SIZE-1;
  channel_count_t: 0..CHANNEL_SIZE;
  dllp_index_t: 0..DLLP_CHANNEL_SIZE-1;
  dllp_count_t: 0..DLLP_CHANNEL_SIZE;
  replay_num_t: 0..REPLAY_NUM_SPACE-1;

  tlp_kind_t: enum { TLP_GOOD, TLP_BAD, TLP_NULLIFIED };
  dllp_kind_t: enum { DLLP_ACK, DLLP_NAK };
  event_t: enum { EVENT_GOOD, EVENT_BAD, EVENT_MISS };
  replay_state_t: enum { REPLAY_IDLE, REPLAY_DRAIN, REPLAY_READ };

  tlp_t: record
    kind: tlp_kind_t;
    seq: seq_t;
    data: data_t;
  end;

  dllp_t: record
    kind: dllp_kind_t;
    seq: seq_t;
  end;

  -- A row holds the end of one TLP and the start of the next at most
  row_entry_t: record
    ends: boolean;
    end_data: data_t;
    starts: boolean;
    start_data: data_t;
  end;

  -- Transmit write stage: one row per cycle. A TLP packed behind this one starts in its
  -- last row.
  write_stage_t: record
    valid: boolean;
    data: data_t;
    rows_left: len_t;
    nullified: boolean;
    first: boolean;
    packed_valid: boolean;
    packed_data: data_t;
    packed_nullified: boolean;
  end;

  -- Replay read data, one cycle after the RAM read
  read_stage_t: record
    valid: boolean;
    last: boolean;
    data: data_t;
    seq: seq_t;
  end;

  transmitter_t: record
    next_seq: seq_t;
    acked_seq: seq_t;
    next_data: data_t;
    head: row_t;
    tail: row_t;
    used: rows_t;
    start_row: array [seq_t] of row_t; -- replay table indexed by sequence number
    end_row: array [seq_t] of row_t;   -- purge table indexed by sequence number
    end_shared: array [seq_t] of boolean;
    ram: array [row_t] of row_entry_t;
    write: write_stage_t;
    pack_offer: boolean;               -- registered start permission
    ack_valid: boolean;                -- received Ack or Nak register
    ack: dllp_t;
    replay: replay_state_t;
    replay_row: row_t;
    replay_seq: seq_t;
    replay_again: boolean;             -- Nak seen during a replay
    read: read_stage_t;
    replay_num: replay_num_t;
  end;

  receiver_t: record
    next_seq: seq_t;
    next_data: data_t;
    event_count: beat_count_t;          -- events of last beat, handled a cycle later
    event: array [beat_index_t] of event_t;
    event_seq: array [beat_index_t] of seq_t;
    event_expected: array [beat_index_t] of seq_t;
    nak_scheduled: boolean;
    nak_request: boolean;
    ack_request: boolean;
    ack_pending: boolean;
  end;

  tlp_channel_t: record
    count: channel_count_t;
    entry: array [channel_index_t] of tlp_t;
  end;

  dllp_channel_t: record
    count: dllp_count_t;
    entry: array [dllp_index_t] of dllp_t;
  end;

var
  tx: transmitter_t;
  rx: receiver_t;
  down: tlp_channel_t;
  up: dllp_channel_t;

function seq_add(a: seq_t; b: 0..SEQ_SPACE): seq_t;
begin
  return (a + b) % SEQ_SPACE;
end;

function seq_distance(a: seq_t; b: seq_t): 0..SEQ_SPACE-1;
begin
  return (b + SEQ_SPACE - a) % SEQ_SPACE;
end;

function row_add(a: row_t; b: 0..ROWS): row_t;
begin
  return (a + b) % ROWS;
end;

function row_distance(a: row_t; b: row_t): 0..ROWS-1;
begin
  return (b + ROWS - a) % ROWS;
end;

function data_distance(a: data_t; b: data_t): 0..DATA_SPACE-1;
begin
  return (b + DATA_SPACE - a) % DATA_SPACE;
end;

function outstanding(): 0..SEQ_SPACE-1;
begin
  return seq_distance(tx.acked_seq, seq_add(tx.next_seq, SEQ_SPACE - 1));
end;

-- Purged rows and table entries keep their values in the RTL. A replay that passed its skip
-- check in the cycle of a purge may still read them, so they are forgotten here only while no
-- replay is under way.
procedure forget_purged(var t: transmitter_t);
var
  left: 0..SEQ_SPACE-1;
begin
  left := seq_distance(t.acked_seq, seq_add(t.next_seq, SEQ_SPACE - 1));
  for s: seq_t do
    if s != t.next_seq & !(seq_distance(t.acked_seq, s) >= 1 & seq_distance(t.acked_seq, s) <= left) then
      undefine t.start_row[s];
      undefine t.end_row[s];
      undefine t.end_shared[s];
    endif;
  endfor;
  for r: row_t do
    if row_distance(t.head, r) >= t.used then
      undefine t.ram[r];
    endif;
  endfor;
end;

-- A new TLP needs room for itself and one packed behind it, and no replay under way
function start_allowed(): boolean;
begin
  return tx.replay = REPLAY_IDLE & ROWS - tx.used >= MARGIN & outstanding() < HALF_SPACE;
end;

procedure tlp_push(kind: tlp_kind_t; seq: seq_t; data: data_t);
begin
  -- The PHY stream cannot stall, so a full model channel loses the TLP.
  if down.count < CHANNEL_SIZE then
    down.entry[down.count].kind := kind;
    down.entry[down.count].seq := seq;
    down.entry[down.count].data := data;
    down.count := down.count + 1;
  endif;
end;

procedure tlp_pop();
begin
  for j: channel_index_t do
    if j < down.count - 1 then
      down.entry[j] := down.entry[j + 1];
    endif;
  endfor;
  undefine down.entry[down.count - 1];
  down.count := down.count - 1;
end;

procedure dllp_push(kind: dllp_kind_t; seq: seq_t);
begin
  if up.count < DLLP_CHANNEL_SIZE then
    up.entry[up.count].kind := kind;
    up.entry[up.count].seq := seq;
    up.count := up.count + 1;
  endif;
end;

procedure dllp_remove(i: dllp_index_t);
begin
  for j: dllp_index_t do
    if j >= i & j < up.count - 1 then
      up.entry[j] := up.entry[j + 1];
    endif;
  endfor;
  undefine up.entry[up.count - 1];
  up.count := up.count - 1;
end;

startstate "link up"
begin
  undefine tx;
  undefine rx;
  undefine down;
  undefine up;
  tx.next_seq := 0;
  tx.acked_seq := SEQ_SPACE - 1;
  tx.next_data := 0;
  tx.head := 0;
  tx.tail := 0;
  tx.used := 0;
  tx.write.valid := false;
  tx.pack_offer := false;
  tx.ack_valid := false;
  tx.replay := REPLAY_IDLE;
  tx.replay_again := false;
  tx.read.valid := false;
  tx.replay_num := 0;
  rx.next_seq := 0;
  rx.next_data := 0;
  rx.event_count := 0;
  rx.nak_scheduled := false;
  rx.nak_request := false;
  rx.ack_request := false;
  rx.ack_pending := false;
  down.count := 0;
  up.count := 0;
end;

-- offer: 0 none, 1 and 2 a new TLP of that many rows, 3 a one-row TLP that ends bad,
-- 4 a two-row TLP packed into the last row of the one being written, 5 the same ending bad.
-- A beat holds one TLP start, so a TLP is packed only behind one that started in an earlier row.
ruleset offer: 0..5; deliver: boolean; timeout: boolean do
  rule "clock"
    (offer = 0
     | (offer <= 3 & !tx.write.valid & start_allowed())
     | (offer >= 4 & tx.write.valid & tx.write.rows_left = 1 & !tx.write.first
        & !tx.write.packed_valid & tx.pack_offer & outstanding() + 1 < HALF_SPACE))
    & (!timeout | (tx.replay = REPLAY_IDLE & outstanding() > 0))
  ==>
  var
    purge_seq: seq_t;
    purged: boolean;
    expected: seq_t;
    tlp: tlp_t;
    w: write_stage_t;
    accepted: 0..BEAT_TLPS;
    next_tx: transmitter_t;
    next_rx: receiver_t;
    len: len_t;
    take: beat_count_t;
    packed_seq: seq_t;
    restart: seq_t;
  begin
    -- The channel delivers everything it holds, or nothing this cycle
    take := (deliver ? down.count : 0);

    next_tx := tx;
    next_rx := rx;

    -- Receive: Ack or Nak register, purge through the table
    purged := false;
    if tx.ack_valid then
      if seq_distance(tx.acked_seq, tx.ack.seq) > outstanding() then
        error "Ack or Nak outside the window";
      endif;
      if tx.ack.seq != tx.acked_seq then
        -- The end row stays while the next TLP starts in it
        purge_seq := tx.ack.seq;
        next_tx.head := row_add(tx.end_row[purge_seq], tx.end_shared[purge_seq] ? 0 : 1);
        next_tx.used := tx.used - row_distance(tx.head, next_tx.head);
        if tx.used = ROWS & next_tx.head = tx.head & !tx.end_shared[purge_seq] then
          next_tx.used := 0;
        endif;
        next_tx.acked_seq := purge_seq;
        next_tx.replay_num := 0;
        purged := true;
      endif;
      if tx.ack.kind = DLLP_NAK then
        if tx.replay = REPLAY_IDLE then
          next_tx.replay := REPLAY_DRAIN;
          next_tx.replay_num := (next_tx.replay_num + 1) % REPLAY_NUM_SPACE;
        else
          next_tx.replay_again := true;
        endif;
      endif;
    endif;
    next_tx.ack_valid := false;
    undefine next_tx.ack;

    -- Receive: take the oldest DLLP into the register
    if up.count > 0 then
      next_tx.ack_valid := true;
      next_tx.ack := up.entry[0];
      dllp_remove(0);
    endif;

    -- REPLAY_TIMER expiry
    if timeout & next_tx.replay = REPLAY_IDLE then
      next_tx.replay := REPLAY_DRAIN;
      next_tx.replay_num := (next_tx.replay_num + 1) % REPLAY_NUM_SPACE;
    endif;

    -- Transmit: a TLP packed behind the one in the write stage joins its last row
    w := tx.write;
    if offer >= 4 then
      w.packed_valid := true;
      w.packed_data := (w.nullified ? w.data : (w.data + 1) % DATA_SPACE);
      w.packed_nullified := (offer = 5);
    endif;

    -- Transmit: write stage writes one row, recording where each TLP starts and ends
    if w.valid then
      undefine next_tx.ram[tx.tail];
      next_tx.ram[tx.tail].ends := false;
      next_tx.ram[tx.tail].starts := false;
      if w.first then
        next_tx.ram[tx.tail].starts := true;
        next_tx.ram[tx.tail].start_data := w.data;
        next_tx.start_row[tx.next_seq] := tx.tail;
      endif;
      next_tx.tail := row_add(tx.tail, 1);
      next_tx.used := next_tx.used + 1;
      if w.rows_left = 1 then
        next_tx.ram[tx.tail].ends := true;
        next_tx.ram[tx.tail].end_data := w.data;
        packed_seq := tx.next_seq;
        if w.nullified then
          -- Sequence number not consumed, the rows stay until purged or reclaimed
          tlp_push(TLP_NULLIFIED, tx.next_seq, w.data);
        else
          next_tx.end_row[tx.next_seq] := tx.tail;
          next_tx.end_shared[tx.next_seq] := w.packed_valid;
          next_tx.next_seq := seq_add(tx.next_seq, 1);
          next_tx.next_data := (tx.next_data + 1) % DATA_SPACE;
          packed_seq := seq_add(tx.next_seq, 1);
          tlp_push(TLP_GOOD, tx.next_seq, w.data);
        endif;
        if w.packed_valid then
          next_tx.ram[tx.tail].starts := true;
          next_tx.ram[tx.tail].start_data := w.packed_data;
          next_tx.start_row[packed_seq] := tx.tail;
          next_tx.write.valid := true;
          next_tx.write.data := w.packed_data;
          next_tx.write.rows_left := MAX_LEN - 1;
          next_tx.write.nullified := w.packed_nullified;
          next_tx.write.first := false;
          next_tx.write.packed_valid := false;
          undefine next_tx.write.packed_data;
          undefine next_tx.write.packed_nullified;
        else
          undefine next_tx.write;
          next_tx.write.valid := false;
        endif;
      else
        next_tx.write.rows_left := w.rows_left - 1;
        next_tx.write.first := false;
      endif;
    endif;

    -- Transmit: rows left behind a nullified TLP come back once nothing is outstanding
    if !purged & outstanding() = 0 & !tx.write.valid & tx.used > 0 then
      next_tx.head := tx.tail;
      next_tx.used := 0;
    endif;

    -- Transmit: accept a new TLP at DW 0 of a beat
    if offer > 0 & offer <= 3 then
      len := (offer = 2 ? 2 : 1);
      next_tx.write.valid := true;
      next_tx.write.data := tx.next_data;
      next_tx.write.rows_left := len;
      next_tx.write.nullified := (offer = 3);
      next_tx.write.first := true;
      next_tx.write.packed_valid := false;
    endif;
    next_tx.pack_offer := start_allowed();

    -- Transmit: replay read data goes to the wire at each TLP end
    if tx.read.valid then
      if tx.read.last then
        tlp_push(TLP_GOOD, tx.read.seq, tx.read.data);
      endif;
      undefine next_tx.read;
      next_tx.read.valid := false;
    endif;

    -- Transmit: replay waits for the write stage, then reads each TLP from its start row to
    -- its end row, one row per cycle
    switch tx.replay
    case REPLAY_DRAIN:
      if !tx.write.valid & !tx.read.valid then
        if outstanding() = 0 | next_tx.acked_seq = seq_add(tx.next_seq, SEQ_SPACE - 1) then
          next_tx.replay := REPLAY_IDLE;
        else
          restart := seq_add(next_tx.acked_seq, 1);
          next_tx.replay := REPLAY_READ;
          next_tx.replay_seq := restart;
          next_tx.replay_row := tx.start_row[restart];
          next_tx.replay_again := false;
        endif;
      endif;
    case REPLAY_READ:
      assert !tx.write.valid "replay buffer read and written in one cycle";
      assert !isundefined(tx.start_row[tx.replay_seq]) & !isundefined(tx.end_row[tx.replay_seq])
        "replay of a TLP missing from the tables";
      if tx.replay_row = tx.start_row[tx.replay_seq] then
        assert tx.ram[tx.replay_row].starts "replay starts in a row without a TLP start";
      endif;
      next_tx.read.valid := true;
      next_tx.read.seq := tx.replay_seq;
      next_tx.read.last := (tx.replay_row = tx.end_row[tx.replay_seq]);
      next_tx.read.data := tx.ram[tx.end_row[tx.replay_seq]].end_data;
      assert !isundefined(tx.ram[tx.replay_row].ends) "replay reads a free row";
      next_tx.replay_row := row_add(tx.replay_row, 1);
      if tx.replay_row = tx.end_row[tx.replay_seq] then
        assert tx.ram[tx.replay_row].ends "replay ends in a row without a TLP end";
        if (tx.replay_again
            | (seq_add(tx.replay_seq, 1) != tx.next_seq
               & seq_distance(tx.acked_seq, seq_add(tx.replay_seq, 1)) > outstanding()))
           & outstanding() != 0 then
          -- Nak during the replay, or the next TLP was purged meanwhile: start again
          next_tx.replay_seq := seq_add(tx.acked_seq, 1);
          next_tx.replay_row := tx.start_row[seq_add(tx.acked_seq, 1)];
          next_tx.replay_again := false;
        elsif seq_add(tx.replay_seq, 1) = tx.next_seq | outstanding() = 0 then
          next_tx.replay := REPLAY_IDLE;
          undefine next_tx.replay_row;
          undefine next_tx.replay_seq;
        else
          next_tx.replay_seq := seq_add(tx.replay_seq, 1);
          next_tx.replay_row := tx.start_row[seq_add(tx.replay_seq, 1)];
        endif;
      endif;
    else
    endswitch;

    -- Receive: Ack/Nak stage handles last beat's events in wire order
    for i: beat_index_t do
      if i < rx.event_count then
        switch rx.event[i]
        case EVENT_GOOD:
          next_rx.nak_scheduled := false;
          next_rx.nak_request := false;
          next_rx.ack_pending := true;
        case EVENT_BAD:
          if !next_rx.nak_scheduled then
            next_rx.nak_scheduled := true;
            next_rx.nak_request := true;
          endif;
        case EVENT_MISS:
          if seq_distance(rx.event_seq[i], rx.event_expected[i]) >= 1
             & seq_distance(rx.event_seq[i], rx.event_expected[i]) <= HALF_SPACE then
            next_rx.ack_request := true;
          elsif !next_rx.nak_scheduled then
            next_rx.nak_scheduled := true;
            next_rx.nak_request := true;
          endif;
        endswitch;
      endif;
    endfor;

    -- Receive: sequence check of every TLP that ends in the beat
    accepted := 0;
    next_rx.event_count := 0;
    for i: beat_index_t do
      undefine next_rx.event[i];
      undefine next_rx.event_seq[i];
      undefine next_rx.event_expected[i];
    endfor;
    for i: beat_index_t do
      if i < take then
        tlp := down.entry[0];
        tlp_pop();
        expected := seq_add(rx.next_seq, accepted);
        if tlp.kind != TLP_NULLIFIED then
          next_rx.event_seq[next_rx.event_count] := tlp.seq;
          next_rx.event_expected[next_rx.event_count] := expected;
          if tlp.seq != expected then
            next_rx.event[next_rx.event_count] := EVENT_MISS;
          elsif tlp.kind = TLP_BAD then
            next_rx.event[next_rx.event_count] := EVENT_BAD;
          else
            assert tlp.data = next_rx.next_data "TLP delivered out of order or twice";
            next_rx.event[next_rx.event_count] := EVENT_GOOD;
            next_rx.next_data := (next_rx.next_data + 1) % DATA_SPACE;
            accepted := accepted + 1;
          endif;
          next_rx.event_count := next_rx.event_count + 1;
        endif;
      endif;
    endfor;
    next_rx.next_seq := seq_add(rx.next_seq, accepted);

    -- Receive: DLLP generator carries the committed NEXT_RCV_SEQ. An owed Ack goes out at once,
    -- because REPLAY_TIMER may expire in any cycle, which covers every Ack coalescing delay.
    if rx.nak_request then
      dllp_push(DLLP_NAK, seq_add(rx.next_seq, SEQ_SPACE - 1));
      next_rx.nak_request := false;
      next_rx.ack_request := false;
      next_rx.ack_pending := false;
    elsif rx.ack_request | rx.ack_pending then
      dllp_push(DLLP_ACK, seq_add(rx.next_seq, SEQ_SPACE - 1));
      next_rx.ack_request := false;
      next_rx.ack_pending := false;
    endif;

    if next_tx.replay = REPLAY_IDLE & !next_tx.read.valid then
      forget_purged(next_tx);
    endif;
    tx := next_tx;
    rx := next_rx;
  end;
end;

-- Lossy channel, never reordering

ruleset i: channel_index_t do
  rule "drop TLP"
    i < down.count
  ==>
  begin
    for j: channel_index_t do
      if j >= i & j < down.count - 1 then
        down.entry[j] := down.entry[j + 1];
      endif;
    endfor;
    undefine down.entry[down.count - 1];
    down.count := down.count - 1;
  end;

  rule "corrupt TLP"
    i < down.count & down.entry[i].kind != TLP_BAD
  ==>
  begin
    down.entry[i].kind := TLP_BAD;
  end;

end;

ruleset i: dllp_index_t do
  rule "drop DLLP"
    i < up.count
  ==>
  begin
    dllp_remove(i);
  end;
end;

-- Properties

invariant "replay buffer rows match the outstanding TLPs"
  (tx.used = (tx.tail + ROWS - tx.head) % ROWS
     | (tx.used = ROWS & tx.tail = tx.head)
     | (tx.used = 0 & tx.tail = tx.head))
  & forall s: seq_t do
      (seq_distance(tx.acked_seq, s) >= 1 & seq_distance(tx.acked_seq, s) <= outstanding())
      -> (!isundefined(tx.end_row[s])
          & !isundefined(tx.start_row[s])
          & tx.ram[tx.end_row[s]].ends
          & tx.ram[tx.start_row[s]].starts
          & tx.ram[tx.end_row[s]].end_data
              = (tx.next_data + DATA_SPACE + seq_distance(tx.acked_seq, s) - outstanding() - 1) % DATA_SPACE
          & tx.ram[tx.start_row[s]].start_data = tx.ram[tx.end_row[s]].end_data)
    end;

invariant "nothing purged before delivery"
  data_distance((tx.next_data + DATA_SPACE - outstanding()) % DATA_SPACE, rx.next_data) <= outstanding();

invariant "outstanding TLPs within half the sequence space"
  outstanding() <= HALF_SPACE;

liveness "every TLP can be acknowledged and every row freed"
  outstanding() = 0 & tx.replay = REPLAY_IDLE & !tx.write.valid & tx.used = 0;
