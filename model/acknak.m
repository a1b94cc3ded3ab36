-- Ack/Nak replay over a lossy link

const
  SEQ_SPACE: 4;                -- sequence numbers modulo SEQ_SPACE
  HALF_SPACE: SEQ_SPACE / 2;   -- duplicate window of the receiver
  REPLAY_SIZE: 2;              -- replay buffer entries, at most HALF_SPACE
  DATA_SPACE: 8;               -- payload tags modulo DATA_SPACE, above 2 * SEQ_SPACE
  CHANNEL_SIZE: 2;             -- messages in flight per direction
  REPLAY_NUM_SPACE: 4;         -- REPLAY_NUM is two bits

type
  seq_t: 0..SEQ_SPACE-1;
  data_t: 0..DATA_SPACE-1;
  slot_t: 0..REPLAY_SIZE-1;
  count_t: 0..REPLAY_SIZE;
  channel_index_t: 0..CHANNEL_SIZE-1;
  channel_count_t: 0..CHANNEL_SIZE;
  replay_num_t: 0..REPLAY_NUM_SPACE-1;

  tlp_kind_t: enum { TLP_GOOD, TLP_BAD, TLP_NULLIFIED };
  dllp_kind_t: enum { DLLP_ACK, DLLP_NAK };

  tlp_t: record
    kind: tlp_kind_t;
    seq: seq_t;
    data: data_t;
  end;

  dllp_t: record
    kind: dllp_kind_t;
    seq: seq_t;
  end;

  tlp_channel_t: record
    count: channel_count_t;
    entry: array [channel_index_t] of tlp_t;
  end;

  dllp_channel_t: record
    count: channel_count_t;
    entry: array [channel_index_t] of dllp_t;
  end;

  transmitter_t: record
    next_seq: seq_t;           -- NEXT_TRANSMIT_SEQ
    acked_seq: seq_t;          -- ACKD_SEQ
    next_data: data_t;         -- tag of the next new TLP
    count: count_t;            -- TLPs held for replay
    buffer: array [slot_t] of data_t;
    replaying: boolean;
    replay_index: slot_t;      -- next buffer entry to resend
    replay_num: replay_num_t;
    retrain: boolean;          -- REPLAY_NUM rolled over
  end;

  receiver_t: record
    next_seq: seq_t;           -- NEXT_RCV_SEQ
    next_data: data_t;         -- tag expected next
    nak_scheduled: boolean;
    ack_pending: boolean;
    nak_pending: boolean;
  end;

var
  tx: transmitter_t;
  rx: receiver_t;
  down: tlp_channel_t;         -- transmitter to receiver
  up: dllp_channel_t;          -- receiver to transmitter

-- Modular helpers
function seq_add(a: seq_t; b: 0..SEQ_SPACE): seq_t;
begin
  return (a + b) % SEQ_SPACE;
end;

function seq_distance(a: seq_t; b: seq_t): 0..SEQ_SPACE-1;
begin
  return (b + SEQ_SPACE - a) % SEQ_SPACE;
end;

function data_distance(a: data_t; b: data_t): 0..DATA_SPACE-1;
begin
  return (b + DATA_SPACE - a) % DATA_SPACE;
end;

-- Channel operations, idle entries left undefined
procedure tlp_push(kind: tlp_kind_t; seq: seq_t; data: data_t);
begin
  assert down.count < CHANNEL_SIZE "tlp channel overflow";
  down.entry[down.count].kind := kind;
  down.entry[down.count].seq := seq;
  down.entry[down.count].data := data;
  down.count := down.count + 1;
end;

procedure tlp_remove(i: channel_index_t);
begin
  for j: channel_index_t do
    if j >= i & j < down.count - 1 then
      down.entry[j] := down.entry[j + 1];
    endif;
  endfor;
  undefine down.entry[down.count - 1];
  down.count := down.count - 1;
end;

procedure dllp_push(kind: dllp_kind_t; seq: seq_t);
begin
  assert up.count < CHANNEL_SIZE "dllp channel overflow";
  up.entry[up.count].kind := kind;
  up.entry[up.count].seq := seq;
  up.count := up.count + 1;
end;

procedure dllp_remove(i: channel_index_t);
begin
  for j: channel_index_t do
    if j >= i & j < up.count - 1 then
      up.entry[j] := up.entry[j + 1];
    endif;
  endfor;
  undefine up.entry[up.count - 1];
  up.count := up.count - 1;
end;

-- Start a replay from the oldest entry and count it
procedure replay_start();
begin
  if tx.count > 0 then
    tx.replaying := true;
    tx.replay_index := 0;
    if tx.replay_num = REPLAY_NUM_SPACE - 1 then
      tx.replay_num := 0;
      tx.retrain := true;
    else
      tx.replay_num := tx.replay_num + 1;
    endif;
  endif;
end;

-- Purge every entry up to and including seq
procedure purge(seq: seq_t);
var purged: count_t;
begin
  purged := seq_distance(tx.acked_seq, seq);
  for i: slot_t do
    if i + purged < tx.count then
      tx.buffer[i] := tx.buffer[i + purged];
    endif;
  endfor;
  for i: slot_t do
    if i >= tx.count - purged then
      undefine tx.buffer[i];
    endif;
  endfor;
  tx.count := tx.count - purged;
  tx.acked_seq := seq;
  if purged > 0 then
    tx.replay_num := 0;
  endif;
  if tx.replaying then
    -- Purged entries that the replay has not reached are skipped.
    if tx.replay_index > purged then
      tx.replay_index := tx.replay_index - purged;
    else
      tx.replay_index := 0;
    endif;
    if tx.count = 0 then
      tx.replaying := false;
      undefine tx.replay_index;
    endif;
  endif;
end;

-- Ack/Nak sequence inside [ACKD_SEQ, NEXT_TRANSMIT_SEQ - 1]
function in_window(seq: seq_t): boolean;
begin
  return seq_distance(tx.acked_seq, seq) <= tx.count;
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
  tx.count := 0;
  tx.replaying := false;
  tx.replay_num := 0;
  tx.retrain := false;
  rx.next_seq := 0;
  rx.next_data := 0;
  rx.nak_scheduled := false;
  rx.ack_pending := false;
  rx.nak_pending := false;
  down.count := 0;
  up.count := 0;
end;

-- Transmitter

rule "send new TLP"
  !tx.replaying & tx.count < REPLAY_SIZE & down.count < CHANNEL_SIZE
==>
begin
  tx.buffer[tx.count] := tx.next_data;
  tx.count := tx.count + 1;
  tlp_push(TLP_GOOD, tx.next_seq, tx.next_data);
  tx.next_seq := seq_add(tx.next_seq, 1);
  tx.next_data := (tx.next_data + 1) % DATA_SPACE;
end;

-- A TLP whose source ends bad goes out nullified and keeps its sequence number unused
rule "send nullified TLP"
  !tx.replaying & tx.count < REPLAY_SIZE & down.count < CHANNEL_SIZE
==>
begin
  tlp_push(TLP_NULLIFIED, tx.next_seq, tx.next_data);
end;

rule "resend TLP"
  tx.replaying & down.count < CHANNEL_SIZE
==>
begin
  tlp_push(TLP_GOOD, seq_add(tx.acked_seq, tx.replay_index + 1), tx.buffer[tx.replay_index]);
  if tx.replay_index + 1 = tx.count then
    tx.replaying := false;
    undefine tx.replay_index;
  else
    tx.replay_index := tx.replay_index + 1;
  endif;
end;

-- REPLAY_TIMER may expire at any time while TLPs are unacknowledged and no replay runs
rule "replay timer expires"
  !tx.replaying & tx.count > 0
==>
begin
  replay_start();
end;

-- REPLAY_NUM rollover retrains the link, which loses everything in flight
rule "retrain"
  tx.retrain
==>
begin
  tx.retrain := false;
  undefine down;
  undefine up;
  down.count := 0;
  up.count := 0;
end;

rule "receive Ack or Nak"
  up.count > 0
==>
var dllp: dllp_t;
begin
  dllp := up.entry[0];
  dllp_remove(0);
  if !in_window(dllp.seq) then
    error "Ack or Nak outside the window";
  endif;
  purge(dllp.seq);
  if dllp.kind = DLLP_NAK then
    replay_start();
  endif;
end;

-- Receiver

rule "receive TLP"
  down.count > 0
==>
var tlp: tlp_t;
begin
  tlp := down.entry[0];
  tlp_remove(0);
  switch tlp.kind
  case TLP_NULLIFIED:
    -- discarded silently
  case TLP_BAD:
    if !rx.nak_scheduled then
      rx.nak_scheduled := true;
      rx.nak_pending := true;
    endif;
  case TLP_GOOD:
    if tlp.seq = rx.next_seq then
      assert tlp.data = rx.next_data "TLP delivered out of order or twice";
      rx.next_seq := seq_add(rx.next_seq, 1);
      rx.next_data := (rx.next_data + 1) % DATA_SPACE;
      rx.nak_scheduled := false;
      rx.nak_pending := false;
      rx.ack_pending := true;
    elsif seq_distance(tlp.seq, rx.next_seq) <= HALF_SPACE then
      -- duplicate, acknowledged again
      rx.ack_pending := true;
    else
      if !rx.nak_scheduled then
        rx.nak_scheduled := true;
        rx.nak_pending := true;
      endif;
    endif;
  endswitch;
end;

-- Ack coalescing lets the receiver wait any number of TLPs before it sends
rule "send Ack"
  rx.ack_pending & !rx.nak_pending & up.count < CHANNEL_SIZE
==>
begin
  dllp_push(DLLP_ACK, seq_add(rx.next_seq, SEQ_SPACE - 1));
  rx.ack_pending := false;
end;

rule "send Nak"
  rx.nak_pending & up.count < CHANNEL_SIZE
==>
begin
  dllp_push(DLLP_NAK, seq_add(rx.next_seq, SEQ_SPACE - 1));
  rx.nak_pending := false;
  rx.ack_pending := false;
end;

-- Lossy channel

ruleset i: channel_index_t do
  rule "drop TLP"
    i < down.count
  ==>
  begin
    tlp_remove(i);
  end;

  rule "corrupt TLP"
    i < down.count & down.entry[i].kind != TLP_BAD
  ==>
  begin
    down.entry[i].kind := TLP_BAD;
  end;

  -- A DLLP that fails its CRC-16 is discarded, so corruption is a drop
  rule "drop DLLP"
    i < up.count
  ==>
  begin
    dllp_remove(i);
  end;
end;

-- Properties

invariant "replay buffer holds the unacknowledged TLPs in order"
  seq_distance(tx.acked_seq, tx.next_seq) = tx.count + 1
  & forall i: slot_t do
      i < tx.count -> tx.buffer[i] = (tx.next_data + DATA_SPACE - tx.count + i) % DATA_SPACE
    end;

invariant "nothing purged before delivery"
  data_distance((tx.next_data + DATA_SPACE - tx.count) % DATA_SPACE, rx.next_data) <= tx.count;

invariant "outstanding TLPs within half the sequence space"
  tx.count <= HALF_SPACE;

liveness "every TLP can be acknowledged"
  tx.count = 0 & !tx.replaying;
