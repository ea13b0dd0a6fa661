-- SpaceWire link model

-- End A is the port with its messages, receive queue and RMAP target, and end B
-- an initiator. The queue holds the credit cap and one more FCT, as 64 = 56 + 8
-- does in the port.
const
  MESSAGES: 2;
  COMMANDS: 2;
  COMMAND_DATA: 2;
  IDENTS: (MESSAGES > COMMANDS ? MESSAGES : COMMANDS);
  FCT_CREDIT: 2;
  CREDIT_LIMIT: 4;
  QUEUE_SIZE: 6;
  WIRE_LENGTH: 2;
  ERROR_LIMIT: 2;

  -- Rules under trial, all off in the passing model
  FCT_ROOM_ONLY: false;
  HELD_UNCOUNTED: false;
  DATA_BEFORE_FCT: false;

type
  Side: enum { A, B };
  LinkState: enum { ErrorReset, ErrorWait, Ready, Started, Connecting, Run };
  Kind: enum { Null, Fct, Data, Eop, Eep };
  Source: enum { Message, Reply, Command };
  Ident: 0 .. IDENTS - 1;
  MessageId: 0 .. MESSAGES - 1;
  MessageCount: 0 .. MESSAGES;
  CommandId: 0 .. COMMANDS - 1;
  CommandCount: 0 .. COMMANDS;
  Credit: 0 .. CREDIT_LIMIT;
  Granted: 0 .. QUEUE_SIZE;
  TargetState: enum { Reading, Executing, Waiting, Sending };

  Character: record
    kind: Kind;
    source: Source;
    ident: Ident;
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
    rx_credit: Granted;
    holding: boolean;
    held: Character;
  end;

var
  -- Link ends, and wires by receiving end
  link: array [Side] of Link;
  wire: array [Side] of Wire;
  errors: 0 .. ERROR_LIMIT;

  -- Message queue and packetizer of end A
  finished: MessageCount;
  pointer: MessageCount;
  fct_sent: boolean;
  sending: boolean;
  sending_source: Source;
  last_source: Source;
  passed_reply: 0 .. 1;

  -- Receive queue and RMAP target of end A
  queue_count: 0 .. QUEUE_SIZE;
  queue: array [0 .. QUEUE_SIZE - 1] of Character;
  queue_open: boolean;
  target: TargetState;
  command_open: boolean;
  command: Ident;

  -- Command source of end B
  next_command: CommandCount;
  command_sent: 0 .. COMMAND_DATA;

  -- Receiver and output log of end B
  packet_open: boolean;
  packet: Character;
  delivered: array [MessageId] of boolean;
  eop_taken: array [MessageId] of boolean;
  replied: array [CommandId] of boolean;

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

-- Count the queue entries that the receiver has already spent credit on
function queue_used(): 0 .. QUEUE_SIZE + 1;
begin
  if link[A].holding & !HELD_UNCOUNTED then
    return queue_count + 1;
  end;
  return queue_count;
end;

-- Grant credit up to the cap, and from A only while its queue has room for the
-- credit granted, one more FCT and an EEP. B takes every character at once.
function fct_due(side: Side): boolean;
begin
  if !connected(side) then
    return false;
  end;
  if side = A & FCT_ROOM_ONLY then
    return queue_used() + link[A].rx_credit + FCT_CREDIT + 1 <= QUEUE_SIZE;
  end;
  if link[side].rx_credit > CREDIT_LIMIT - FCT_CREDIT then
    return false;
  end;
  if side = A then
    return queue_used() + link[A].rx_credit + FCT_CREDIT + 1 <= QUEUE_SIZE;
  end;
  return true;
end;

function message_waits(): boolean;
begin
  return pointer < MESSAGES;
end;

function reply_waits(): boolean;
begin
  return target = Waiting;
end;

function packet_due(side: Side): boolean;
begin
  if link[side].state != Run | link[side].tx_credit = 0 then
    return false;
  end;
  if side = A then
    return (fct_sent | DATA_BEFORE_FCT) & (sending | message_waits() | reply_waits());
  end;
  return next_command < COMMANDS;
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

procedure push(c: Character);
begin
  assert queue_count < QUEUE_SIZE "receive queue overflow";
  queue[queue_count] := c;
  queue_count := queue_count + 1;
  queue_open := c.kind = Data;
end;

-- End the packet that the link cut in the queue
procedure push_eep();
var c: Character;
begin
  if queue_open then
    c.kind := Eep;
    undefine c.source;
    undefine c.ident;
    push(c);
  end;
end;

procedure pop_queue();
begin
  for i := 0 to QUEUE_SIZE - 2 do
    queue[i] := queue[i + 1];
  end;
  undefine queue[QUEUE_SIZE - 1];
  queue_count := queue_count - 1;
end;

procedure drop_reply();
begin
  if target = Waiting | target = Sending then
    target := Reading;
    undefine command;
  end;
end;

-- Reset one end after an error, a timeout or a disconnection
procedure go_down(side: Side);
begin
  link[side].state := ErrorReset;
  link[side].heard := false;
  link[side].got_null := false;
  undefine link[side].sent_null;
  link[side].tx_credit := 0;
  link[side].rx_credit := 0;
  link[side].holding := false;
  undefine link[side].held;

  -- Drop what is in flight towards the reset receiver
  wire[side].count := 0;
  undefine wire[side].slot;
  wire[side].silent := false;

  if side = A then
    -- Rewind the messages, drop the reply and end a cut command with EEP
    pointer := finished;
    fct_sent := false;
    if sending & sending_source = Reply then
      assert target = Sending "reply sent without its command";
    end;
    sending := false;
    undefine sending_source;
    passed_reply := 0;
    drop_reply();
    push_eep();
  else
    -- Cut the open packet, and give up a command that was cut
    packet_open := false;
    undefine packet;
    for m: MessageId do
      eop_taken[m] := false;
    end;
    if command_sent > 0 then
      next_command := next_command + 1;
      command_sent := 0;
    end;
  end;
end;

procedure connect(side: Side);
begin
  link[side].state := Connecting;
  undefine link[side].sent_null;
  if side = A then
    fct_sent := false;
  end;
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

procedure deliver(c: Character);
begin
  if c.source = Message then
    for j: MessageId do
      if j < c.ident then
        assert delivered[j] "message delivered ahead of an earlier one";
      end;
    end;
    if delivered[c.ident] then
      assert errors > 0 "message repeated without an error";
    end;
    delivered[c.ident] := true;
    eop_taken[c.ident] := true;
  else
    assert c.ident < next_command | (command_sent > 0 & c.ident = next_command)
      "reply to a command never sent";
    assert !replied[c.ident] "reply repeated";
    for j: CommandId do
      if j > c.ident then
        assert !replied[j] "reply ahead of a later command's";
      end;
    end;
    replied[c.ident] := true;
  end;
end;

-- Pass the held N-character on: into the queue at A, into the packet log at B
procedure take_held(side: Side);
var c: Character;
begin
  assert link[side].state = Run "N-character taken outside Run";
  c := link[side].held;
  link[side].holding := false;
  undefine link[side].held;

  if side = A then
    assert c.source = Command "A received a packet that B does not send";
    push(c);
  else
    assert c.source != Command "B received a packet that A does not send";
    if c.kind = Data then
      assert !packet_open "data character inside an open packet";
      packet_open := true;
      packet := c;
    else
      assert packet_open "EOP without data";
      assert packet.source = c.source & packet.ident = c.ident "packet of two sources or idents";
      packet_open := false;
      undefine packet;
      deliver(c);
    end;
  end;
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
  if link[side].holding then
    take_held(side);
  end;

  switch c.kind
  case Null:
  case Fct:
    if !connected(side) then
      error "character sequence error: FCT before Connecting";
    end;
    if link[side].tx_credit + FCT_CREDIT > CREDIT_LIMIT then
      error "credit error: FCT beyond the credit cap";
    end;
    link[side].tx_credit := link[side].tx_credit + FCT_CREDIT;
    link[side].state := Run;
  case Data, Eop:
    if link[side].state != Run then
      error "character sequence error: N-character before Run";
    end;
    if link[side].rx_credit = 0 then
      error "credit error: N-character beyond the credit granted";
    end;
    link[side].rx_credit := link[side].rx_credit - 1;
    link[side].holding := true;
    link[side].held := c;
  case Eep:
    error "EEP on the wire";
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
    link[side].holding := false;
    undefine link[side].held;
    wire[side].count := 0;
    undefine wire[side].slot;
    wire[side].silent := false;
  end;
  errors := 0;

  finished := 0;
  pointer := 0;
  fct_sent := false;
  sending := false;
  undefine sending_source;
  last_source := Reply;
  passed_reply := 0;

  queue_count := 0;
  undefine queue;
  queue_open := false;
  target := Reading;
  command_open := false;
  undefine command;

  next_command := 0;
  command_sent := 0;

  packet_open := false;
  undefine packet;
  for m: MessageId do
    delivered[m] := false;
    eop_taken[m] := false;
  end;
  for m: CommandId do
    replied[m] := false;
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
    undefine c.source;
    undefine c.ident;
    link[side].rx_credit := link[side].rx_credit + FCT_CREDIT;
    if side = A then
      fct_sent := true;
    end;
    send(side, c);
  end;

  -- Send a NULL only into an empty wire. A NULL behind another character changes
  -- nothing at the receiver.
  rule "send NULL"
    transmitting(side) & !fct_due(side) & !packet_due(side)
    & wire[other(side)].count = 0
  ==>
  var c: Character;
  begin
    c.kind := Null;
    undefine c.source;
    undefine c.ident;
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
    if link[side].holding then
      take_held(side);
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

-- Pick the source at a packet boundary, and when both wait take the one that did
-- not start the last packet.
rule "A sends a packet character"
  packet_due(A) & !fct_due(A) & wire[B].count < WIRE_LENGTH
==>
var c: Character;
begin
  if !sending then
    if message_waits() & reply_waits() then
      if last_source = Message then
        sending_source := Reply;
      else
        sending_source := Message;
      end;
    elsif message_waits() then
      sending_source := Message;
    else
      sending_source := Reply;
    end;

    if sending_source = Message & reply_waits() then
      assert passed_reply = 0 "reply held off by two messages";
      passed_reply := passed_reply + 1;
    end;
    if sending_source = Reply then
      target := Sending;
      passed_reply := 0;
    end;

    last_source := sending_source;
    sending := true;
    c.kind := Data;
  else
    c.kind := Eop;
    sending := false;
  end;

  -- Read and lower the credit in one step, as the transmitter does on one tick.
  link[A].tx_credit := link[A].tx_credit - 1;
  c.source := sending_source;
  if sending_source = Message then
    c.ident := pointer;
  else
    c.ident := command;
  end;

  -- Move the link pointer on at the message's EOP, and free the target at the reply's
  if c.kind = Eop then
    if sending_source = Message then
      pointer := pointer + 1;
    else
      target := Reading;
      undefine command;
    end;
    undefine sending_source;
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

-- Run the RMAP target of end A

-- Read the queue only while no command executes and no reply waits or leaves.
rule "target reads the queue"
  target = Reading & queue_count > 0
==>
var c: Character;
begin
  c := queue[0];
  pop_queue();

  switch c.kind
  case Data:
    if command_open then
      assert command = c.ident "command of two packets";
    end;
    command_open := true;
    command := c.ident;
  case Eop:
    assert command_open "EOP without a command";
    assert command = c.ident "command of two packets";
    command_open := false;
    target := Executing;
  case Eep:
    assert command_open "EEP without a command";
    command_open := false;
    undefine command;
  else
    error "control character in the receive queue";
  end;
end;

-- Answer a command cut by EEP as well, as the target does after a good header.
rule "target answers a cut command"
  target = Reading & queue_count > 0 & queue[0].kind = Eep & command_open
==>
begin
  pop_queue();
  command_open := false;
  target := Executing;
end;

-- Drop a reply that is ready while the link is out of Run.
rule "command ends"
  target = Executing
==>
begin
  if link[A].state = Run then
    target := Waiting;
  else
    target := Reading;
    undefine command;
  end;
end;

-- Send the commands of end B

rule "B sends a command character"
  packet_due(B) & !fct_due(B) & wire[A].count < WIRE_LENGTH
==>
var c: Character;
begin
  link[B].tx_credit := link[B].tx_credit - 1;
  c.source := Command;
  c.ident := next_command;
  if command_sent = COMMAND_DATA then
    c.kind := Eop;
    next_command := next_command + 1;
    command_sent := 0;
  else
    c.kind := Data;
    command_sent := command_sent + 1;
  end;
  send(B, c);
end;

-- Check delivery, credit and the queue

invariant "every finished message was delivered"
  forall m: MessageId do
    m < finished -> delivered[m]
  end;

invariant "A sends no more than B granted"
  connected(A) & connected(B)
  -> link[A].tx_credit + in_flight(B, false) + FCT_CREDIT * in_flight(A, true) <= link[B].rx_credit;

invariant "B sends no more than A granted"
  connected(A) & connected(B)
  -> link[B].tx_credit + in_flight(A, false) + FCT_CREDIT * in_flight(B, true) <= link[A].rx_credit;

invariant "the queue has room for every character granted and an EEP"
  link[A].rx_credit > 0 & !FCT_ROOM_ONLY
  -> queue_count + (link[A].holding ? 1 : 0) + link[A].rx_credit + 1 <= QUEUE_SIZE;

invariant "a reply waits only in Run"
  target = Waiting | target = Sending -> link[A].state = Run;

-- From every state, B can still get every message, send every command and, when
-- no error has struck, get every reply, with the target idle.
liveness "both ends finish their packets"
  finished = MESSAGES & next_command = COMMANDS & queue_count = 0 & target = Reading
  & !command_open
  & (errors > 0
     | forall m: CommandId do
         replied[m]
       end);
