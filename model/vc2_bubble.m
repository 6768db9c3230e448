-- VC2 on one ring at message level, one event per rule: a flit entering, moving
-- on a link, continuing or leaving the ring, a credit or bubble returning, and
-- the mark handoff (request upstream, acknowledgement downstream). Tile k sends
-- on link k to tile k+1, and link k returns credits and requests from k+1 to k.
-- Each link direction is a FIFO of any delay. A drain phase stops new traffic,
-- and every drain must be able to finish, so an entering flit that can never
-- enter fails the liveness property.
-- Cut down to run in minutes: rings of 2 and 3, one credit per link (two on the
-- ring of 2 as a variant) and as many slots as credits, at most one flit waiting
-- to enter per tile, and a flit in the ring chooses freely whether it continues
-- or leaves. A cycle of the RTL where several of these events coincide is
-- checked as one of their orders.

const
  -- configurations to check
  RunRing2: true;
  RunRing3: true;

  -- false is the rule without handoff: an entering flit waits for a non-mark credit
  Handoff: true;
  -- false lets an acknowledgement release the mark even when the mark changed
  -- while the request was out
  StaleCheck: true;
  -- false makes an output that asks itself wait before it serves a request
  ServeAsking: true;

  MaxTiles: 3;
  Credits: 1;
  -- credits and one request or acknowledgement
  QueueLength: 2;
  MaxMarks: 6;

type
  Config: enum { Booting, Ring2, Ring3 };
  TileId: 0..MaxTiles-1;
  CreditCount: 0..Credits;
  QueueIdx: 0..QueueLength-1;
  QueueCount: 0..QueueLength;

  -- downstream: a flit or an acknowledgement; upstream: a credit or a request
  DownKind: enum { Flit, Ack };
  UpKind: enum { Credit, Request };

  UpMsg: record
    kind: UpKind;
    bubble: boolean;
  end;

  DownQueue: record
    count: QueueCount;
    entry: array [QueueIdx] of DownKind;
  end;

  UpQueue: record
    count: QueueCount;
    entry: array [QueueIdx] of UpMsg;
  end;

  -- output of tile k toward k+1, and the flits held in its input from k-1
  Tile: record
    count: CreditCount;
    mark: boolean;
    asking: boolean;
    stale: boolean;
    serving: boolean;
    entering: boolean;
    held: CreditCount;
  end;

var
  config: Config;
  size: 0..MaxTiles;
  tile: array [TileId] of Tile;
  down: array [TileId] of DownQueue;
  up: array [TileId] of UpQueue;
  draining: boolean;

-- Ring geometry

function Next(k: TileId): TileId;
begin
  return (k + 1) % size;
end;

function Prev(k: TileId): TileId;
begin
  return (k + size - 1) % size;
end;

function Present(k: TileId): boolean;
begin
  return k < size;
end;

-- Queues

procedure DownPush(k: TileId; kind: DownKind);
begin
  assert down[k].count < QueueLength "downstream queue overflow";
  down[k].entry[down[k].count] := kind;
  down[k].count := down[k].count + 1;
end;

procedure DownPop(k: TileId);
begin
  for i: QueueIdx do
    if i + 1 < down[k].count then down[k].entry[i] := down[k].entry[i + 1]; end;
  end;
  down[k].count := down[k].count - 1;
  undefine down[k].entry[down[k].count];
end;

procedure UpPush(k: TileId; kind: UpKind; bubble: boolean);
begin
  assert up[k].count < QueueLength "upstream queue overflow";
  up[k].entry[up[k].count].kind := kind;
  up[k].entry[up[k].count].bubble := bubble;
  up[k].count := up[k].count + 1;
end;

procedure UpPop(k: TileId);
begin
  for i: QueueIdx do
    if i + 1 < up[k].count then up[k].entry[i] := up[k].entry[i + 1]; end;
  end;
  up[k].count := up[k].count - 1;
  undefine up[k].entry[up[k].count];
end;

-- Credit state of an output

-- a flit entering the ring needs a credit besides the mark and besides the one
-- promised to a request being served
function EnterRoom(k: TileId): boolean;
begin
  if tile[k].mark | (Handoff & tile[k].serving) then return tile[k].count > 1; end;
  return tile[k].count > 0;
end;

-- the slot that a flit leaves at tile k returns its credit to tile k-1
procedure FreeSlot(k: TileId; bubble: boolean);
begin
  tile[k].held := tile[k].held - 1;
  UpPush(Prev(k), Credit, bubble);
end;

procedure SendFlit(k: TileId);
begin
  tile[k].count := tile[k].count - 1;
  DownPush(k, Flit);
end;

-- Marks held and carried by bubbles
function Marks(): 0..MaxMarks;
var n: 0..MaxMarks;
begin
  n := 0;
  for k: TileId do
    if Present(k) then
      if tile[k].mark then n := n + 1; end;
      for i: QueueIdx do
        if i < up[k].count then
          if up[k].entry[i].kind = Credit & up[k].entry[i].bubble then n := n + 1; end;
        end;
      end;
    end;
  end;
  return n;
end;

function Idle(): boolean;
begin
  for k: TileId do
    if Present(k) then
      if tile[k].entering | tile[k].held > 0 then return false; end;
      for i: QueueIdx do
        if i < down[k].count then
          if down[k].entry[i] = Flit then return false; end;
        end;
      end;
    end;
  end;
  return true;
end;

-- Port enable of the whole ring: full credits and the mark on the dateline
-- output. Disabled ports drop whatever is on their links.
procedure Enable();
begin
  for k: TileId do
    if Present(k) then
      tile[k].count := Credits;
      tile[k].mark := (k = size - 1);
      tile[k].asking := false;
      tile[k].stale := false;
      tile[k].serving := false;
      tile[k].entering := false;
      tile[k].held := 0;
      down[k].count := 0;
      up[k].count := 0;
    else
      undefine tile[k];
      down[k].count := 0;
      up[k].count := 0;
    end;
    undefine down[k].entry;
    undefine up[k].entry;
  end;
  draining := false;
end;

startstate "power up"
  config := Booting;
  size := 0;
  draining := false;
  undefine tile;
  undefine down;
  undefine up;
end;

ruleset cfg: Config do
  rule "configure"
    config = Booting & ((cfg = Ring2 & RunRing2) | (cfg = Ring3 & RunRing3))
  ==>
    config := cfg;
    if cfg = Ring2 then size := 2; else size := 3; end;
    Enable();
  end;
end;

-- Traffic

ruleset k: TileId do
  rule "flit waits to enter"
    config != Booting & Present(k) & !draining & !tile[k].entering
  ==>
    tile[k].entering := true;
  end;

  rule "flit enters"
    config != Booting & Present(k) & tile[k].entering & EnterRoom(k)
  ==>
    tile[k].entering := false;
    SendFlit(k);
  end;

  rule "flit arrives"
    config != Booting & Present(k) & down[k].count > 0 & down[k].entry[0] = Flit
  ==>
    assert tile[Next(k)].held < Credits "flit without a free slot";
    tile[Next(k)].held := tile[Next(k)].held + 1;
    DownPop(k);
  end;

  -- to the local output or turning into the other ring
  rule "flit leaves the ring"
    config != Booting & Present(k) & tile[k].held > 0
  ==>
    FreeSlot(k, false);
  end;

  -- a flit going straight on may take the mark, which then moves upstream with
  -- the credit of the slot the flit leaves
  rule "flit continues"
    config != Booting & Present(k) & tile[k].held > 0 & tile[k].count > 0
  ==>
  var take: boolean;
  begin
    take := tile[k].mark & tile[k].count = 1;
    if take then
      if tile[k].asking then tile[k].stale := true; end;
      tile[k].mark := false;
    end;
    SendFlit(k);
    FreeSlot(k, take);
  end;

  rule "credit arrives"
    config != Booting & Present(k) & up[k].count > 0 & up[k].entry[0].kind = Credit
  ==>
    assert tile[k].count < Credits "credit overflow";
    tile[k].count := tile[k].count + 1;
    if up[k].entry[0].bubble then
      if tile[k].asking then tile[k].stale := true; end;
      tile[k].mark := true;
    end;
    UpPop(k);
  end;
end;

-- Mark handoff

ruleset k: TileId do
  -- the mark is the only credit and a flit waits to enter
  rule "request"
    config != Booting & Present(k) & Handoff & tile[k].entering & tile[k].mark
    & tile[k].count = 1 & !tile[k].asking
  ==>
    tile[k].asking := true;
    tile[k].stale := false;
    UpPush(Prev(k), Request, false);
  end;

  rule "request arrives"
    config != Booting & Present(k) & up[k].count > 0 & up[k].entry[0].kind = Request
  ==>
    assert !tile[k].serving "second request in flight";
    tile[k].serving := true;
    UpPop(k);
  end;

  -- an output that holds the mark keeps it, otherwise it marks a free credit.
  -- Either way its own request, if any, no longer releases the mark.
  rule "serve"
    config != Booting & Present(k) & tile[k].serving & (tile[k].mark | tile[k].count > 0)
    & (ServeAsking | !tile[k].asking)
  ==>
    if tile[k].asking then tile[k].stale := true; end;
    tile[k].mark := true;
    tile[k].serving := false;
    DownPush(k, Ack);
  end;

  -- the acknowledgement releases the old mark, unless the mark of this output
  -- was taken, created or joined by a bubble while the request was out
  rule "acknowledgement arrives"
    config != Booting & Present(k) & down[k].count > 0 & down[k].entry[0] = Ack
  ==>
  var n: TileId;
  begin
    n := Next(k);
    assert tile[n].asking "acknowledgement without request";
    if !(StaleCheck & tile[n].stale) then tile[n].mark := false; end;
    tile[n].asking := false;
    tile[n].stale := false;
    DownPop(k);
  end;
end;

-- Drain and re-enable

rule "drain"
  config != Booting & !draining
==>
  draining := true;
end;

rule "drained"
  config != Booting & draining & Idle()
==>
  draining := false;
end;

-- Disable and enable of the ring with VC2 empty, as in the rejoin procedure.
-- Handoff messages may still be on the links and are dropped.
rule "disable and enable"
  config != Booting & Idle()
==>
  Enable();
end;

-- Claims

invariant "ring keeps a mark"
  config = Booting | Marks() > 0;

invariant "mark on a free credit"
  config = Booting | forall k: TileId do !Present(k) | !tile[k].mark | tile[k].count > 0 endforall;

invariant "request only while asking"
  config = Booting | forall k: TileId do
    !Present(k) | tile[k].asking | (!tile[Prev(k)].serving &
      !exists i: QueueIdx do i < up[Prev(k)].count & up[Prev(k)].entry[i].kind = Request endexists &
      !exists i: QueueIdx do i < down[Prev(k)].count & down[Prev(k)].entry[i] = Ack endexists)
  endforall;

liveness "drain finishes"
  !draining;
