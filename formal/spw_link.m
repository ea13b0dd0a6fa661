-- SpaceWire link model

const
  MESSAGES: 2;
  CREDIT_LIMIT: 2;
  BUFFER_SIZE: 3;
  WIRE_LENGTH: 2;
  ERROR_LIMIT: 2;

type
  Side: enum { A, B };
  LinkState: enum { ErrorReset, ErrorWait, Ready, Started, Connecting, Run };
  Kind: enum { Null, Fct, Data, Eop };
  Message: 0 .. MESSAGES - 1;
  MessageCount: 0 .. MESSAGES;
  Credit: 0 .. CREDIT_LIMIT;

  Character: record
    kind: Kind;
    message: Message;
  end;

  Wire: record
    count: 0 .. WIRE_LENGTH;
    slot: array [0 .. WIRE_LENGTH - 1] of Character;
    silent: boolean;
  end;

  Link: record
    state: LinkState;
    heard: boolean;
    got_null: boolean;
    sent_null: boolean;
    tx_credit: Credit;
    rx_credit: Credit;
  end;

var
  -- Link ends, and wires by receiving end
  link: array [Side] of Link;
  wire: array [Side] of Wire;
  errors: 0 .. ERROR_LIMIT;

  -- Message queue of end A
  finished: MessageCount;
  pointer: MessageCount;
  at_eop: boolean;

  -- Receiver and output log of end B
  holding: boolean;
  held: Character;
  packet_open: boolean;
  packet_message: Message;
  delivered: array [Message] of boolean;
  eop_taken: array [Message] of boolean;

function other(side: Side): Side;
begin
  if side = A then
    return B;
  end;
  return A;
end;

function transmitting(side: Side): boolean;
begin
  return link[side].state = Started | link[side].state = Connecting | link[side].state = Run;
end;

function connected(side: Side): boolean;
begin
  return link[side].state = Connecting | link[side].state = Run;
end;

function buffer_used(): 0 .. 2;
var used: 0 .. 2;
begin
  used := 0;
  if packet_open then
    used := used + 1;
  end;
  if holding then
    used := used + 1;
  end;
  return used;
end;

-- Grant credit below the limit, from B only for room left in its buffer
function fct_due(side: Side): boolean;
begin
  if !connected(side) | link[side].rx_credit = CREDIT_LIMIT then
    return false;
  end;
  if side = B then
    return link[B].rx_credit + buffer_used() < BUFFER_SIZE;
  end;
  return true;
end;

function packet_due(): boolean;
begin
  return link[A].state = Run & pointer < MESSAGES & link[A].tx_credit > 0;
end;

-- Count characters in flight towards one end
function in_flight(side: Side; fct: boolean): 0 .. WIRE_LENGTH;
var count: 0 .. WIRE_LENGTH;
begin
  count := 0;
  for i := 0 to WIRE_LENGTH - 1 do
    if i < wire[side].count then
      if fct & wire[side].slot[i].kind = Fct then
        count := count + 1;
      elsif !fct & (wire[side].slot[i].kind = Data | wire[side].slot[i].kind = Eop) then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- Reset one end after an error or a timeout
procedure go_down(side: Side);
begin
  link[side].state := ErrorReset;
  link[side].heard := false;
  link[side].got_null := false;
  undefine link[side].sent_null;
  link[side].tx_credit := 0;
  link[side].rx_credit := 0;

  -- Drop what is in flight towards the reset receiver
  wire[side].count := 0;
  undefine wire[side].slot;
  wire[side].silent := false;

  -- Rewind A, and cut the open packet of B
  if side = A then
    pointer := finished;
    at_eop := false;
  else
    holding := false;
    undefine held;
    packet_open := false;
    undefine packet_message;
    for m: Message do
      eop_taken[m] := false;
    end;
  end;
end;

procedure connect(side: Side);
begin
  link[side].state := Connecting;
  undefine link[side].sent_null;
end;

procedure send(side: Side; c: Character);
var peer: Side;
begin
  peer := other(side);

  -- Lose the character on a silent wire or at a receiver in reset
  if wire[peer].silent | link[peer].state = ErrorReset then
    return;
  end;

  wire[peer].slot[wire[peer].count] := c;
  wire[peer].count := wire[peer].count + 1;
end;

procedure pop(side: Side);
begin
  for i := 0 to WIRE_LENGTH - 2 do
    wire[side].slot[i] := wire[side].slot[i + 1];
  end;
  undefine wire[side].slot[WIRE_LENGTH - 1];
  wire[side].count := wire[side].count - 1;
end;

procedure deliver(m: Message);
begin
  for j: Message do
    if j < m then
      assert delivered[j] "message delivered ahead of an earlier one";
    end;
  end;
  if delivered[m] then
    assert errors > 0 "message repeated without an error";
  end;

  delivered[m] := true;
  eop_taken[m] := true;
  packet_open := false;
  undefine packet_message;
end;

-- Pass the held N-character into the packet buffer of B
procedure take_held();
begin
  assert link[B].state = Run "N-character taken outside Run";
  if held.kind = Data then
    assert !packet_open "data character inside an open packet";
    packet_open := true;
    packet_message := held.message;
  else
    assert packet_open "EOP without data";
    assert packet_message = held.message "packet of two messages";
    deliver(held.message);
  end;
  holding := false;
  undefine held;
end;

procedure receive(side: Side; c: Character);
begin
  link[side].heard := true;

  -- Skip everything ahead of the first NULL
  if !link[side].got_null then
    if c.kind = Null then
      link[side].got_null := true;
      if link[side].state = Started & link[side].sent_null then
        connect(side);
      end;
    end;
    return;
  end;

  -- Confirm the parity of the held character
  if side = B & holding then
    take_held();
  end;

  switch c.kind
  case Null:
  case Fct:
    if !connected(side) then
      error "character sequence error: FCT before Connecting";
    end;
    assert link[side].tx_credit < CREDIT_LIMIT "FCT beyond the credit limit";
    link[side].tx_credit := link[side].tx_credit + 1;
    link[side].state := Run;
  case Data, Eop:
    if link[side].state != Run then
      error "character sequence error: N-character before Run";
    end;
    assert link[side].rx_credit > 0 "N-character beyond the credit granted";
    link[side].rx_credit := link[side].rx_credit - 1;
    if side = B then
      holding := true;
      held := c;
    end;
  end;
end;

startstate
begin
  for side: Side do
    link[side].state := ErrorReset;
    link[side].heard := false;
    link[side].got_null := false;
    undefine link[side].sent_null;
    link[side].tx_credit := 0;
    link[side].rx_credit := 0;
    wire[side].count := 0;
    undefine wire[side].slot;
    wire[side].silent := false;
  end;
  errors := 0;

  finished := 0;
  pointer := 0;
  at_eop := false;

  holding := false;
  undefine held;
  packet_open := false;
  undefine packet_message;
  for m: Message do
    delivered[m] := false;
    eop_taken[m] := false;
  end;
end;

ruleset side: Side do

  -- Step the link state timers

  -- Leave ErrorReset only once the peer has seen the silence, because ErrorReset
  -- outlasts the peer's disconnect timeout several times over.
  rule "ErrorReset ends"
    link[side].state = ErrorReset & !link[other(side)].heard & wire[other(side)].count = 0
  ==>
  begin
    link[side].state := ErrorWait;
  end;

  -- Leave ErrorWait with a NULL received whenever the peer transmits, because the
  -- peer sends NULLs back to back in Started and ErrorWait lasts for many of them.
  rule "ErrorWait ends"
    link[side].state = ErrorWait & (link[side].got_null | !transmitting(other(side)))
  ==>
  begin
    link[side].state := Ready;
  end;

  rule "link enabled"
    link[side].state = Ready
  ==>
  begin
    link[side].state := Started;
    link[side].sent_null := false;
  end;

  rule "start timeout"
    link[side].state = Started | link[side].state = Connecting
  ==>
  begin
    go_down(side);
  end;

  rule "disconnect"
    link[side].state != ErrorReset & link[side].heard & wire[side].count = 0
    & (!transmitting(other(side)) | wire[side].silent)
  ==>
  begin
    go_down(side);
  end;

  -- Send an FCT first, then packets, then NULL

  rule "send FCT"
    fct_due(side) & wire[other(side)].count < WIRE_LENGTH
  ==>
  var c: Character;
  begin
    c.kind := Fct;
    undefine c.message;
    link[side].rx_credit := link[side].rx_credit + 1;
    send(side, c);
  end;

  -- Send a NULL only into an empty wire. A NULL behind another character changes
  -- nothing at the receiver.
  rule "send NULL"
    transmitting(side) & !fct_due(side) & !(side = A & packet_due())
    & wire[other(side)].count = 0
  ==>
  var c: Character;
  begin
    c.kind := Null;
    undefine c.message;
    send(side, c);
    if link[side].state = Started then
      link[side].sent_null := true;
      if link[side].got_null then
        connect(side);
      end;
    end;
  end;

  -- Receive a character

  rule "receive"
    wire[side].count > 0
  ==>
  var c: Character;
  begin
    c := wire[side].slot[0];
    pop(side);
    receive(side, c);
  end;

  -- Inject errors

  -- Drop the held character on a parity error, because the bad parity bit covers it.
  rule "parity error"
    errors < ERROR_LIMIT & wire[side].count > 0 & link[side].got_null
  ==>
  begin
    pop(side);
    errors := errors + 1;
    go_down(side);
  end;

  -- Take the held character first on an escape error, because its parity arrived
  -- intact ahead of the bad escape.
  rule "escape error"
    errors < ERROR_LIMIT & wire[side].count > 0 & link[side].got_null
  ==>
  begin
    pop(side);
    if side = B & holding then
      take_held();
    end;
    errors := errors + 1;
    go_down(side);
  end;

  rule "transmitter falls silent"
    errors < ERROR_LIMIT & transmitting(side) & !wire[other(side)].silent
    & link[other(side)].heard
  ==>
  begin
    wire[other(side)].silent := true;
    errors := errors + 1;
  end;

end;

-- Send the packets of end A

rule "A sends a packet character"
  packet_due() & !fct_due(A) & wire[B].count < WIRE_LENGTH
==>
var c: Character;
begin
  -- Read and lower the credit in one step, as the transmitter does on one tick.
  c.message := pointer;
  link[A].tx_credit := link[A].tx_credit - 1;
  if at_eop then
    c.kind := Eop;
    pointer := pointer + 1;
    at_eop := false;
  else
    c.kind := Data;
    at_eop := true;
  end;
  send(A, c);
end;

-- Finish the oldest message only once B has taken its EOP and is still in Run. This
-- step stands for the guard time. B takes an EOP only when the character after it
-- shows good parity, and a B that goes down before the guard time ends is seen by A
-- as a disconnection, which takes A out of Run first.
rule "A finishes its oldest message"
  finished < pointer & link[A].state = Run & link[B].state = Run & eop_taken[finished]
==>
begin
  eop_taken[finished] := false;
  finished := finished + 1;
end;

-- Check delivery and credit

invariant "every finished message was delivered"
  forall m: Message do
    m < finished -> delivered[m]
  end;

invariant "A sends no more than B granted"
  connected(A) & connected(B)
  -> link[A].tx_credit + in_flight(B, false) + in_flight(A, true) <= link[B].rx_credit;

invariant "B grants no more than A has room for"
  connected(A) & connected(B)
  -> link[B].tx_credit + in_flight(B, true) <= link[A].rx_credit;

liveness "B delivers both messages"
  forall m: Message do
    delivered[m]
  end;

liveness "A finishes both messages"
  finished = MESSAGES;
