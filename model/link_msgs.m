-- Link retry and init messages

-- Port 0 sends data and port 1 receives it. Control beats flow both ways.
const
  WINDOW:        2;   -- packets outstanding
  LSN_MOD:       4;   -- LSN modulus, twice the window
  NUMBER_MOD:    8;   -- ghost packet number modulus
  CELLS:         2;   -- receive buffer cells, one block each
  BLOCK_MOD:     4;   -- credit counter modulus
  FORWARD_DEPTH: 3;   -- beats in flight from port 0
  REVERSE_DEPTH: 1;   -- beats in flight from port 1
  RESETS:        2;   -- port resets in one run
  SESSIONS:      5;   -- ghost sessions per port

type
  port_t:      0..1;
  link_t:      enum { DOWN, INIT, CONFIRM, ACTIVE };
  kind_t:      enum { DATA, CTRL };
  number_t:    0..NUMBER_MOD-1;
  lsn_t:       0..LSN_MOD-1;
  block_t:     0..BLOCK_MOD-1;
  session_t:   0..SESSIONS-1;
  window_t:    0..WINDOW;
  slot_t:      0..WINDOW-1;
  cell_t:      0..CELLS;
  forward_n_t: 0..FORWARD_DEPTH;
  reverse_n_t: 0..REVERSE_DEPTH;

  -- beat from port 0: data packet or control beat
  forward_t: record
    kind:     kind_t;
    number:   number_t;    -- data, ghost; its LSN is number % LSN_MOD
    stomp:    boolean;     -- data
    init:     boolean;     -- control
    init_ack: boolean;     -- control
    sent:     block_t;     -- control, active only (RESYNC SENT)
    tag:      lsn_t;       -- control, active only (RESYNC_TAG)
    session:  session_t;   -- ghost, session of the sender
  end;

  -- control beat from port 1
  reverse_t: record
    init:     boolean;
    init_ack: boolean;
    nak:      boolean;     -- active only
    lsn:      lsn_t;       -- active only (ACK_LSN and NAK_LSN)
    limit:    block_t;
    session:  session_t;   -- ghost
  end;

var
  -- handshake state of both ports
  state:   array [port_t] of link_t;
  session: array [port_t] of session_t;   -- ghost, bumped at every restart
  peer:    array [port_t] of session_t;   -- ghost, partner session paired with
  owed:    array [port_t] of boolean;     -- ghost, partner reset owes a restart
  resets:  0..RESETS;

  -- sender at port 0
  base:      number_t;
  count:     window_t;
  pass_sent: window_t;                    -- copies of the window already sent
  stomped:   array [slot_t] of boolean;
  seen:      array [slot_t] of boolean;   -- ghost, accepted by the receiver
  limit:     block_t;
  sent:      block_t;

  -- receiver at port 1
  expect:  number_t;   -- its LSN is expect % LSN_MOD
  nak_due: boolean;
  blocks:  block_t;
  used:    cell_t;

  -- channels
  forward:       array [0..FORWARD_DEPTH-1] of forward_t;
  forward_count: forward_n_t;
  reverse:       array [0..REVERSE_DEPTH-1] of reverse_t;
  reverse_count: reverse_n_t;

-- Arithmetic helpers

function lsn_of(g: number_t): lsn_t;
begin
  return g % LSN_MOD;
end;

function lsn_diff(a: lsn_t; b: lsn_t): lsn_t;
begin
  return (a + LSN_MOD - b) % LSN_MOD;
end;

function credit(): block_t;
begin
  if isundefined(limit) then
    return 0;
  end;
  return (limit + BLOCK_MOD - sent) % BLOCK_MOD;
end;

function advertised(): block_t;
begin
  return (blocks + CELLS - used) % BLOCK_MOD;
end;

function in_flight(): number_t;
begin
  return (base + count + NUMBER_MOD - expect) % NUMBER_MOD;
end;

-- Channel helpers

procedure forward_pop();
begin
  for i: 0..FORWARD_DEPTH-1 do
    if i + 1 < FORWARD_DEPTH then
      forward[i] := forward[i+1];
    end;
  end;
  undefine forward[FORWARD_DEPTH-1];
  forward_count := forward_count - 1;
end;

procedure reverse_pop();
begin
  for i: 0..REVERSE_DEPTH-1 do
    if i + 1 < REVERSE_DEPTH then
      reverse[i] := reverse[i+1];
    end;
  end;
  undefine reverse[REVERSE_DEPTH-1];
  reverse_count := reverse_count - 1;
end;

-- Per-port state resets

procedure fresh_sender();
begin
  base := 0;
  count := 0;
  pass_sent := 0;
  undefine stomped;
  undefine seen;
  undefine limit;
  sent := 0;
end;

-- Keep the buffer contents because they belong to the previous session.
procedure fresh_receiver();
begin
  expect := 0;
  nak_due := false;
  blocks := 0;
end;

procedure bump_session(p: port_t);
begin
  assert session[p] < SESSIONS-1 "ghost session range too small";
  session[p] := session[p] + 1;
  undefine peer[p];
end;

procedure restart(p: port_t);
begin
  assert owed[p] "port restarted without a partner reset to answer";
  owed[p] := false;
  bump_session(p);
  if p = 0 then
    fresh_sender();
  else
    fresh_receiver();
  end;
  state[p] := INIT;
end;

procedure go_active(p: port_t; s: session_t);
begin
  state[p] := ACTIVE;
  peer[p] := s;
  owed[p] := (s != session[1-p]);
end;

-- Sender side

procedure take_limit(l: block_t);
begin
  limit := l;
  assert credit() <= CELLS "credit beyond the receive buffer";
end;

procedure release(n: window_t);
begin
  for i: slot_t do
    if i < n then
      assert seen[i] "ACK covers a packet not accepted";
    end;
  end;
  for i: slot_t do
    if i + n < count then
      stomped[i] := stomped[i+n];
      seen[i] := seen[i+n];
    else
      undefine stomped[i];
      undefine seen[i];
    end;
  end;
  base := (base + n) % NUMBER_MOD;
  count := count - n;
  if pass_sent > n then
    pass_sent := pass_sent - n;
  else
    pass_sent := 0;
  end;
end;

procedure sender_active_beat(b: reverse_t);
var n: lsn_t;
begin
  assert b.session = peer[0]
    "active sender used a beat from an unpaired session";
  n := lsn_diff(b.lsn, lsn_of(base));
  if n > count then
    error "ACK or NAK outside the outstanding window";
  end;
  release(n);
  if b.nak then
    pass_sent := 0;
  end;
  take_limit(b.limit);
end;

-- Receiver side

procedure accept(f: forward_t);
var slot: number_t;
begin
  assert f.session = peer[1] "packet of an unpaired session accepted";
  assert f.number = expect "packet accepted out of order";
  assert used < CELLS "accepted packet found no free cell";
  if f.session = session[0] then
    slot := (f.number + NUMBER_MOD - base) % NUMBER_MOD;
    assert slot < count "accepted packet not outstanding";
    seen[slot] := true;
  else
    cover "packet in flight at a sender restart accepted" true;
  end;
  cover "packet accepted across the LSN wrap"
    lsn_of(f.number) = 0 & f.number != 0;
  cover "stomped packet accepted in sequence" f.stomp;
  expect := (expect + 1) % NUMBER_MOD;
  blocks := (blocks + 1) % BLOCK_MOD;
  used := used + 1;
end;

-- A stomped CRC wins over the length error of a truncated packet.
procedure receive_data(f: forward_t; corrupt: boolean);
var d: lsn_t;
begin
  if corrupt then
    cover "corrupt packet NAKed" true;
    nak_due := true;
    return;
  end;
  d := lsn_diff(lsn_of(f.number), lsn_of(expect));
  if d = 0 then
    accept(f);
  elsif d < WINDOW then
    cover "gap NAKed" true;
    nak_due := true;
  else
    cover "duplicate dropped" true;
  end;
end;

procedure receiver_resync(f: forward_t);
begin
  assert f.session = peer[1]
    "active receiver used a beat from an unpaired session";
  if lsn_of(expect) = f.tag then
    assert blocks = f.sent "resynchronization changed blocks received";
    blocks := f.sent;
    cover "resynchronization applied" used > 0;
  end;
end;

-- Handshake, common to both ports. Return true when the beat's active
-- fields must be applied.
function handshake(p: port_t; init: boolean; init_ack: boolean; s: session_t;
                   l: block_t): boolean;
begin
  if !init & !init_ack then
    error "control beat with neither INIT nor INIT_ACK";
  end;
  switch state[p]
  case DOWN:
    cover "beat dropped while DOWN" true;
    return false;

  case INIT:
    if !init then
      cover "active partner beat ignored in INIT" true;
      return false;
    end;
    if p = 0 then
      take_limit(l);
    end;
    if init_ack then
      cover "INIT left for ACTIVE on INIT with INIT_ACK" true;
      go_active(p, s);
    else
      state[p] := CONFIRM;
    end;
    return false;

  case CONFIRM:
    if !init then
      cover "CONFIRM left on an active partner beat" true;
      go_active(p, s);
      return true;
    end;
    if p = 0 then
      take_limit(l);
    end;
    if init_ack then
      go_active(p, s);
    else
      cover "INIT copy ignored in CONFIRM" true;
    end;
    return false;

  case ACTIVE:
    if !init then
      return true;
    end;
    if init_ack then
      cover "INIT copy ignored while ACTIVE" true;
      if p = 0 then
        take_limit(l);
      end;
      return false;
    end;
    cover "restart on a partner INIT" true;
    restart(p);
    if p = 0 then
      take_limit(l);
    end;
    state[p] := CONFIRM;
    return false;
  end;
end;

-- Start state: both ports leave a global reset

startstate "global reset"
begin
  for p: port_t do
    state[p] := DOWN;
    session[p] := 0;
    undefine peer[p];
    owed[p] := false;
  end;
  resets := RESETS;
  fresh_sender();
  fresh_receiver();
  used := 0;
  undefine forward;
  forward_count := 0;
  undefine reverse;
  reverse_count := 0;
end;

-- Port reset at any point

ruleset p: port_t do
  rule "port reset"
    resets > 0
  ==>
  begin
    resets := resets - 1;
    owed[1-p] := true;
    owed[p] := false;
    bump_session(p);
    state[p] := DOWN;
    if p = 0 then
      fresh_sender();
      undefine reverse;
      reverse_count := 0;
    else
      fresh_receiver();
      used := 0;
      undefine forward;
      forward_count := 0;
    end;
  end;

  -- The quiet time covers a round trip, so both directions have drained.
  rule "quiet time ends"
    state[p] = DOWN & forward_count = 0 & reverse_count = 0
  ==>
  begin
    state[p] := INIT;
  end;
end;

-- Sender rules

rule "replay a packet"
  state[0] = ACTIVE & pass_sent < count & forward_count < FORWARD_DEPTH
==>
begin
  forward[forward_count].kind := DATA;
  forward[forward_count].number := (base + pass_sent) % NUMBER_MOD;
  forward[forward_count].stomp := stomped[pass_sent];
  forward[forward_count].session := session[0];
  forward_count := forward_count + 1;
  pass_sent := pass_sent + 1;
end;

-- Allow one stomped packet in the window at a time to bound the state space.
ruleset stomp: boolean do
  rule "send a new packet"
    state[0] = ACTIVE & pass_sent = count & count < WINDOW & credit() > 0 &
    forward_count < FORWARD_DEPTH &
    (stomp -> forall i: slot_t do i >= count | !stomped[i] end)
  ==>
  begin
    forward[forward_count].kind := DATA;
    forward[forward_count].number := (base + count) % NUMBER_MOD;
    forward[forward_count].stomp := stomp;
    forward[forward_count].session := session[0];
    forward_count := forward_count + 1;
    stomped[count] := stomp;
    seen[count] := false;
    count := count + 1;
    pass_sent := count;
    cover "credit counter wraps" sent = BLOCK_MOD-1;
    sent := (sent + 1) % BLOCK_MOD;
  end;
end;

rule "replay timeout"
  state[0] = ACTIVE & count > 0
==>
begin
  pass_sent := 0;
end;

rule "sender sends a control beat"
  state[0] != DOWN & forward_count < FORWARD_DEPTH
==>
begin
  forward[forward_count].kind := CTRL;
  forward[forward_count].init := state[0] != ACTIVE;
  forward[forward_count].init_ack := state[0] != INIT;
  if state[0] = ACTIVE then
    forward[forward_count].sent := sent;
    forward[forward_count].tag := lsn_of((base + count) % NUMBER_MOD);
  end;
  forward[forward_count].session := session[0];
  forward_count := forward_count + 1;
end;

-- Receiver rules

rule "receiver sends a control beat"
  state[1] != DOWN & reverse_count < REVERSE_DEPTH
==>
begin
  reverse[reverse_count].init := state[1] != ACTIVE;
  reverse[reverse_count].init_ack := state[1] != INIT;
  if state[1] = ACTIVE then
    reverse[reverse_count].nak := nak_due;
    reverse[reverse_count].lsn := lsn_of(expect);
    nak_due := false;
  end;
  reverse[reverse_count].limit := advertised();
  reverse[reverse_count].session := session[1];
  reverse_count := reverse_count + 1;
end;

rule "receive buffer drains"
  used > 0
==>
begin
  used := used - 1;
end;

-- Channel rules

ruleset corrupt: boolean do
  rule "port 1 takes a beat"
    forward_count > 0 & (!corrupt | forward[0].kind = DATA)
  ==>
  var f: forward_t;
  begin
    f := forward[0];
    forward_pop();
    if f.kind = DATA then
      if state[1] = ACTIVE then
        receive_data(f, corrupt);
      elsif state[1] = INIT | state[1] = CONFIRM then
        cover "data dropped before ACTIVE" true;
      end;
    elsif handshake(1, f.init, f.init_ack, f.session, 0) then
      receiver_resync(f);
    end;
  end;
end;

rule "port 0 takes a beat"
  reverse_count > 0
==>
var b: reverse_t;
begin
  b := reverse[0];
  reverse_pop();
  if handshake(0, b.init, b.init_ack, b.session, b.limit) then
    sender_active_beat(b);
  end;
end;

rule "beat from port 0 lost"
  forward_count > 0
==>
begin
  forward_pop();
end;

rule "beat from port 1 lost"
  reverse_count > 0
==>
begin
  if !reverse[0].init & reverse[0].nak & state[0] = ACTIVE &
     lsn_of(base) + count > LSN_MOD then
    cover "NAK lost while the window spans the LSN wrap" true;
  end;
  reverse_pop();
end;

-- Properties

invariant "both active means mutually paired"
  state[0] = ACTIVE & state[1] = ACTIVE ->
    peer[0] = session[1] & peer[1] = session[0];

invariant "paired sender faces a receiver past INIT"
  state[0] = ACTIVE & peer[0] = session[1] ->
    state[1] = CONFIRM | state[1] = ACTIVE;

invariant "receiver expects a packet inside the window"
  state[0] = ACTIVE & peer[0] = session[1] ->
    in_flight() <= count;

invariant "sender credit never exceeds receiver room"
  state[0] = ACTIVE & peer[0] = session[1] ->
    credit() + in_flight() <= CELLS - used;

liveness "link can return to idle with full credit"
  state[0] = ACTIVE & state[1] = ACTIVE & peer[0] = session[1] &
  peer[1] = session[0] & count = 0 & used = 0 & credit() = CELLS;
