-- Link layer pipelines, cycle by cycle

-- Two link layers built as the RTL is built, one sending and one receiving,
-- joined by a lossy channel in each direction. One rule is one clock cycle.

const
  SEQ_SPACE: 4;
  HALF_SPACE: SEQ_SPACE / 2;
  ROWS: 2;                     -- replay buffer rows
  MAX_LEN: 1;                  -- rows per TLP (2 with CHANNEL_SIZE 1)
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

  row_entry_t: record
    data: data_t;
    last: boolean;
  end;

  -- Transmit write stage: one row of a new TLP per cycle
  write_stage_t: record
    valid: boolean;
    data: data_t;
    rows_left: len_t;
    nullified: boolean;
    start_row: row_t;
  end;

  -- Replay read data, one cycle after the RAM read
  read_stage_t: record
    valid: boolean;
    entry: row_entry_t;
    seq: seq_t;
  end;

  transmitter_t: record
    next_seq: seq_t;
    acked_seq: seq_t;
    next_data: data_t;
    head: row_t;
    tail: row_t;
    used: rows_t;
    end_row: array [seq_t] of row_t;   -- purge table indexed by sequence number
    ram: array [row_t] of row_entry_t;
    write: write_stage_t;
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

function data_distance(a: data_t; b: data_t): 0..DATA_SPACE-1;
begin
  return (b + DATA_SPACE - a) % DATA_SPACE;
end;

function outstanding(): 0..SEQ_SPACE-1;
begin
  return seq_distance(tx.acked_seq, seq_add(tx.next_seq, SEQ_SPACE - 1));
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

-- offer: 0 none, 1 and 2 a new TLP of that many rows, 3 a one-row TLP that ends bad
ruleset offer: 0..3; deliver: boolean; timeout: boolean do
  rule "clock"
    (offer = 0 | (!tx.write.valid & tx.replay = REPLAY_IDLE))
    & (offer != 2 | MAX_LEN >= 2)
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
        purge_seq := tx.ack.seq;
        next_tx.head := row_add(tx.end_row[purge_seq], 1);
        next_tx.used := tx.used - ((tx.end_row[purge_seq] + ROWS + 1 - tx.head) % ROWS = 0
                                   ? ROWS : (tx.end_row[purge_seq] + ROWS + 1 - tx.head) % ROWS);
        for s: seq_t do
          if seq_distance(tx.acked_seq, s) >= 1 & seq_distance(tx.acked_seq, s) <= seq_distance(tx.acked_seq, purge_seq) then
            undefine next_tx.end_row[s];
          endif;
        endfor;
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

    -- Transmit: write stage writes one row, a TLP ends on its last row
    if tx.write.valid then
      w := tx.write;
      next_tx.ram[tx.tail].data := w.data;
      next_tx.ram[tx.tail].last := (w.rows_left = 1);
      next_tx.tail := row_add(tx.tail, 1);
      next_tx.used := next_tx.used + 1;
      if w.rows_left = 1 then
        next_tx.write.valid := false;
        undefine next_tx.write.data;
        undefine next_tx.write.rows_left;
        undefine next_tx.write.nullified;
        undefine next_tx.write.start_row;
        if w.nullified then
          -- Sequence number not consumed, rows handed back
          next_tx.tail := w.start_row;
          next_tx.used := next_tx.used - (row_add(tx.tail, 1) + ROWS - w.start_row) % ROWS;
          undefine next_tx.ram[tx.tail];
          tlp_push(TLP_NULLIFIED, tx.next_seq, w.data);
        else
          next_tx.end_row[tx.next_seq] := tx.tail;
          next_tx.next_seq := seq_add(tx.next_seq, 1);
          next_tx.next_data := (tx.next_data + 1) % DATA_SPACE;
          tlp_push(TLP_GOOD, tx.next_seq, w.data);
        endif;
      else
        next_tx.write.rows_left := w.rows_left - 1;
      endif;
    endif;

    -- Transmit: accept a new TLP when its rows fit and half the space is free
    if offer > 0 then
      len := (offer = 2 ? 2 : 1);
      if tx.used + len <= ROWS & outstanding() < HALF_SPACE then
        next_tx.write.valid := true;
        next_tx.write.data := tx.next_data;
        next_tx.write.rows_left := len;
        next_tx.write.nullified := (offer = 3);
        next_tx.write.start_row := tx.tail;
      endif;
    endif;

    -- Transmit: replay read data goes to the wire at each TLP end
    if tx.read.valid then
      if tx.read.entry.last then
        tlp_push(TLP_GOOD, tx.read.seq, tx.read.entry.data);
      endif;
      next_tx.read.valid := false;
      undefine next_tx.read.entry;
      undefine next_tx.read.seq;
    endif;

    -- Transmit: replay waits for the write stage, then reads one row per cycle
    switch tx.replay
    case REPLAY_DRAIN:
      if !tx.write.valid then
        if outstanding() = 0 then
          next_tx.replay := REPLAY_IDLE;
        else
          next_tx.replay := REPLAY_READ;
          next_tx.replay_row := tx.head;
          next_tx.replay_seq := seq_add(tx.acked_seq, 1);
          next_tx.replay_again := false;
        endif;
      endif;
    case REPLAY_READ:
      assert !tx.write.valid "replay buffer read and written in one cycle";
      next_tx.read.valid := true;
      next_tx.read.entry := tx.ram[tx.replay_row];
      next_tx.read.seq := tx.replay_seq;
      assert !isundefined(tx.ram[tx.replay_row].data) "replay reads a free row";
      next_tx.replay_row := row_add(tx.replay_row, 1);
      if tx.ram[tx.replay_row].last then
        next_tx.replay_seq := seq_add(tx.replay_seq, 1);
        if tx.replay_again then
          next_tx.replay_row := next_tx.head;
          next_tx.replay_seq := seq_add(next_tx.acked_seq, 1);
          next_tx.replay_again := false;
        elsif seq_add(tx.replay_seq, 1) = tx.next_seq then
          next_tx.replay := REPLAY_IDLE;
          undefine next_tx.replay_row;
          undefine next_tx.replay_seq;
        endif;
        if next_tx.replay = REPLAY_READ & next_tx.acked_seq = seq_add(tx.next_seq, SEQ_SPACE - 1) then
          -- everything acknowledged during the replay
          next_tx.replay := REPLAY_IDLE;
          undefine next_tx.replay_row;
          undefine next_tx.replay_seq;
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
  & (outstanding() = 0 -> (tx.used = 0 | tx.write.valid))
  & forall s: seq_t do
      (seq_distance(tx.acked_seq, s) >= 1 & seq_distance(tx.acked_seq, s) <= outstanding())
      -> (!isundefined(tx.end_row[s])
          & tx.ram[tx.end_row[s]].last
          & tx.ram[tx.end_row[s]].data
              = (tx.next_data + DATA_SPACE + seq_distance(tx.acked_seq, s) - outstanding() - 1) % DATA_SPACE)
    end;

invariant "nothing purged before delivery"
  data_distance((tx.next_data + DATA_SPACE - outstanding()) % DATA_SPACE, rx.next_data) <= outstanding();

invariant "outstanding TLPs within half the sequence space"
  outstanding() <= HALF_SPACE;

liveness "every TLP can be acknowledged"
  outstanding() = 0 & tx.replay = REPLAY_IDLE & !tx.write.valid;
