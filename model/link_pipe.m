-- Link retry pipeline

-- One rule is one clock cycle of the sender at port 0 and the receiver at
-- port 1. Beats reach the receiver in the cycle they are sent. Control beats
-- back to the sender take one cycle.
const
  ROOM:       3;   -- replay room in beats
  STAGE:      2;   -- staged packets waiting to be sent
  VERDICT:    3;   -- cycles from a packet's last beat to its verdict
  LSN_MOD:    4;   -- more than the packets that fit in the replay room
  NUMBER_MOD: 8;   -- ghost packet number modulus
  BLOCK_MOD:  4;   -- blocks counter modulus, one block per packet

type
  beats_t:    1..2;
  room_t:     0..ROOM;
  staged_n:   0..STAGE;
  slot_t:     0..ROOM-1;
  replay_n_t: 0..ROOM;
  lsn_t:      0..LSN_MOD-1;
  number_t:   0..NUMBER_MOD-1;
  block_t:    0..BLOCK_MOD-1;
  depth_t:    0..VERDICT-1;
  kind_t:     enum { DATA, CTRL };

  -- error on the beat sent in a cycle
  fault_t: enum { CLEAN, BAD_CRC, BAD_LSN };

  -- reply of the receiver in a cycle
  answer_t: enum { QUIET, SEND, LOST };

  -- packet between its last beat and its verdict
  pending_t: record
    kind:   kind_t;
    number: number_t;   -- data, ghost; its LSN is number % LSN_MOD
    beats:  beats_t;    -- data
    in_seq: boolean;    -- data, LSN matched and nothing bad before it
    bad:    boolean;
    tag:    lsn_t;      -- control, RESYNC_TAG
    sent:   block_t;    -- control, SENT
  end;

  -- control beat from the receiver
  reply_t: record
    nak: boolean;
    lsn: lsn_t;
  end;

var
  -- sender: staging after commit, replay buffer after the first beat
  staged:       array [0..STAGE-1] of beats_t;
  staged_count: staged_n;
  replay:       array [slot_t] of beats_t;
  replay_count: replay_n_t;
  replay_base:  number_t;
  room:         room_t;
  replaying:    boolean;
  replay_next:  replay_n_t;   -- next packet to replay
  replay_due:   boolean;      -- replay waits for the packet end
  beats_left:   0..1;         -- beats left of the packet on the wire
  wire_packet:  number_t;
  sent:         block_t;

  -- reverse path register
  reply:       reply_t;
  reply_valid: boolean;

  -- receiver
  receiving:   boolean;    -- a two-beat packet is half received
  arriving:    pending_t;
  pending:     array [depth_t] of pending_t;
  speculative: lsn_t;      -- expected LSN if every pending packet is good
  expect:      number_t;   -- committed, its LSN is expect % LSN_MOD
  blocks:      block_t;
  nak_due:     boolean;

-- Helpers

function lsn_of(g: number_t): lsn_t;
begin
  return g % LSN_MOD;
end;

function replay_beats(): 0..ROOM+ROOM;
var n: 0..ROOM+ROOM;
begin
  n := 0;
  for i: slot_t do
    if i < replay_count then
      n := n + replay[i];
    end;
  end;
  return n;
end;

function charged(): 0..ROOM+ROOM+ROOM+ROOM;
var n: 0..ROOM+ROOM+ROOM+ROOM;
begin
  n := replay_beats();
  for i: 0..STAGE-1 do
    if i < staged_count then
      n := n + staged[i];
    end;
  end;
  return n;
end;

function pending_in_seq(): 0..VERDICT+1;
var n: 0..VERDICT+1;
begin
  n := 0;
  for i: depth_t do
    if !isundefined(pending[i].kind) then
      if pending[i].kind = DATA & pending[i].in_seq then
        n := n + 1;
      end;
    end;
  end;
  if receiving then
    if arriving.in_seq then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Sender steps

procedure release(n: replay_n_t);
begin
  assert (expect + NUMBER_MOD - replay_base) % NUMBER_MOD >= n
    "ACK covers a packet not accepted";
  for i: slot_t do
    if i < n then
      room := room + replay[i];
    end;
  end;
  for i: slot_t do
    if i + n < replay_count then
      replay[i] := replay[i+n];
    else
      undefine replay[i];
    end;
  end;
  replay_count := replay_count - n;
  replay_base := (replay_base + n) % NUMBER_MOD;
  if replay_next > n then
    replay_next := replay_next - n;
  else
    replay_next := 0;
  end;
end;

procedure take_reply();
var n: lsn_t;
begin
  n := (reply.lsn + LSN_MOD - lsn_of(replay_base)) % LSN_MOD;
  if n > replay_count then
    error "ACK or NAK outside the outstanding window";
  end;
  cover "ACK releases a packet during its replay"
    replaying & n > 0 & replay_next > 0;
  release(n);
  if reply.nak then
    replay_due := true;
  end;
  undefine reply;
  reply_valid := false;
end;

-- Receiver steps

procedure poison();
begin
  for i: depth_t do
    if !isundefined(pending[i].kind) then
      if pending[i].kind = DATA then
        pending[i].in_seq := false;
      end;
    end;
  end;
  if receiving then
    arriving.in_seq := false;
  end;
  speculative := lsn_of(expect);
end;

procedure verdict(p: pending_t; arrived: boolean);
begin
  if p.kind = CTRL then
    if !p.bad & lsn_of(expect) = p.tag then
      assert blocks = p.sent "resynchronization changed blocks received";
      cover "resynchronization with a packet pending" pending_in_seq() > 0;
      blocks := p.sent;
    end;
  elsif p.bad then
    cover "bad packet poisons a pending one" pending_in_seq() > 0;
    cover "bad verdict in the cycle of a first beat" arrived;
    nak_due := true;
    poison();
  elsif p.in_seq then
    assert p.number = expect "packet accepted out of order";
    expect := (expect + 1) % NUMBER_MOD;
    blocks := (blocks + 1) % BLOCK_MOD;
  else
    cover "good packet after a bad one dropped" true;
  end;
end;

-- Start state: after link init

startstate "link active"
begin
  undefine staged;
  staged_count := 0;
  undefine replay;
  replay_count := 0;
  replay_base := 0;
  room := ROOM;
  replaying := false;
  replay_next := 0;
  replay_due := false;
  beats_left := 0;
  undefine wire_packet;
  sent := 0;
  undefine reply;
  reply_valid := false;
  receiving := false;
  undefine arriving;
  undefine pending;
  speculative := 0;
  expect := 0;
  blocks := 0;
  nak_due := false;
end;

-- One clock cycle

ruleset commit: 0..2; stall: boolean; fault: fault_t; ctl: boolean;
        timeout: boolean; answer: answer_t do
  rule "cycle"
    (commit = 0 | (commit <= room & staged_count < STAGE)) &
    (!timeout |
     (replay_count > 0 & staged_count = 0 & beats_left = 0 & !replaying)) &
    (!stall | beats_left > 0) &
    (!ctl | (!stall & beats_left = 0)) &
    (fault = CLEAN | (!stall & !ctl)) &
    (fault != BAD_LSN | beats_left = 0) &
    (answer != LOST | nak_due)
  ==>
  var
    room_now:    room_t;
    wire:        boolean;
    first:       boolean;
    last:        boolean;
    wire_kind:   kind_t;
    wire_number: number_t;
    wire_beats:  beats_t;
    wire_tag:    lsn_t;
    wire_sent:   block_t;
    done:        pending_t;
    done_valid:  boolean;
    nak_now:     boolean;
    expect_now:  lsn_t;
  begin
    -- Sample registers that this cycle reads before it writes them
    room_now := room;
    nak_now := nak_due;
    expect_now := lsn_of(expect);
    wire := false;
    first := false;
    last := false;

    -- Apply the reply sent in the last cycle
    if reply_valid then
      take_reply();
    end;
    if timeout then
      cover "replay timeout" true;
      replay_due := true;
    end;
    cover "replay waits for the end of a packet" replay_due & beats_left > 0;
    cover "PCS stall before a replay" replay_due & stall;

    -- Send one beat unless the PCS stalls
    if !stall then
      if beats_left > 0 then
        wire := true;
        wire_kind := DATA;
        wire_number := wire_packet;
        last := true;
        beats_left := 0;
      else
        -- Start a replay only between packets
        if replay_due then
          replay_due := false;
          replay_next := 0;
          replaying := replay_count > 0;
        end;
        if replaying & replay_next >= replay_count then
          replaying := false;
        end;
        if ctl then
          wire := true;
          first := true;
          last := true;
          wire_kind := CTRL;
          wire_tag := lsn_of((replay_base + replay_count) % NUMBER_MOD);
          wire_sent := sent;
        elsif replaying then
          wire := true;
          first := true;
          wire_kind := DATA;
          wire_number := (replay_base + replay_next) % NUMBER_MOD;
          wire_beats := replay[replay_next];
          replay_next := replay_next + 1;
        elsif staged_count > 0 then
          assert replay_beats() + staged[0] <= ROOM "replay buffer overflow";
          wire := true;
          first := true;
          wire_kind := DATA;
          wire_number := (replay_base + replay_count) % NUMBER_MOD;
          wire_beats := staged[0];
          replay[replay_count] := staged[0];
          replay_count := replay_count + 1;
          sent := (sent + 1) % BLOCK_MOD;
          for i: 0..STAGE-2 do
            if i + 1 < staged_count then
              staged[i] := staged[i+1];
            else
              undefine staged[i];
            end;
          end;
          undefine staged[STAGE-1];
          staged_count := staged_count - 1;
        end;
        if first & wire_kind = DATA then
          if wire_beats = 2 then
            beats_left := 1;
            wire_packet := wire_number;
          else
            last := true;
          end;
        end;
      end;
    end;
    if beats_left = 0 then
      undefine wire_packet;
    end;

    -- Charge replay room at commit, against the room at the cycle start
    if commit > 0 then
      assert commit <= room_now "commit beyond replay room";
      staged[staged_count] := commit;
      staged_count := staged_count + 1;
      room := room - commit;
    end;

    -- Take the beat: LSN check at the first beat
    assume "faults hit data beats only"
      fault = CLEAN | (wire & wire_kind = DATA);
    assume "an LSN is garbled only at a first beat" fault != BAD_LSN | first;
    if wire then
      if first then
        assert !receiving "packet started inside a packet";
        undefine arriving;
        arriving.kind := wire_kind;
        arriving.bad := fault != CLEAN;
        if wire_kind = DATA then
          arriving.number := wire_number;
          arriving.beats := wire_beats;
          arriving.in_seq :=
            fault != BAD_LSN & lsn_of(wire_number) = speculative;
          if arriving.in_seq then
            speculative := (speculative + 1) % LSN_MOD;
          end;
        else
          arriving.tag := wire_tag;
          arriving.sent := wire_sent;
        end;
        receiving := true;
      else
        assert receiving "beat outside a packet";
        assert arriving.number = wire_number "beats of two packets mixed";
        if fault != CLEAN then
          arriving.bad := true;
        end;
      end;
    end;

    -- Shift the verdict pipeline; a bad verdict also marks the packet
    -- whose first beat arrived in this cycle
    done_valid := !isundefined(pending[VERDICT-1].kind);
    if done_valid then
      done := pending[VERDICT-1];
    end;
    for j: 0..VERDICT-2 do
      pending[VERDICT-1-j] := pending[VERDICT-2-j];
    end;
    undefine pending[0];
    if wire & last then
      pending[0] := arriving;
      receiving := false;
      undefine arriving;
    end;
    if done_valid then
      verdict(done, wire & first & wire_kind = DATA);
    end;

    -- Send a reply with the committed expected LSN
    if answer != QUIET then
      if answer = SEND then
        reply.nak := nak_now;
        reply.lsn := expect_now;
        reply_valid := true;
      end;
      if nak_now then
        cover "NAK lost" answer = LOST;
        nak_due := false;
      end;
    end;
  end;
end;

-- Properties

cover "replay room short of a two-beat packet with packets staged"
  room < 2 & staged_count > 0;

invariant "replay room accounts for every charged beat"
  room + charged() = ROOM;

invariant "speculative LSN counts the pending packets"
  speculative = (lsn_of(expect) + pending_in_seq()) % LSN_MOD;

invariant "receiver expects a packet inside the window"
  (expect + NUMBER_MOD - replay_base) % NUMBER_MOD <= replay_count;

liveness "every committed packet can be delivered and acknowledged"
  staged_count = 0 & replay_count = 0;
