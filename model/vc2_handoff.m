-- VC2 mark handoff on a ring of 2, cycle by cycle, with one VC2 credit per link
-- and two entering inputs per output

const
  -- false leaves the credit freed by an acknowledgement open to a request
  -- from downstream, as before the reservation
  Reserve: true;
  -- true lets the input stage count a mark released by a fresh acknowledgement
  -- as room for an entering flit
  Hint: false;
  -- true ends the reservation on any entering send, also one in the cycle of
  -- the release or one that leaves another entering flit waiting
  SendClears: false;
  -- true delays every acknowledgement by one more cycle than the request
  SlowAck: false;
  -- false keeps every entering flit until it is sent
  Discard: true;

  Credits: 1;
  Entering: 2;
  -- releases of an output's mark while entering flits wait there, between two
  -- entering sends
  HandbackBound: 1;

type
  Port: 0..1;
  CreditCount: 0..Credits;
  SlotIdx: 0..Credits-1;
  Source: 0..Entering-1;

  -- output r sends to the ring input of router 1-r
  Output: record
    count: CreditCount;
    mark: boolean;
    asking: boolean;
    stale: boolean;
    serving: boolean;
    reserved: boolean;
    -- a VC2 flit waits to enter the ring here at each entering input, and
    -- its nomination
    enter: array [Source] of boolean;
    enter_nom: array [Source] of boolean;
    entered: boolean;
    releases: 0..HandbackBound+1;
    -- link register, acknowledgement register and request register, and the
    -- extra acknowledgement stage of the slow variant
    link: boolean;
    ack: boolean;
    ack_late: boolean;
    req: boolean;
  end;

  -- the VC2 slots of the ring input filled by output s, at router 1-s, in
  -- order of arrival. Only the head is nominated.
  Slot: record
    count: CreditCount;
    straight: array [SlotIdx] of boolean;
    nom: boolean;
    credit: boolean;
    bubble: boolean;
  end;

  -- the output stage's VC2 choice: lost to a spike, straight flit first or
  -- entering flit first
  Choice: enum { Lost, StraightFirst, EnterFirst };

var
  out: array [Port] of Output;
  slot: array [Port] of Slot;

function Other(r: Port): Port;
begin
  return 1 - r;
end;

function Waiting(r: Port): boolean;
begin
  return exists s: Source do out[r].enter[s] endexists;
end;

-- the acknowledgement as the requester sees it
function AckIn(r: Port): boolean;
begin
  if SlowAck then return out[Other(r)].ack_late; end;
  return out[Other(r)].ack;
end;

-- The entering input picked is the nominated one, or either if both are
function PickMatters(r: Port; e: Source): boolean;
begin
  if forall f: Source do out[r].enter_nom[f] endforall then return true; end;
  if exists f: Source do out[r].enter_nom[f] endexists then
    return out[r].enter_nom[e];
  end;
  return e = 0;
end;

-- Room by this cycle's registers

function EnterRoom(r: Port): boolean;
begin
  if Reserve & out[r].reserved then return true; end;
  return out[r].count > 0 & !((out[r].mark | out[r].serving) & out[r].count = 1);
end;

-- a straight flit may take the mark but not the reserved credit
function StraightRoom(r: Port): boolean;
begin
  if Reserve & out[r].reserved then return out[r].count > 1; end;
  return out[r].count > 0;
end;

function MarkLast(r: Port): boolean;
begin
  if Reserve & out[r].reserved then return out[r].mark & out[r].count = 2; end;
  return out[r].mark & out[r].count = 1;
end;

function Marks(): 0..4;
var n: 0..4;
begin
  n := 0;
  for r: Port do
    if out[r].mark then n := n + 1; end;
    if slot[r].credit then
      if slot[r].bubble then n := n + 1; end;
    end;
  end;
  return n;
end;

startstate "ports enabled"
  for r: Port do
    out[r].count := Credits;
    out[r].mark := (r = 1);
    out[r].asking := false;
    out[r].stale := false;
    out[r].serving := false;
    out[r].reserved := false;
    for s: Source do
      out[r].enter[s] := false;
      out[r].enter_nom[s] := false;
    end;
    out[r].entered := false;
    out[r].releases := 0;
    out[r].link := false;
    out[r].ack := false;
    out[r].ack_late := false;
    out[r].req := false;
    slot[r].count := 0;
    undefine slot[r].straight;
    slot[r].nom := false;
    slot[r].credit := false;
    undefine slot[r].bubble;
  end;
end;

-- One clock cycle of both routers. The spikes competing for each output, the
-- entering input it picks and the route of each arriving flit are free. The
-- guard keeps one copy of the rules that differ only in a choice that does
-- not matter in this state.
ruleset choice0: Choice; choice1: Choice; pick0: Source; pick1: Source;
        straight0: boolean; straight1: boolean do
  rule "cycle"
    PickMatters(0, pick0) & PickMatters(1, pick1)
    & (out[0].link | !straight0) & (out[1].link | !straight1)
  ==>
  var
    choice: array [Port] of Choice;
    pick: array [Port] of Source;
    nominated: array [Port] of boolean;
    others_wait: array [Port] of boolean;
    goes_straight: array [Port] of boolean;
    enter_room: array [Port] of boolean;
    straight_room: array [Port] of boolean;
    mark_last: array [Port] of boolean;
    send_straight: array [Port] of boolean;
    send_enter: array [Port] of boolean;
    leave: array [Port] of boolean;
    take: array [Port] of boolean;
    give: array [Port] of boolean;
    serve: array [Port] of boolean;
    ask: array [Port] of boolean;
    release: array [Port] of boolean;
    hold: array [Port] of boolean;
    serving: array [Port] of boolean;
    due: array [Port] of boolean;
    room_hint: array [Port] of boolean;
    after: 0..Credits+1;
    next_out: array [Port] of Output;
    next_slot: array [Port] of Slot;
    s: Port;
    n: Port;
    sent: boolean;
  begin
    choice[0] := choice0;
    choice[1] := choice1;
    pick[0] := pick0;
    pick[1] := pick1;
    goes_straight[0] := straight0;
    goes_straight[1] := straight1;

    -- Room from the registers
    for r: Port do
      enter_room[r] := EnterRoom(r);
      straight_room[r] := StraightRoom(r);
      mark_last[r] := MarkLast(r);
    end;

    -- Output stages, on last cycle's nominations and this cycle's room. The
    -- flit straight on at output r waits in the slot filled by the other output.
    -- The entering input granted is the one picked, if it is nominated.
    for r: Port do
      s := Other(r);
      nominated[r] := out[r].enter_nom[pick[r]];
      send_straight[r] := false;
      send_enter[r] := false;
      leave[r] := false;
      if slot[s].count > 0 & slot[s].nom then
        if slot[s].straight[0] then
          if straight_room[r] & (choice[r] = StraightFirst
              | (choice[r] = EnterFirst & !(nominated[r] & enter_room[r]))) then
            send_straight[r] := true;
          end;
        else
          leave[r] := true;
        end;
      end;
      if nominated[r] & enter_room[r] & !send_straight[r] & choice[r] != Lost then
        send_enter[r] := true;
      end;
      others_wait[r] := exists e: Source do
        out[r].enter[e] & !(send_enter[r] & e = pick[r])
      endexists;
    end;

    -- Output ports
    for r: Port do
      n := Other(r);
      next_out[r] := out[r];

      assert !(slot[r].credit & out[r].count = Credits) "credit above the initial count";
      after := out[r].count;
      if slot[r].credit then after := after + 1; end;
      if send_straight[r] | send_enter[r] then
        assert out[r].count > 0 "send without a credit";
        after := after - 1;
      end;

      take[r] := send_straight[r] & mark_last[r];
      give[r] := slot[r].credit & slot[r].bubble;
      assert !(out[r].serving & out[n].req) "second request in flight";
      serving[r] := out[r].serving | out[n].req;
      assert !AckIn(r) | out[r].asking "acknowledgement without request";
      ask[r] := Waiting(r) & out[r].mark & out[r].count = 1 & !out[r].asking
                & !serving[r] & !take[r];
      due[r] := AckIn(r) & out[r].asking & !out[r].stale;

      if Reserve then
        release[r] := due[r] & !take[r] & !give[r];
        if SendClears then
          hold[r] := Waiting(r) & !send_enter[r] & (out[r].reserved | release[r]);
        else
          hold[r] := others_wait[r] & (release[r] | (out[r].reserved & !send_enter[r]));
        end;
        if hold[r] then
          serve[r] := serving[r] & after > 1;
        else
          serve[r] := serving[r] & after > 0;
        end;
      else
        serve[r] := serving[r] & after > 0;
        release[r] := due[r] & !take[r] & !give[r] & !serve[r];
        hold[r] := false;
      end;

      next_out[r].count := after;
      next_out[r].mark := give[r] | serve[r] | (out[r].mark & !take[r] & !release[r]);
      next_out[r].serving := serving[r] & !serve[r];
      next_out[r].asking := ask[r] | (out[r].asking & !AckIn(r));
      if ask[r] then
        next_out[r].stale := give[r];
      elsif out[r].asking then
        next_out[r].stale := out[r].stale | take[r] | give[r] | serve[r];
      end;
      next_out[r].reserved := hold[r];
      next_out[r].req := ask[r];
      next_out[r].ack := serve[r];
      next_out[r].ack_late := SlowAck & out[r].ack;
      next_out[r].link := send_straight[r] | send_enter[r];

      -- Releases while flits wait, counted from the last entering send. A
      -- release in the cycle of a send counts for the flits still waiting.
      if !others_wait[r] then
        next_out[r].releases := 0;
      elsif send_enter[r] then
        next_out[r].releases := release[r] ? 1 : 0;
      elsif release[r] & out[r].releases <= HandbackBound then
        next_out[r].releases := out[r].releases + 1;
      end;

      -- Input stages, a cycle ahead of the grant. The entering flit granted now
      -- leaves, and its nomination made in this cycle is ignored.
      room_hint[r] := enter_room[r] | (Hint & due[r] & !out[r].serving);
      for e: Source do
        sent := send_enter[r] & e = pick[r];
        next_out[r].enter[e] := out[r].enter[e] & !sent;
        next_out[r].enter_nom[e] := out[r].enter[e] & !sent & room_hint[r];
      end;
      next_out[r].entered := send_enter[r];
    end;

    -- Ring input slots. Slot s is filled from output s and sent on by output n.
    for s: Port do
      n := Other(s);
      next_slot[s] := slot[s];
      if send_straight[n] | leave[n] then
        for i: SlotIdx do
          if i + 1 < slot[s].count then
            next_slot[s].straight[i] := slot[s].straight[i + 1];
          end;
        end;
        next_slot[s].count := slot[s].count - 1;
        undefine next_slot[s].straight[slot[s].count - 1];
        next_slot[s].nom := false;
        next_slot[s].credit := true;
        next_slot[s].bubble := take[n];
      else
        next_slot[s].credit := false;
        undefine next_slot[s].bubble;
        if slot[s].count > 0 then
          next_slot[s].nom := !slot[s].straight[0] | straight_room[n];
        end;
      end;

      -- A flit that arrives behind the head is nominated once it is the head
      if out[s].link then
        assert next_slot[s].count < Credits "flit without a free slot";
        next_slot[s].straight[next_slot[s].count] := goes_straight[s];
        if next_slot[s].count = 0 then next_slot[s].nom := false; end;
        next_slot[s].count := next_slot[s].count + 1;
      end;
    end;

    out := next_out;
    slot := next_slot;
  end;
end;

-- A new flit starts to wait to enter, and is nominated from the next cycle
ruleset r: Port; e: Source do
  rule "entering flit arrives"
    !out[r].enter[e]
  ==>
    out[r].enter[e] := true;
  end;
end;

-- The input of an entering flit is disabled, and the flit is discarded
ruleset r: Port; e: Source do
  rule "entering flit discarded"
    Discard & out[r].enter[e]
  ==>
    out[r].enter[e] := false;
    out[r].enter_nom[e] := false;
    if !Waiting(r) then out[r].releases := 0; end;
  end;
end;

-- Claims

invariant "ring keeps a mark"
  Marks() > 0;

-- With more credits a ring can hold up to three marks for a while. A bubble
-- that reaches an output holding a mark merges with it.
invariant "second mark only during a handoff"
  Credits > 1 | Marks() = 1 | (Marks() = 2 & (out[0].asking | out[1].asking));

invariant "mark on a credit"
  forall r: Port do !out[r].mark | out[r].count > 0 endforall;

invariant "credits conserved"
  forall r: Port do
    out[r].count + (out[r].link ? 1 : 0) + slot[r].count + (slot[r].credit ? 1 : 0)
      = Credits
  endforall;

invariant "reserved credit besides the mark"
  forall r: Port do
    !out[r].reserved | out[r].count > (out[r].mark ? 1 : 0)
  endforall;

invariant "handback bound"
  forall r: Port do out[r].releases <= HandbackBound endforall;

liveness "flit enters at output 0"
  out[0].entered;

liveness "flit enters at output 1"
  out[1].entered;

liveness "ring input slots drain"
  slot[0].count = 0 & slot[1].count = 0;
