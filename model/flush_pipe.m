-- Flush pipeline of one ring router with two-stage allocation, one rule per edge

const
  -- false lets the flush unit ignore a nominated spike
  NominatedWaits: true;
  -- false lets an output grant a nomination of the slot it granted in the
  -- cycle before
  IgnoreGranted: true;
  -- false lets an output grant on the room seen at nomination
  ExactRoom: true;

  -- Sizes are cut to finish within the limit of make model. The router has only
  -- its west input, east output and local port, every spike goes east and local,
  -- the upstream tile sends one spike per step, and no port is disabled. Two
  -- banks per input, or spikes on VC1 as well, take the model past the limit.
  -- With one bank each input nominates one slot from all of its slots.
  Banks: 1;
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
  -- slot i of a pool is in bank i % 2
  Bank: 0..1;
  Order: 0..Banks-1;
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

  -- A slot is taken in the cycle its flit goes to the route unit and routed
  -- at the route result. It holds the slot memory (step), the header sideband
  -- (parity) and the pending branches.
  SlotState: enum { Free, Unrouted, Routed };
  Slot: record
    state: SlotState;
    step: Step;
    parity: Parity;
    pend_east: boolean;
    pend_local: boolean;
  end;
  Pool: array [SlotIdx] of Slot;

  -- one slot of a bank and its branches that had room
  Nomination: record
    valid: boolean;
    chan: InChan;
    slot: SlotIdx;
    east: boolean;
    local: boolean;
  end;
  Pair: array [Bank] of Nomination;
  Picks: array [Input] of Pair;

  -- flit at the route unit and the slot it was written into
  Take: record
    valid: boolean;
    flit: Flit;
    slot: SlotIdx;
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
  west_take: Take;
  local_fifo: array [SlotIdx] of Flit;
  local_count: SlotCount;
  local_take: Take;
  pool: array [InChan] of Pool;

  -- allocator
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
  for b: Bank do
    if nom[InputOf(c)][b].valid & nom[InputOf(c)][b].chan = c & nom[InputOf(c)][b].slot = i then
      return true;
    end;
  end;
  return false;
end;

-- waiting spikes as the flush unit sees them, from the pending branches and the
-- sideband
function PendingEast(v: Vc; q: Parity): boolean;
begin
  for c: InChan do
    for i: SlotIdx do
      if pool[c][i].state = Routed then
        if pool[c][i].pend_east & EastVc(c) = v & pool[c][i].parity = q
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
      if pool[c][i].state = Routed then
        if pool[c][i].pend_local & pool[c][i].parity = q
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
      if pool[c][i].state = Routed then
        if pool[c][i].pend_east & EastVc(c) = v & Par(pool[c][i].step) = q then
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
      if pool[c][i].state = Routed then
        if pool[c][i].pend_local & Par(pool[c][i].step) = q then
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

function Occupied(c: InChan): SlotCount;
var n: SlotCount;
begin
  n := 0;
  for i: SlotIdx do
    if pool[c][i].state != Free then n := n + 1; end;
  end;
  return n;
end;

-- local slots in use, from slot write to the last branch
function LocalUsed(): SlotCount;
begin
  return local_count + Occupied(2);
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
      if pool[c][i].state = Routed then pool[c][i].step := pool[c][i].step - 2; end;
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

-- Slots

procedure SlotFree(c: InChan; i: SlotIdx);
begin
  undefine pool[c][i];
  pool[c][i].state := Free;
  if c < 2 then up[c].cred := up[c].cred + 1; end;
end;

-- With one bank the slot number only orders the candidates, so we keep the
-- occupied slots at the bottom of the pool in arrival order to keep the state
-- space small
procedure Compact(c: InChan);
var low: 0..SlotsPerVc; map: array [SlotIdx] of SlotIdx;
begin
  low := 0;
  for i: SlotIdx do
    if pool[c][i].state != Free then
      map[i] := low;
      if low != i then pool[c][low] := pool[c][i]; end;
      low := low + 1;
    end;
  end;
  for i: SlotIdx do
    if i >= low then
      undefine pool[c][i];
      pool[c][i].state := Free;
    end;
  end;
  for b: Bank do
    if nom[InputOf(c)][b].valid & nom[InputOf(c)][b].chan = c then
      assert !isundefined(map[nom[InputOf(c)][b].slot]) "nomination left on a freed slot";
      nom[InputOf(c)][b].slot := map[nom[InputOf(c)][b].slot];
    end;
  end;
  if c = 2 then
    if local_take.valid then local_take.slot := map[local_take.slot]; end;
  elsif west_take.valid & west_take.flit.vc = c then
    west_take.slot := map[west_take.slot];
  end;
end;

-- Slot of an arriving flit from the occupancy at the start of the cycle: the
-- bank with fewer occupied slots, bank 0 on a tie, unless that bank has no free
-- slot of the VC, then the lowest free slot of the VC in the bank
function ArrivalSlot(c: InChan): SlotIdx;
var used: array [Bank] of 0..2*SlotsPerVc; has_free: array [Bank] of boolean; b: Bank;
begin
  for k: Bank do
    used[k] := 0;
    has_free[k] := false;
  end;
  for d: InChan do
    if InputOf(d) = InputOf(c) then
      for i: SlotIdx do
        if pool[d][i].state != Free then used[i % 2] := used[i % 2] + 1; end;
      end;
    end;
  end;
  for i: SlotIdx do
    if pool[c][i].state = Free then has_free[i % 2] := true; end;
  end;
  assert has_free[0] | has_free[1] "flit without a free slot";
  b := 0;
  if !has_free[0] | (has_free[1] & used[1] < used[0]) then b := 1; end;
  for i: SlotIdx do
    if (i % 2 = b | Banks = 1) & pool[c][i].state = Free then return i; end;
  end;
  error "no free slot in the chosen bank";
end;

-- Route stage result, written at the clock edge

procedure RouteResult(c: InChan; t: Take; retiring: boolean);
begin
  assert pool[c][t.slot].state = Unrouted "route result for a slot not taken";
  if t.flit.kind = Token then
    assert t.flit.step = tok_next[c] "token out of order";
    if flag[c][Par(t.flit.step)] then
      error "token repeat";
    end;
    assert t.flit.step >= ret & t.flit.step <= ret + 1 "token parity names the wrong step";
    assert !(retiring & Par(t.flit.step) = Par(ret)) "flag set in its retire cycle";
    flag[c][Par(t.flit.step)] := true;
    tok_next[c] := t.flit.step + 1;
    SlotFree(c, t.slot);
  else
    assert t.flit.step >= tok_next[c] "spike behind the token of its step";
    assert t.flit.step >= ret & t.flit.step <= ret + 1 "spike parity names the wrong step";
    pool[c][t.slot].state := Routed;
    pool[c][t.slot].step := t.flit.step;
    pool[c][t.slot].parity := Par(t.flit.step);
    pool[c][t.slot].pend_east := true;
    pool[c][t.slot].pend_local := true;
  end;
end;

-- Input stage

-- a slot being routed in this cycle, whose result the input stage sees at once
function RoutingSpike(c: InChan; i: SlotIdx): boolean;
begin
  if c = 2 then
    return local_take.valid & local_take.slot = i & local_take.flit.kind = Spike;
  end;
  return west_take.valid & west_take.flit.vc = c & west_take.slot = i & west_take.flit.kind = Spike;
end;

-- pending branches with room by the registered counters
function CandEast(c: InChan; i: SlotIdx): boolean;
begin
  if cred_east[EastVc(c)] = 0 then return false; end;
  if pool[c][i].state = Routed then return pool[c][i].pend_east; end;
  return RoutingSpike(c, i);
end;

function CandLocal(c: InChan; i: SlotIdx): boolean;
begin
  if ej_count = EjDepth then return false; end;
  if pool[c][i].state = Routed then return pool[c][i].pend_local; end;
  return RoutingSpike(c, i);
end;

function BankAsks(n: Input; b: Bank; east: boolean): boolean;
begin
  for c: InChan do
    if InputOf(c) = n then
      for i: SlotIdx do
        if i % 2 = b then
          if (east & CandEast(c, i)) | (!east & CandLocal(c, i)) then return true; end;
        end;
      end;
    end;
  end;
  return false;
end;

-- The bank order only matters when both banks have a candidate for one output
function BanksCompete(n: Input): boolean;
begin
  return (BankAsks(n, 0, true) & BankAsks(n, 1, true))
       | (BankAsks(n, 0, false) & BankAsks(n, 1, false));
end;

-- The output and slot pointers are not modelled. A bank takes the first output
-- with a candidate (east, then local) and its first candidate slot with a
-- branch there, and nominates every branch of that slot with room except those
-- the other bank has nominated.
procedure BankPick(n: Input; b: Bank; skip_east: boolean; skip_local: boolean; var pick: Nomination);
var east: boolean;
begin
  undefine pick;
  pick.valid := false;
  for o: 0..1 do
    east := o = 0;
    if !pick.valid & !(east & skip_east) & !(!east & skip_local) then
      for c: InChan do
        if InputOf(c) = n then
          for i: SlotIdx do
            if !pick.valid & (i % 2 = b | Banks = 1) then
              if (east & CandEast(c, i)) | (!east & CandLocal(c, i)) then
                pick.valid := true;
                pick.chan := c;
                pick.slot := i;
                pick.east := CandEast(c, i) & !skip_east;
                pick.local := CandLocal(c, i) & !skip_local;
              end;
            end;
          end;
        end;
      end;
    end;
  end;
end;

procedure Nominate(n: Input; first: Bank; var pair: Pair);
begin
  BankPick(n, first, false, false, pair[first]);
  if Banks = 2 then
    BankPick(n, 1 - first, pair[first].valid & pair[first].east,
             pair[first].valid & pair[first].local, pair[1 - first]);
  else
    undefine pair[1 - first];
    pair[1 - first].valid := false;
  end;
end;

-- Each output stage registers the slot it granted and ignores a nomination of
-- that slot in the next cycle. That nomination is loaded at the same edge as the
-- register, so we compare the two there and clear the nominated branch instead
-- of keeping the register.
procedure IgnoreGrant(var pair: Pair; chan: InChan; slot: SlotIdx; east: boolean);
begin
  if IgnoreGranted then
    for b: Bank do
      if pair[b].valid & pair[b].chan = chan & pair[b].slot = slot then
        if east then pair[b].east := false; else pair[b].local := false; end;
        if !pair[b].east & !pair[b].local then
          undefine pair[b];
          pair[b].valid := false;
        end;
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
  undefine ej;
  undefine west_take;
  undefine local_take;
  west_count := 0;
  local_count := 0;
  west_take.valid := false;
  local_take.valid := false;
  for c: InChan do
    for i: SlotIdx do
      undefine pool[c][i];
      pool[c][i].state := Free;
    end;
    flag[c][0] := false;
    flag[c][1] := false;
    tok_next[c] := 0;
  end;
  for n: Input do
    for b: Bank do
      undefine nom[n][b];
      nom[n][b].valid := false;
    end;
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

-- With two banks, the bank order register of each input is a free choice in
-- every cycle, which covers every order it can take.
ruleset ua: UpAct; ca: CoreAct; da: DownAct; take: boolean; west_first: Order; local_first: Order do
  rule "clock"
    UpLegal(ua) & CoreLegal(ca) & DownLegal(da)
    & (!take | (ej_count > 0 & !ej[0].marker))
    & (west_first = 0 | BanksCompete(0)) & (local_first = 0 | BanksCompete(1))
  ==>
  var
    tok_east: 0..2;
    release: boolean;
    retire: boolean;
    east_in: 0..2;
    east_bank: Bank;
    local_in: 0..2;
    local_bank: Bank;
    next: Picks;
    west_slot: SlotIdx;
    local_slot: SlotIdx;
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
    if west_count > 0 then west_slot := ArrivalSlot(west_fifo[0].vc); end;
    if local_count > 0 then local_slot := ArrivalSlot(2); end;

    for n: Input do
      assert !(nom[n][0].valid & nom[n][1].valid
               & ((nom[n][0].east & nom[n][1].east) | (nom[n][0].local & nom[n][1].local)))
        "both banks nominate one output";
    end;

    -- East output stage: a token wins, otherwise the first nomination with a
    -- credit. No port is disabled, so every nomination is live.
    east_in := 2;
    if tok_east = 2 then
      for n: Input do
        for b: Bank do
          if east_in = 2 & nom[n][b].valid then
            if nom[n][b].east & (!ExactRoom | cred_east[EastVc(nom[n][b].chan)] > 0) then
              east_in := n;
              east_bank := b;
            end;
          end;
        end;
      end;
    end;

    -- Local output stage: the release marker wins, otherwise the first
    -- nomination with a free queue entry
    local_in := 2;
    if !release then
      for n: Input do
        for b: Bank do
          if local_in = 2 & nom[n][b].valid then
            if nom[n][b].local & (!ExactRoom | ej_count < EjDepth) then
              local_in := n;
              local_bank := b;
            end;
          end;
        end;
      end;
    end;

    -- Input stage
    Nominate(0, west_first, next[0]);
    Nominate(1, local_first, next[1]);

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
      chan := nom[east_in][east_bank].chan;
      slot := nom[east_in][east_bank].slot;
      assert pool[chan][slot].state = Routed "grant of a freed slot";
      assert pool[chan][slot].pend_east "grant of a branch already sent";
      s := pool[chan][slot].step;
      assert cred_east[EastVc(chan)] > 0 "branch sent without room";
      assert s >= down_tok[EastVc(chan)] "spike behind the token of its step downstream";
      owed_east[EastVc(chan)][s] := owed_east[EastVc(chan)][s] - 1;
      cred_east[EastVc(chan)] := cred_east[EastVc(chan)] - 1;
      pool[chan][slot].pend_east := false;
      IgnoreGrant(next[east_in], chan, slot, true);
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
      chan := nom[local_in][local_bank].chan;
      slot := nom[local_in][local_bank].slot;
      assert pool[chan][slot].state = Routed "grant of a freed slot";
      assert pool[chan][slot].pend_local "grant of a branch already sent";
      s := pool[chan][slot].step;
      assert ej_count < EjDepth "branch sent without room";
      assert !exists j: EjIdx do j < ej_count & ej[j].marker & ej[j].step >= s endexists
        "spike queued behind the release of its step";
      EjPush(false, s);
      pool[chan][slot].pend_local := false;
      IgnoreGrant(next[local_in], chan, slot, false);
    end;

    -- Route results of last cycle's takes, seen by the flush unit from the next
    -- cycle. A token frees its slot here.

    if west_take.valid then
      RouteResult(west_take.flit.vc, west_take, retire);
    end;
    if local_take.valid then
      RouteResult(2, local_take, retire);
    end;

    -- Slots whose last branch left are freed, the credit is seen next cycle

    for c: InChan do
      for i: SlotIdx do
        if pool[c][i].state = Routed then
          if !pool[c][i].pend_east & !pool[c][i].pend_local then
            Count(pool[c][i].step, -1);
            SlotFree(c, i);
          end;
        end;
      end;
    end;
    nom := next;

    -- Take the next flit of each input in arrival order into the slot chosen
    -- at the start of the cycle

    undefine west_take;
    west_take.valid := false;
    if west_count > 0 then
      assert pool[west_fifo[0].vc][west_slot].state = Free "arrival slot taken";
      west_take.valid := true;
      west_take.flit := west_fifo[0];
      west_take.slot := west_slot;
      pool[west_fifo[0].vc][west_slot].state := Unrouted;
      for j: WestIdx do
        if j + 1 < west_count then west_fifo[j] := west_fifo[j + 1]; end;
      end;
      west_count := west_count - 1;
      undefine west_fifo[west_count];
    end;
    undefine local_take;
    local_take.valid := false;
    if local_count > 0 then
      assert pool[2][local_slot].state = Free "arrival slot taken";
      local_take.valid := true;
      local_take.flit := local_fifo[0];
      local_take.slot := local_slot;
      pool[2][local_slot].state := Unrouted;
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

    if Banks = 1 then
      for c: InChan do Compact(c); end;
    end;

    if MinStep() >= 2 then Renumber(); end;
  end;
end;

-- Claims

invariant "two steps at most"
  TwoSteps();

liveness "every hold ends"
  !core_hold;
