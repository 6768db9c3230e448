-- Flush pipeline of one ring router with two-stage allocation, one rule per edge

const
  -- false lets the flush unit ignore a nominated spike
  NominatedWaits: true;
  -- false lets an input nominate the slot it nominated in the cycle before
  ExcludeNominated: true;
  -- false lets an output grant on the room seen at nomination
  ExactRoom: true;

  -- Sizes are cut to finish within the limit of make model. The router has only
  -- its west input, east output and local port, every spike goes east and local,
  -- the upstream tile sends one spike per step, and no port is disabled. Spikes on
  -- VC1 as well take the model past the limit.
  UpSpikesVc1: false;
  SlotsPerVc: 2;
  DownSlots: 1;
  EjDepth: 2;
  MaxStep: 7;
  MaxItems: 31;

type
  Step: 0..MaxStep;
  Parity: 0..1;
  Vc: 0..1;
  SlotIdx: 0..SlotsPerVc-1;
  SlotCount: 0..SlotsPerVc;
  WestIdx: 0..2*SlotsPerVc-1;
  WestCount: 0..2*SlotsPerVc;
  EjIdx: 0..EjDepth-1;
  EjCount: 0..EjDepth;

  -- input channels 0 and 1 are west VC0 and VC1, 2 is local injection
  InChan: 0..2;
  -- inputs 0 (west) and 1 (local)
  Input: 0..1;
  -- output channels 0 and 1 are east VC0 and VC1, 2 is the release
  OutChan: 0..2;

  Kind: enum { Spike, Token };

  Flit: record
    kind: Kind;
    step: Step;
    vc: Vc;
  end;

  Stage: record
    valid: boolean;
    flit: Flit;
  end;

  -- slot memory (step), header sideband (parity) and pending branches
  Routed: record
    step: Step;
    parity: Parity;
    pend_east: boolean;
    pend_local: boolean;
  end;

  -- one slot of an input and its branches that had room
  Nomination: record
    valid: boolean;
    chan: InChan;
    slot: SlotIdx;
    east: boolean;
    local: boolean;
  end;
  Picks: array [Input] of Nomination;

  Pool: record
    count: SlotCount;
    entry: array [SlotIdx] of Routed;
  end;

  EjEntry: record
    marker: boolean;
    step: Step;
  end;

  -- upstream output per VC: next token and credits
  Upstream: record
    tok: Step;
    cred: SlotCount;
  end;

  -- choices of the environments for one cycle
  UpAct: enum { UpIdle, UpSpikeCur0, UpSpikeCur1, UpSpikeNext0, UpSpikeNext1, UpToken0, UpToken1 };
  CoreAct: enum { CoreIdle, CoreSpike, CoreToken };
  DownAct: enum { DownIdle, DownCredit0, DownCredit1 };

var
  -- input ports
  west_fifo: array [WestIdx] of Flit;
  west_count: WestCount;
  west_take: Stage;
  local_fifo: array [SlotIdx] of Flit;
  local_count: SlotCount;
  local_take: Stage;
  pool: array [InChan] of Pool;

  -- allocator input stage
  nom: Picks;

  -- flush state
  flag: array [InChan] of array [Parity] of boolean;
  sent: array [OutChan] of boolean;
  ret: Step;

  -- east output and ejection
  cred_east: array [Vc] of 0..DownSlots;
  ej: array [EjIdx] of EjEntry;
  ej_count: EjCount;

  -- environments
  up: array [Vc] of Upstream;
  up_spiked: array [Parity] of boolean;
  core_step: Step;
  core_hold: boolean;
  core_spikes: 0..1;

  -- checking only
  tok_next: array [InChan] of Step;
  down_tok: array [Vc] of Step;
  census: array [Step] of 0..MaxItems;
  owed: array [Step] of 0..MaxItems;
  owed_east: array [Vc] of array [Step] of 0..MaxItems;

function Par(s: Step): Parity;
begin
  return s % 2;
end;

-- Flush conditions

-- west VC v feeds east VC v, local injection feeds east VC0
function Feeds(c: InChan; o: OutChan): boolean;
begin
  if o = 2 | c = 2 then return true; end;
  return c = o;
end;

function EastVc(c: InChan): Vc;
begin
  if c = 2 then return 0; end;
  return c;
end;

function FlagsReady(o: OutChan; q: Parity): boolean;
begin
  for c: InChan do
    if Feeds(c, o) & !flag[c][q] then return false; end;
  end;
  return true;
end;

function FlagsFresh(o: OutChan; s: Step): boolean;
begin
  for c: InChan do
    if Feeds(c, o) & tok_next[c] <= s then return false; end;
  end;
  return true;
end;

function InputOf(c: InChan): Input;
begin
  if c = 2 then return 1; end;
  return 0;
end;

function Nominated(c: InChan; i: SlotIdx): boolean;
begin
  return nom[InputOf(c)].valid & nom[InputOf(c)].chan = c & nom[InputOf(c)].slot = i;
end;

-- waiting spikes as the flush unit sees them, from the pending branches and the
-- sideband
function PendingEast(v: Vc; q: Parity): boolean;
begin
  for c: InChan do
    for i: SlotIdx do
      if i < pool[c].count then
        if pool[c].entry[i].pend_east & EastVc(c) = v & pool[c].entry[i].parity = q
           & (NominatedWaits | !Nominated(c, i)) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function PendingLocal(q: Parity): boolean;
begin
  for c: InChan do
    for i: SlotIdx do
      if i < pool[c].count then
        if pool[c].entry[i].pend_local & pool[c].entry[i].parity = q
           & (NominatedWaits | !Nominated(c, i)) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- spikes of a parity with a branch still to send, from the slot memory
function OwedEast(v: Vc; q: Parity): boolean;
begin
  for c: InChan do
    for i: SlotIdx do
      if i < pool[c].count then
        if pool[c].entry[i].pend_east & EastVc(c) = v & Par(pool[c].entry[i].step) = q then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function OwedLocal(q: Parity): boolean;
begin
  for c: InChan do
    for i: SlotIdx do
      if i < pool[c].count then
        if pool[c].entry[i].pend_local & Par(pool[c].entry[i].step) = q then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function TokenReady(o: OutChan): boolean;
begin
  return !sent[o] & cred_east[o] > 0 & FlagsReady(o, Par(ret)) & !PendingEast(o, Par(ret));
end;

function ReleaseReady(): boolean;
begin
  return !sent[2] & ej_count < EjDepth & FlagsReady(2, Par(ret)) & !PendingLocal(Par(ret));
end;

-- local slots in use, from slot write to the last branch
function LocalUsed(): SlotCount;
var n: SlotCount;
begin
  n := local_count + pool[2].count;
  if local_take.valid then n := n + 1; end;
  return n;
end;

-- Census of steps in flight, for the two-step claim

procedure Count(s: Step; delta: -1..1);
begin
  census[s] := census[s] + delta;
end;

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

-- Step numbers shift down by two once every value is at least two

function MinStep(): Step;
var m: Step;
begin
  m := core_step;
  if ret < m then m := ret; end;
  for v: Vc do
    if up[v].tok < m then m := up[v].tok; end;
    if down_tok[v] < m then m := down_tok[v]; end;
  end;
  for c: InChan do
    if tok_next[c] < m then m := tok_next[c]; end;
  end;
  for s: Step do
    if census[s] > 0 & s < m then m := s; end;
  end;
  return m;
end;

procedure Renumber();
begin
  for s: Step do
    if s + 2 <= MaxStep then
      census[s] := census[s + 2];
      owed[s] := owed[s + 2];
      for v: Vc do owed_east[v][s] := owed_east[v][s + 2]; end;
    else
      census[s] := 0;
      owed[s] := 0;
      for v: Vc do owed_east[v][s] := 0; end;
    end;
  end;
  core_step := core_step - 2;
  ret := ret - 2;
  for v: Vc do
    up[v].tok := up[v].tok - 2;
    down_tok[v] := down_tok[v] - 2;
  end;
  for c: InChan do
    tok_next[c] := tok_next[c] - 2;
    for i: SlotIdx do
      if i < pool[c].count then pool[c].entry[i].step := pool[c].entry[i].step - 2; end;
    end;
  end;
  for i: WestIdx do
    if i < west_count then west_fifo[i].step := west_fifo[i].step - 2; end;
  end;
  for i: SlotIdx do
    if i < local_count then local_fifo[i].step := local_fifo[i].step - 2; end;
  end;
  if west_take.valid then west_take.flit.step := west_take.flit.step - 2; end;
  if local_take.valid then local_take.flit.step := local_take.flit.step - 2; end;
  for i: EjIdx do
    if i < ej_count then ej[i].step := ej[i].step - 2; end;
  end;
end;

-- Route stage result, written at the clock edge

procedure RouteResult(c: InChan; f: Flit; retiring: boolean);
var n: SlotCount;
begin
  if f.kind = Token then
    assert f.step = tok_next[c] "token out of order";
    if flag[c][Par(f.step)] then
      error "token repeat";
    end;
    assert f.step >= ret & f.step <= ret + 1 "token parity names the wrong step";
    assert !(retiring & Par(f.step) = Par(ret)) "flag set in its retire cycle";
    flag[c][Par(f.step)] := true;
    tok_next[c] := f.step + 1;
    if c < 2 then up[c].cred := up[c].cred + 1; end;
  else
    assert f.step >= tok_next[c] "spike behind the token of its step";
    assert f.step >= ret & f.step <= ret + 1 "spike parity names the wrong step";
    n := pool[c].count;
    pool[c].entry[n].step := f.step;
    pool[c].entry[n].parity := Par(f.step);
    pool[c].entry[n].pend_east := true;
    pool[c].entry[n].pend_local := true;
    pool[c].count := n + 1;
  end;
end;

-- Nominations written at this edge follow their slots as the pool closes up
procedure PoolRemove(c: InChan; i: SlotIdx; var next: Picks);
begin
  for n: Input do
    if next[n].valid & next[n].chan = c then
      assert next[n].slot != i "nomination names a freed slot";
      if next[n].slot > i then next[n].slot := next[n].slot - 1; end;
    end;
  end;
  Count(pool[c].entry[i].step, -1);
  for j: SlotIdx do
    if j >= i & j + 1 < pool[c].count then pool[c].entry[j] := pool[c].entry[j + 1]; end;
  end;
  pool[c].count := pool[c].count - 1;
  undefine pool[c].entry[pool[c].count];
  if c < 2 then up[c].cred := up[c].cred + 1; end;
end;

-- Input stage: the first slot of the input with a pending branch that has room by
-- the registered counters, the route result of this cycle last
procedure Nominate(n: Input; var pick: Nomination);
var east: boolean; local: boolean; chan: InChan;
begin
  undefine pick;
  pick.valid := false;
  for c: InChan do
    if InputOf(c) = n then
      for i: SlotIdx do
        if !pick.valid & i < pool[c].count then
          if !(ExcludeNominated & Nominated(c, i)) then
            east := pool[c].entry[i].pend_east & cred_east[EastVc(c)] > 0;
            local := pool[c].entry[i].pend_local & ej_count < EjDepth;
            if east | local then
              pick.valid := true;
              pick.chan := c;
              pick.slot := i;
              pick.east := east;
              pick.local := local;
            end;
          end;
        end;
      end;
    end;
  end;

  if !pick.valid then
    if n = 0 & west_take.valid then
      if west_take.flit.kind = Spike then chan := west_take.flit.vc; pick.valid := true; end;
    elsif n = 1 & local_take.valid then
      if local_take.flit.kind = Spike then chan := 2; pick.valid := true; end;
    end;
    if pick.valid then
      pick.chan := chan;
      pick.slot := pool[chan].count;
      pick.east := cred_east[EastVc(chan)] > 0;
      pick.local := ej_count < EjDepth;
      if !pick.east & !pick.local then
        undefine pick;
        pick.valid := false;
      end;
    end;
  end;
end;

procedure EjPush(marker: boolean; s: Step);
begin
  ej[ej_count].marker := marker;
  ej[ej_count].step := s;
  ej_count := ej_count + 1;
  Count(s, 1);
end;

procedure EjPop();
begin
  Count(ej[0].step, -1);
  for j: EjIdx do
    if j + 1 < ej_count then ej[j] := ej[j + 1]; end;
  end;
  ej_count := ej_count - 1;
  undefine ej[ej_count];
end;

-- Environment choices that are legal this cycle

function UpVc(a: UpAct): Vc;
begin
  if a = UpSpikeCur1 | a = UpSpikeNext1 | a = UpToken1 then return 1; end;
  return 0;
end;

-- A flit of step s reaches us only once this router and its core have both
-- reached step s - 1. Every tile's release of s - 1 waits for tokens that need
-- our core's token of s - 1, as long as every tile can route to every other.
-- The two upstream VCs share one flush parity, so their tokens stay within a step.
function UpLegal(a: UpAct): boolean;
var v: Vc; s: Step;
begin
  if a = UpIdle then return true; end;
  if !UpSpikesVc1 & (a = UpSpikeCur1 | a = UpSpikeNext1) then return false; end;
  v := UpVc(a);
  if up[v].cred = 0 then return false; end;
  s := up[v].tok;
  if a = UpToken0 | a = UpToken1 then
    return up[v].tok <= up[1 - v].tok & s <= ret + 1 & s <= core_step + 1;
  end;
  if a = UpSpikeNext0 | a = UpSpikeNext1 then s := s + 1; end;
  return !up_spiked[Par(s)] & s <= ret + 1 & s <= core_step + 1;
end;

function CoreLegal(a: CoreAct): boolean;
begin
  switch a
  case CoreIdle: return true;
  case CoreToken: return !core_hold & LocalUsed() < SlotsPerVc;
  else return !core_hold & core_spikes > 0 & LocalUsed() < SlotsPerVc;
  end;
end;

function DownLegal(a: DownAct): boolean;
begin
  switch a
  case DownIdle: return true;
  case DownCredit0: return cred_east[0] < DownSlots;
  else return cred_east[1] < DownSlots;
  end;
end;

startstate "reset"
  undefine west_fifo;
  undefine local_fifo;
  undefine pool;
  undefine ej;
  undefine west_take;
  undefine local_take;
  west_count := 0;
  local_count := 0;
  west_take.valid := false;
  local_take.valid := false;
  for c: InChan do
    pool[c].count := 0;
    flag[c][0] := false;
    flag[c][1] := false;
    tok_next[c] := 0;
  end;
  for n: Input do
    undefine nom[n];
    nom[n].valid := false;
  end;
  for o: OutChan do sent[o] := false; end;
  ret := 0;
  for v: Vc do
    cred_east[v] := DownSlots;
    up[v].tok := 0;
    up[v].cred := SlotsPerVc;
    down_tok[v] := 0;
  end;
  up_spiked[0] := false;
  up_spiked[1] := false;
  ej_count := 0;
  core_step := 0;
  core_hold := false;
  core_spikes := 1;
  for s: Step do
    census[s] := 0;
    owed[s] := 0;
    for v: Vc do owed_east[v][s] := 0; end;
  end;
end;

ruleset ua: UpAct; ca: CoreAct; da: DownAct; take: boolean do
  rule "clock"
    UpLegal(ua) & CoreLegal(ca) & DownLegal(da)
    & (!take | (ej_count > 0 & !ej[0].marker))
  ==>
  var
    tok_east: 0..2;
    release: boolean;
    retire: boolean;
    east_in: 0..2;
    local_in: 0..2;
    next: Picks;
    chan: InChan;
    slot: SlotIdx;
    f: Flit;
    s: Step;
    uv: Vc;
  begin
    -- Decisions on the registered state

    retire := sent[0] & sent[1] & sent[2];
    tok_east := 2;
    if TokenReady(0) then tok_east := 0; elsif TokenReady(1) then tok_east := 1; end;
    release := ReleaseReady();

    -- The grant checks that a nomination is still live because a port disable
    -- can remove its branch. Every port stays enabled here, so the nomination
    -- must name its own slot and pending branches.
    for n: Input do
      if nom[n].valid then
        assert nom[n].slot < pool[nom[n].chan].count "nomination names a freed slot";
        assert (!nom[n].east | pool[nom[n].chan].entry[nom[n].slot].pend_east)
             & (!nom[n].local | pool[nom[n].chan].entry[nom[n].slot].pend_local)
          "nomination names a branch already sent";
      end;
    end;

    -- east output stage: a token wins, otherwise the first nomination with a credit
    east_in := 2;
    if tok_east = 2 then
      for n: Input do
        if east_in = 2 & nom[n].valid then
          if nom[n].east & (!ExactRoom | cred_east[EastVc(nom[n].chan)] > 0) then
            east_in := n;
          end;
        end;
      end;
    end;

    -- local output stage: the release marker wins, otherwise the first nomination
    -- with a free queue entry
    local_in := 2;
    if !release then
      for n: Input do
        if local_in = 2 & nom[n].valid then
          if nom[n].local & (!ExactRoom | ej_count < EjDepth) then
            local_in := n;
          end;
        end;
      end;
    end;

    -- input stage
    for n: Input do
      Nominate(n, next[n]);
    end;

    -- Core side of the ejection queue

    if ej_count > 0 then
      if ej[0].marker then
        assert core_hold & ej[0].step = core_step "strobe for another step";
        assert owed[core_step] = 0 "release before every spike of its step arrived";
        EjPop();
        core_step := core_step + 1;
        core_hold := false;
        core_spikes := 1;
      elsif take then
        assert ej[0].step >= core_step "spike delivered after its release";
        assert ej[0].step <= core_step + 1 "spike parity names the wrong step";
        owed[ej[0].step] := owed[ej[0].step] - 1;
        EjPop();
      end;
    end;

    -- East link and the downstream tile

    if tok_east != 2 then
      s := ret;
      assert FlagsFresh(tok_east, s) "token sent on a stale flag";
      assert !OwedEast(tok_east, Par(s)) "token ahead of a waiting spike";
      assert owed_east[tok_east][s] = 0 "token before every spike of its step left";
      assert s = down_tok[tok_east] "token out of order downstream";
      down_tok[tok_east] := s + 1;
      cred_east[tok_east] := cred_east[tok_east] - 1;
      sent[tok_east] := true;
    elsif east_in != 2 then
      chan := nom[east_in].chan;
      slot := nom[east_in].slot;
      s := pool[chan].entry[slot].step;
      assert cred_east[EastVc(chan)] > 0 "branch sent without room";
      assert s >= down_tok[EastVc(chan)] "spike behind the token of its step downstream";
      owed_east[EastVc(chan)][s] := owed_east[EastVc(chan)][s] - 1;
      cred_east[EastVc(chan)] := cred_east[EastVc(chan)] - 1;
      pool[chan].entry[slot].pend_east := false;
    end;
    switch da
    case DownCredit0: cred_east[0] := cred_east[0] + 1;
    case DownCredit1: cred_east[1] := cred_east[1] + 1;
    end;

    -- Release marker or spike into the ejection queue

    if release then
      assert FlagsFresh(2, ret) "release on a stale flag";
      assert !OwedLocal(Par(ret)) "marker ahead of a waiting spike";
      EjPush(true, ret);
      sent[2] := true;
    elsif local_in != 2 then
      chan := nom[local_in].chan;
      slot := nom[local_in].slot;
      s := pool[chan].entry[slot].step;
      assert ej_count < EjDepth "branch sent without room";
      assert !exists j: EjIdx do j < ej_count & ej[j].marker & ej[j].step >= s endexists
        "spike queued behind the release of its step";
      EjPush(false, s);
      pool[chan].entry[slot].pend_local := false;
    end;

    -- Route results of last cycle's takes, seen by the flush unit from the next
    -- cycle

    if west_take.valid then
      RouteResult(west_take.flit.vc, west_take.flit, retire);
    end;
    if local_take.valid then
      RouteResult(2, local_take.flit, retire);
    end;

    -- Slots whose last branch left are freed, the credit is seen next cycle

    for c: InChan do
      for k: SlotIdx do
        if SlotsPerVc - 1 - k < pool[c].count then
          if !pool[c].entry[SlotsPerVc - 1 - k].pend_east
             & !pool[c].entry[SlotsPerVc - 1 - k].pend_local then
            PoolRemove(c, SlotsPerVc - 1 - k, next);
          end;
        end;
      end;
    end;
    nom := next;

    -- Take the next flit of each input in arrival order

    undefine west_take;
    west_take.valid := false;
    if west_count > 0 then
      west_take.valid := true;
      west_take.flit := west_fifo[0];
      for j: WestIdx do
        if j + 1 < west_count then west_fifo[j] := west_fifo[j + 1]; end;
      end;
      west_count := west_count - 1;
      undefine west_fifo[west_count];
    end;
    undefine local_take;
    local_take.valid := false;
    if local_count > 0 then
      local_take.valid := true;
      local_take.flit := local_fifo[0];
      for j: SlotIdx do
        if j + 1 < local_count then local_fifo[j] := local_fifo[j + 1]; end;
      end;
      local_count := local_count - 1;
      undefine local_fifo[local_count];
    end;

    -- Slot writes from the west link and the core

    if ua != UpIdle then
      uv := UpVc(ua);
      undefine f;
      f.vc := uv;
      if ua = UpToken0 | ua = UpToken1 then
        f.kind := Token;
        f.step := up[uv].tok;
        up[uv].tok := up[uv].tok + 1;
        if up[1 - uv].tok > f.step then up_spiked[Par(f.step)] := false; end;
      else
        f.kind := Spike;
        if ua = UpSpikeCur0 | ua = UpSpikeCur1 then
          f.step := up[uv].tok;
        else
          f.step := up[uv].tok + 1;
        end;
        up_spiked[Par(f.step)] := true;
      end;
      if f.kind = Spike then
        owed[f.step] := owed[f.step] + 1;
        owed_east[uv][f.step] := owed_east[uv][f.step] + 1;
      end;
      up[uv].cred := up[uv].cred - 1;
      west_fifo[west_count] := f;
      west_count := west_count + 1;
      Count(f.step, 1);
    end;

    if ca != CoreIdle then
      undefine f;
      f.vc := 0;
      f.step := core_step;
      if ca = CoreToken then
        f.kind := Token;
        core_hold := true;
      else
        f.kind := Spike;
        owed[f.step] := owed[f.step] + 1;
        owed_east[0][f.step] := owed_east[0][f.step] + 1;
        core_spikes := 0;
      end;
      local_fifo[local_count] := f;
      local_count := local_count + 1;
      Count(f.step, 1);
    end;

    -- Retire one cycle after the last send

    if retire then
      for c: InChan do
        if flag[c][Par(ret)] then
          flag[c][Par(ret)] := false;
          Count(ret, -1);
        end;
      end;
      for o: OutChan do sent[o] := false; end;
      ret := ret + 1;
    end;

    if MinStep() >= 2 then Renumber(); end;
  end;
end;

-- Claims

invariant "two steps at most"
  TwoSteps();

liveness "every hold ends"
  !core_hold;
