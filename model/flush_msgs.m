-- Timestep flush over a few routers at message level, one event per rule: a
-- spike branch or a token crossing a link, a release, a core injecting or taking
-- a flit. Links and the route stage take no time here. Step numbers drop by two
-- whenever every value is at least two, so runs never end and a stop is a deadlock.
-- Cut down to run in minutes: torus inputs hold one spike (local injection two),
-- the ejection queue holds two, at most three spikes are in flight, the 2x2
-- configurations carry a single tree, and the full 2x2 torus is left out.

const
  -- configurations to check
  RunRing2: true;
  RunRing3: true;
  RunMesh: true;
  RunBent: false;

  -- false lets an output send its next token before its router retires
  EmitRouterParity: true;

  -- sizes
  NumTiles: 4;
  NumTrees: 6;
  SlotsTorus: 1;
  SlotsLocal: 2;
  EjDepth: 2;
  SpikesPerStep: 1;
  MaxSpikes: 3;
  MaxStep: 7;
  MaxItems: 63;

  -- ports and channels as in the RTL package
  East: 0;
  West: 1;
  North: 2;
  South: 3;
  Local: 4;
  LocalChan: 8;

type
  Config: enum { Booting, Ring2, Ring3, Mesh, Bent };
  TileId: 0..NumTiles-1;
  Port: 0..4;
  TorusPort: 0..3;
  Vc: 0..1;
  Chan: 0..8;
  TorusChan: 0..7;
  Parity: 0..1;
  Step: 0..MaxStep;
  TreeId: 0..NumTrees-1;
  SlotCount: 0..SlotsLocal;
  SlotIdx: 0..SlotsLocal-1;
  EjCount: 0..EjDepth;
  EjIdx: 0..EjDepth-1;

  -- fixed after configuration, kept in the state to keep guards cheap
  Topology: record
    present: array [TileId] of boolean;
    live: array [TileId] of array [Chan] of boolean;
    nbr: array [TileId] of array [TorusPort] of TileId;
    vc_out: array [TileId] of array [Chan] of array [TorusPort] of Vc;
    needs: array [TileId] of array [Chan] of array [Chan] of boolean;
    tree_src: array [TreeId] of TileId;
    tree_used: array [TreeId] of boolean;
    branch: array [TreeId] of array [TileId] of array [Port] of boolean;
  end;

  Spike: record
    step: Step;
    tree: TreeId;
    pend: array [Port] of boolean;
  end;

  Pool: record
    count: SlotCount;
    entry: array [SlotIdx] of Spike;
  end;

  EjEntry: record
    marker: boolean;
    step: Step;
  end;

  -- next is the step of the next token per output channel, LocalChan is the release
  Router: record
    ret: Step;
    flag: array [Chan] of array [Parity] of boolean;
    next: array [Chan] of Step;
    pool: array [Chan] of Pool;
    tok_next: array [Chan] of Step;
    ej_count: EjCount;
    ej: array [EjIdx] of EjEntry;
  end;

  Core: record
    step: Step;
    holding: boolean;
    spikes_left: 0..SpikesPerStep;
  end;

var
  config: Config;
  topo: Topology;
  router: array [TileId] of Router;
  core: array [TileId] of Core;
  census: array [Step] of 0..MaxItems;
  spikes: 0..MaxItems;
  owed: array [TileId] of array [Step] of 0..MaxItems;

-- Geometry

function Width(): 1..3;
begin
  switch config
  case Ring3: return 3;
  case Booting: return 1;
  else return 2;
  end;
end;

function Height(): 1..2;
begin
  if config = Mesh | config = Bent then return 2; end;
  return 1;
end;

function PosX(t: TileId): 0..2;
begin
  return t % Width();
end;

function PosY(t: TileId): 0..1;
begin
  return t / Width();
end;

function Present(t: TileId): boolean;
begin
  switch config
  case Ring2: return t < 2;
  case Ring3, Bent: return t < 3;
  case Mesh: return true;
  else return false;
  end;
end;

-- Mesh and Bent leave the wraparound ports off, Bent also drops tile 3
function PortEn(t: TileId; p: Port): boolean;
begin
  if !Present(t) then return false; end;
  if p = Local then return true; end;
  switch config
  case Ring2, Ring3: return p = East | p = West;
  case Mesh:
    if PosX(t) = 0 & p = East then return true; end;
    if PosX(t) = 1 & p = West then return true; end;
    if PosY(t) = 0 & p = North then return true; end;
    return PosY(t) = 1 & p = South;
  case Bent:
    if t = 0 then return p = East | p = North; end;
    if t = 1 then return p = West; end;
    return p = South;
  else return false;
  end;
end;

function Neighbour(t: TileId; p: TorusPort): TileId;
var x: 0..2; y: 0..1;
begin
  x := PosX(t);
  y := PosY(t);
  switch p
  case East: x := (x + 1) % Width();
  case West: x := (x + Width() - 1) % Width();
  case North: y := (y + 1) % Height();
  case South: y := (y + Height() - 1) % Height();
  end;
  return y * Width() + x;
end;

function Opposite(p: TorusPort): TorusPort;
begin
  switch p
  case East: return West;
  case West: return East;
  case North: return South;
  else return North;
  end;
end;

-- the wraparound link of a port, in both directions
function Dateline(t: TileId; p: TorusPort): boolean;
begin
  switch p
  case East: return PosX(t) = Width() - 1;
  case West: return PosX(t) = 0;
  case North: return PosY(t) = Height() - 1;
  else return PosY(t) = 0;
  end;
end;

function IsX(p: Port): boolean;
begin
  return p = East | p = West;
end;

function IsY(p: Port): boolean;
begin
  return p = North | p = South;
end;

-- Channels

function ChanPort(c: Chan): Port;
begin
  if c = LocalChan then return Local; end;
  return c / 2;
end;

function ChanVc(c: Chan): Vc;
begin
  if c = LocalChan then return 0; end;
  return c % 2;
end;

function MakeChan(p: TorusPort; v: Vc): TorusChan;
begin
  return p * 2 + v;
end;

-- live input channel, or live output channel for c < LocalChan
function LiveChan(t: TileId; c: Chan): boolean;
begin
  if !Present(t) then return false; end;
  if c = LocalChan then return true; end;
  if !PortEn(t, ChanPort(c)) then return false; end;
  return !(ChanVc(c) = 0 & Dateline(t, ChanPort(c)));
end;

-- Branch rules

function BranchLegal(in_port: Port; in_vc: Vc; out_port: Port; out_dl: boolean): boolean;
begin
  if out_port = Local then return true; end;
  if in_port = Local then return true; end;
  if out_port = in_port then return false; end;
  if IsY(in_port) & IsX(out_port) then return false; end;
  if out_port != Opposite(in_port) then return true; end;
  return !(out_dl & in_vc = 1);
end;

function BranchVc(in_port: Port; in_vc: Vc; out_port: TorusPort; out_dl: boolean): Vc;
begin
  if out_dl then return 1; end;
  if in_port != Local & out_port = Opposite(in_port) then return in_vc; end;
  return 0;
end;

-- input channel c can carry a spike onto output channel o
function Feeds(t: TileId; c: Chan; o: TorusChan): boolean;
var op: TorusPort; dl: boolean;
begin
  if !LiveChan(t, c) then return false; end;
  op := ChanPort(o);
  dl := Dateline(t, op);
  return BranchLegal(ChanPort(c), ChanVc(c), op, dl)
       & BranchVc(ChanPort(c), ChanVc(c), op, dl) = ChanVc(o);
end;

-- Multicast trees

procedure AddTree(k: TreeId; src: TileId);
begin
  topo.tree_used[k] := true;
  topo.tree_src[k] := src;
end;

procedure AddBranch(k: TreeId; t: TileId; p: Port);
begin
  topo.branch[k][t][p] := true;
end;

-- Ring2: tree s sends local and east, tree 2+s goes west over a dateline.
-- Ring3: tree s goes east to both others, tree 3+s sends local and one hop west.
-- Mesh and Bent: the only tree runs from tile 1 west to tile 0 and turns north.
procedure BuildTrees();
var hop: TileId;
begin
  for k: TreeId do
    topo.tree_used[k] := false;
    topo.tree_src[k] := 0;
    for t: TileId do
      for p: Port do
        topo.branch[k][t][p] := false;
      end;
    end;
  end;

  switch config
  case Ring2:
    for s: 0..1 do
      AddTree(s, s);
      AddBranch(s, s, Local);
      AddBranch(s, s, East);
      AddBranch(s, 1 - s, Local);
      AddTree(2 + s, s);
      AddBranch(2 + s, s, West);
      AddBranch(2 + s, 1 - s, Local);
    end;
  case Ring3:
    for s: 0..2 do
      hop := Neighbour(s, East);
      AddTree(s, s);
      AddBranch(s, s, East);
      AddBranch(s, hop, Local);
      AddBranch(s, hop, East);
      AddBranch(s, Neighbour(hop, East), Local);
      AddTree(3 + s, s);
      AddBranch(3 + s, s, Local);
      AddBranch(3 + s, s, West);
      AddBranch(3 + s, Neighbour(s, West), Local);
    end;
  case Mesh, Bent:
    AddTree(0, 1);
    AddBranch(0, 1, West);
    AddBranch(0, 0, Local);
    AddBranch(0, 0, North);
    AddBranch(0, 2, Local);
  end;
end;

-- Reset

procedure Configure(cfg: Config);
begin
  config := cfg;
  for s: Step do census[s] := 0; end;
  spikes := 0;
  for t: TileId do
    for s: Step do owed[t][s] := 0; end;
  end;
  undefine topo;
  undefine router;
  undefine core;

  for t: TileId do
    topo.present[t] := Present(t);
    for p: TorusPort do
      if Present(t) then topo.nbr[t][p] := Neighbour(t, p); else topo.nbr[t][p] := t; end;
    end;
    for c: Chan do
      topo.live[t][c] := LiveChan(t, c);
      for p: TorusPort do
        topo.vc_out[t][c][p] := BranchVc(ChanPort(c), ChanVc(c), p, Dateline(t, p));
      end;
    end;

    -- flags each output channel and the release wait for
    for o: Chan do
      for c: Chan do
        if !LiveChan(t, o) | !LiveChan(t, c) then
          topo.needs[t][o][c] := false;
        elsif c = LocalChan | o = LocalChan then
          topo.needs[t][o][c] := true;
        else
          topo.needs[t][o][c] := Feeds(t, c, o);
        end;
      end;
    end;
  end;
  BuildTrees();

  for t: TileId do
    router[t].ej_count := 0;
    for c: Chan do
      router[t].pool[c].count := 0;
      router[t].flag[c][0] := false;
      router[t].flag[c][1] := false;
    end;
    if Present(t) then
      router[t].ret := 0;
      for c: Chan do
        if LiveChan(t, c) then
          router[t].next[c] := 0;
          router[t].tok_next[c] := 0;
        end;
      end;
      core[t].step := 0;
      core[t].holding := false;
      core[t].spikes_left := SpikesPerStep;
    end;
  end;
end;

-- Flush conditions

function Par(s: Step): Parity;
begin
  return s % 2;
end;

-- a routed spike of parity q waits with a branch onto output channel o
function PendingTo(t: TileId; o: TorusChan; q: Parity): boolean;
var op: TorusPort;
begin
  op := ChanPort(o);
  for c: Chan do
    for i: SlotIdx do
      if i < router[t].pool[c].count then
        if router[t].pool[c].entry[i].pend[op]
           & topo.vc_out[t][c][op] = ChanVc(o)
           & Par(router[t].pool[c].entry[i].step) = q then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function PendingLocal(t: TileId; q: Parity): boolean;
begin
  for c: Chan do
    for i: SlotIdx do
      if i < router[t].pool[c].count then
        if router[t].pool[c].entry[i].pend[Local]
           & Par(router[t].pool[c].entry[i].step) = q then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- the flags that output o, or the release, waits for are set for parity q
function FlagsReady(t: TileId; o: Chan; q: Parity): boolean;
begin
  for c: Chan do
    if topo.needs[t][o][c] & !router[t].flag[c][q] then return false; end;
  end;
  return true;
end;

-- every flag used for token s came from token s itself
function FlagsFresh(t: TileId; o: Chan; s: Step): boolean;
begin
  for c: Chan do
    if topo.needs[t][o][c] & router[t].tok_next[c] <= s then return false; end;
  end;
  return true;
end;

-- Settling after every event

procedure Retire(t: TileId);
begin
  for o: Chan do
    if topo.live[t][o] & router[t].next[o] <= router[t].ret then return; end;
  end;
  for c: Chan do
    if router[t].flag[c][Par(router[t].ret)] then
      router[t].flag[c][Par(router[t].ret)] := false;
      census[router[t].ret] := census[router[t].ret] - 1;
    end;
  end;
  router[t].ret := router[t].ret + 1;
end;

function MinStep(): Step;
var m: Step;
begin
  m := MaxStep;
  for t: TileId do
    if topo.present[t] then
      if core[t].step < m then m := core[t].step; end;
      if router[t].ret < m then m := router[t].ret; end;
    end;
  end;
  for s: Step do
    if census[s] > 0 & s < m then m := s; end;
  end;
  return m;
end;

-- shift every step number down by two, parities stay
procedure Renumber();
begin
  for s: Step do
    if s + 2 <= MaxStep then census[s] := census[s + 2]; else census[s] := 0; end;
    for t: TileId do
      if s + 2 <= MaxStep then owed[t][s] := owed[t][s + 2]; else owed[t][s] := 0; end;
    end;
  end;
  for t: TileId do
    if topo.present[t] then
      core[t].step := core[t].step - 2;
      router[t].ret := router[t].ret - 2;
      for c: Chan do
        if topo.live[t][c] then
          router[t].next[c] := router[t].next[c] - 2;
          router[t].tok_next[c] := router[t].tok_next[c] - 2;
        end;
        for i: SlotIdx do
          if i < router[t].pool[c].count then
            router[t].pool[c].entry[i].step := router[t].pool[c].entry[i].step - 2;
          end;
        end;
      end;
      for i: EjIdx do
        if i < router[t].ej_count then
          router[t].ej[i].step := router[t].ej[i].step - 2;
        end;
      end;
    end;
  end;
end;

function CoresPastTwo(): boolean;
begin
  for t: TileId do
    if topo.present[t] & (core[t].step < 2 | router[t].ret < 2) then return false; end;
  end;
  return true;
end;

procedure Settle(t: TileId);
begin
  Retire(t);
  if CoresPastTwo() then
    if MinStep() >= 2 then Renumber(); end;
  end;
end;

-- Slot pools and the ejection queue

procedure PoolRemove(t: TileId; c: Chan; i: SlotIdx);
begin
  spikes := spikes - 1;
  census[router[t].pool[c].entry[i].step] := census[router[t].pool[c].entry[i].step] - 1;
  for j: SlotIdx do
    if j >= i & j + 1 < router[t].pool[c].count then
      router[t].pool[c].entry[j] := router[t].pool[c].entry[j + 1];
    end;
  end;
  router[t].pool[c].count := router[t].pool[c].count - 1;
  undefine router[t].pool[c].entry[router[t].pool[c].count];
end;

-- slot write and route stage of a spike arriving on input channel c
procedure Arrive(t: TileId; c: Chan; s: Step; k: TreeId);
var n: SlotCount; any: boolean;
begin
  assert s >= router[t].tok_next[c] "spike behind the token of its step";
  assert s >= router[t].ret & s <= router[t].ret + 1 "spike parity names the wrong step";
  n := router[t].pool[c].count;
  router[t].pool[c].entry[n].step := s;
  router[t].pool[c].entry[n].tree := k;
  any := false;
  for p: Port do
    router[t].pool[c].entry[n].pend[p] := topo.branch[k][t][p];
    if topo.branch[k][t][p] then
      any := true;
      if p != Local then
        assert PortEn(t, p) "tree uses a disabled port";
        assert BranchLegal(ChanPort(c), ChanVc(c), p, Dateline(t, p)) "tree takes an illegal turn";
      end;
    end;
  end;
  assert any "tree has no branch here";
  router[t].pool[c].count := n + 1;
  census[s] := census[s] + 1;
  spikes := spikes + 1;
end;

-- token absorbed at the route stage of input channel c
procedure Absorb(t: TileId; c: Chan; s: Step);
begin
  assert s = router[t].tok_next[c] "token out of order";
  if router[t].flag[c][Par(s)] then
    error "token repeat";
  end;
  assert s >= router[t].ret & s <= router[t].ret + 1 "token parity names the wrong step";
  router[t].flag[c][Par(s)] := true;
  router[t].tok_next[c] := s + 1;
  census[s] := census[s] + 1;
end;

procedure EjPush(t: TileId; marker: boolean; s: Step);
var n: EjCount;
begin
  n := router[t].ej_count;
  router[t].ej[n].marker := marker;
  router[t].ej[n].step := s;
  router[t].ej_count := n + 1;
  census[s] := census[s] + 1;
  if !marker then spikes := spikes + 1; end;
end;

procedure EjPop(t: TileId);
begin
  census[router[t].ej[0].step] := census[router[t].ej[0].step] - 1;
  if !router[t].ej[0].marker then spikes := spikes - 1; end;
  for j: EjIdx do
    if j + 1 < router[t].ej_count then
      router[t].ej[j] := router[t].ej[j + 1];
    end;
  end;
  router[t].ej_count := router[t].ej_count - 1;
  undefine router[t].ej[router[t].ej_count];
end;

-- a marker at the head strobes the core and leaves at once
procedure EjStrobe(t: TileId);
begin
  if router[t].ej_count > 0 & router[t].ej[0].marker then
    assert core[t].holding & router[t].ej[0].step = core[t].step "strobe for another step";
    assert owed[t][core[t].step] = 0 "release before every spike of its step arrived";
    EjPop(t);
    core[t].step := core[t].step + 1;
    core[t].holding := false;
    core[t].spikes_left := SpikesPerStep;
  end;
end;

startstate "power up"
  config := Booting;
  undefine census;
  undefine spikes;
  undefine owed;
  undefine topo;
  undefine router;
  undefine core;
end;

ruleset cfg: Config do
  rule "configure"
    config = Booting
    & ((cfg = Ring2 & RunRing2) | (cfg = Ring3 & RunRing3)
       | (cfg = Mesh & RunMesh) | (cfg = Bent & RunBent))
  ==>
    Configure(cfg);
  end;
end;

-- Core injection

ruleset t: TileId; k: TreeId do
  rule "core injects spike"
    config != Booting & topo.tree_used[k] & topo.tree_src[k] = t
    & !core[t].holding & core[t].spikes_left > 0 & spikes < MaxSpikes
    & router[t].pool[LocalChan].count < SlotsLocal
  ==>
    Arrive(t, LocalChan, core[t].step, k);
    core[t].spikes_left := core[t].spikes_left - 1;
    for x: TileId do
      if topo.branch[k][x][Local] then owed[x][core[t].step] := owed[x][core[t].step] + 1; end;
    end;
    Settle(t);
  end;
end;

ruleset t: TileId do
  rule "core injects token"
    config != Booting & topo.present[t] & !core[t].holding
    & router[t].pool[LocalChan].count < SlotsLocal
  ==>
    Absorb(t, LocalChan, core[t].step);
    core[t].holding := true;
    Settle(t);
  end;
end;

-- Spike branches

procedure Depart(t: TileId; c: Chan; i: SlotIdx; p: TorusPort);
var v: Vc; s: Step; k: TreeId;
begin
  v := topo.vc_out[t][c][p];
  s := router[t].pool[c].entry[i].step;
  k := router[t].pool[c].entry[i].tree;
  router[t].pool[c].entry[i].pend[p] := false;
  if !exists q: Port do router[t].pool[c].entry[i].pend[q] endexists then
    PoolRemove(t, c, i);
  end;
  Arrive(topo.nbr[t][p], MakeChan(Opposite(p), v), s, k);
  Settle(t);
end;

procedure Eject(t: TileId; c: Chan; i: SlotIdx);
var s: Step;
begin
  s := router[t].pool[c].entry[i].step;
  assert !exists j: EjIdx do j < router[t].ej_count & router[t].ej[j].marker
                              & router[t].ej[j].step >= s endexists
    "spike queued behind the release of its step";
  router[t].pool[c].entry[i].pend[Local] := false;
  if !exists q: Port do router[t].pool[c].entry[i].pend[q] endexists then
    PoolRemove(t, c, i);
  end;
  EjPush(t, false, s);
  Settle(t);
end;

-- torus inputs hold one spike per channel, so only the local channel has a second slot
ruleset t: TileId; c: TorusChan; p: TorusPort do
  rule "spike departs"
    config != Booting & 0 < router[t].pool[c].count
    & router[t].pool[c].entry[0].pend[p]
    & router[topo.nbr[t][p]].pool[MakeChan(Opposite(p), topo.vc_out[t][c][p])].count
      < SlotsTorus
  ==>
    Depart(t, c, 0, p);
  end;
end;

ruleset t: TileId; i: SlotIdx; p: TorusPort do
  rule "local spike departs"
    config != Booting & i < router[t].pool[LocalChan].count
    & router[t].pool[LocalChan].entry[i].pend[p]
    & router[topo.nbr[t][p]].pool[MakeChan(Opposite(p), topo.vc_out[t][LocalChan][p])].count
      < SlotsTorus
  ==>
    Depart(t, LocalChan, i, p);
  end;
end;

ruleset t: TileId; c: TorusChan do
  rule "spike ejects"
    config != Booting & 0 < router[t].pool[c].count
    & router[t].pool[c].entry[0].pend[Local]
    & router[t].ej_count < EjDepth
  ==>
    Eject(t, c, 0);
  end;
end;

ruleset t: TileId; i: SlotIdx do
  rule "local spike ejects"
    config != Booting & i < router[t].pool[LocalChan].count
    & router[t].pool[LocalChan].entry[i].pend[Local]
    & router[t].ej_count < EjDepth
  ==>
    Eject(t, LocalChan, i);
  end;
end;

-- Tokens and the release

ruleset t: TileId; o: TorusChan do
  rule "output sends token"
    config != Booting & topo.live[t][o]
    & (router[t].next[o] = router[t].ret | !EmitRouterParity)
    & router[topo.nbr[t][o / 2]].pool[MakeChan(Opposite(o / 2), o % 2)].count < SlotsTorus
    & FlagsReady(t, o, Par(router[t].next[o]))
    & !PendingTo(t, o, Par(router[t].next[o]))
  ==>
  var s: Step;
  begin
    s := router[t].next[o];
    assert FlagsFresh(t, o, s) "token sent on a stale flag";
    router[t].next[o] := s + 1;
    Absorb(topo.nbr[t][ChanPort(o)], MakeChan(Opposite(ChanPort(o)), ChanVc(o)), s);
    Settle(t);
  end;
end;

ruleset t: TileId do
  rule "release"
    config != Booting & topo.present[t]
    & router[t].next[LocalChan] = router[t].ret
    & router[t].ej_count < EjDepth
    & FlagsReady(t, LocalChan, Par(router[t].ret))
    & !PendingLocal(t, Par(router[t].ret))
  ==>
    assert FlagsFresh(t, LocalChan, router[t].ret) "release on a stale flag";
    EjPush(t, true, router[t].ret);
    router[t].next[LocalChan] := router[t].ret + 1;
    EjStrobe(t);
    Settle(t);
  end;
end;

-- Ejection to the core

ruleset t: TileId do
  rule "core takes spike"
    config != Booting & router[t].ej_count > 0 & !router[t].ej[0].marker
  ==>
  var s: Step;
  begin
    s := router[t].ej[0].step;
    assert s >= core[t].step "spike delivered after its release";
    assert s <= core[t].step + 1 "spike parity names the wrong step";
    owed[t][s] := owed[t][s] - 1;
    EjPop(t);
    EjStrobe(t);
    Settle(t);
  end;
end;

-- Claims

-- spikes, release markers and set flags span at most two steps
function TwoSteps(): boolean;
var low: Step; high: Step; any: boolean;
begin
  any := false;
  for s: Step do
    if census[s] > 0 then
      if !any then low := s; any := true; end;
      high := s;
    end;
  end;
  return !any | high <= low + 1;
end;

invariant "two steps at most"
  config = Booting | TwoSteps();
