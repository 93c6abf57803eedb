-- CONFIGURATION
const
  N            : 3;                   -- instances on the ring, 0 is the master
  ROUND        : 4;                   -- POOL_ROUND, bound on one trip of the token
  LEASE        : 4;                   -- POOL_LEASE
  RESTORE      : LEASE + ROUND;       -- idle ticks before a lender takes its budget back
  REGEN        : LEASE + 2 * ROUND;   -- idle ticks before the master issues a new token
  FIRST        : LEASE + 2 * ROUND;   -- ticks from reset or activation to the master's first issue
  REJOIN_WAIT  : LEASE + 2 * ROUND;   -- idle ticks that end a rejoin without a token
  QMAX         : LEASE + 2 * ROUND + 1;  -- above the largest of the waits
  STEP         : 1;                   -- POOL_STEP
  TOP          : 4;                   -- 8191, the largest FREE and RECALL
  HIGH         : TOP - STEP;          -- H, the level up to which lenders fill the token
  MARGIN       : 1;                   -- POOL_MARGIN, with MEASURE only
  MAX_BORROW   : 2;                   -- POOL_MAX_BORROW
  BASE0        : 3;                   -- PWR_LIMIT after reset
  BASE1        : 2;
  BASE2        : 3;
  FLOOR0       : 0;                   -- POOL_FLOOR
  FLOOR1       : 1;
  FLOOR2       : 0;
  EPOCHS       : 4;
  LOSSES       : 0;                   -- tokens lost on a hop
  RESETS       : 0;                   -- resets of any instance
  DISABLES     : 1;                   -- writes of POOL_CTRL.ENABLE to 0
  WRITES       : 1;                   -- writes of PWR_LIMIT
  SETTLE       : LEASE + 2 * ROUND + 1;  -- ticks to the base after a token leaves the ring
  REPAY        : 6;                   -- visits in a row a lender asks before it is repaid
  DRAIN        : true;                -- disabling drains, else goes to the base at once
  REJOIN       : true;                -- a reset instance rejoins, else takes its base at once
  RECALL       : true;                -- the token carries a recall amount
  COVERED      : true;                -- budget paid toward a recall is kept for the recallers
  EPOCH_REJOIN : false;               -- rejoin waits for another epoch, with no timeout
  DRAIN_KEEPS_Q : true;               -- enabling in drain keeps the idle counter
  KEEP         : true;                -- Keep row with take-back, lenders fill to H
  BAND         : true;                -- a surplus starts two margins above the measurement
  RETURN_CAP   : true;                -- a return lends own budget only up to H, else up to TOP with a loan
  MEASURE      : false;               -- measurement held per instance, else a free choice
  MEAS_MAX     : 5;                   -- largest measurement with MEASURE
  STALLS       : 0;                   -- drain visits in a row a borrower may hand back nothing

-- TYPES
type
  inst_t   : 0..N-1;
  int_t    : -16..64;
  q_t      : 0..QMAX;
  base_t   : 1..3;
  borrow_t : 0..MAX_BORROW;
  lent_t   : 0..3;
  amount_t : 0..TOP + STEP;           -- room to see an overflow of TOP
  meas_t   : 0..MEAS_MAX;
  epoch_t  : 0..EPOCHS-1;
  hop_t    : 0..ROUND;
  demand_t : enum { IDLE, SURPLUS, WANTS };

  inst_rec_t : record
    enable  : boolean;
    rejoin  : boolean;
    dropped : boolean;                -- rejoin, first token dropped
    dep     : epoch_t;                -- rejoin, epoch of the dropped token
    base    : base_t;
    b       : borrow_t;
    lt      : lent_t;
    c       : lent_t;
    q       : q_t;                    -- undefined while nothing depends on it
    asks    : 0..REPAY;               -- visits in a row asking for lent budget
    forgot  : 0..6;                   -- lent budget forgotten at resets, while a loan is left
    settled : boolean;                -- at the base since the monitor was armed
    stall   : 0..STALLS;              -- drain visits in a row with nothing handed back
    m       : meas_t;                 -- measurement, with MEASURE only
    returned : boolean;               -- last visit returned, with MEASURE only
  end;

  token_rec_t : record
    pos   : inst_t;                   -- on the hop from pos to pos + 1
    age   : hop_t;                    -- ticks on this hop
    d1    : hop_t;                    -- previous hop
    d2    : hop_t;                    -- the hop before
    f     : amount_t;
    r     : amount_t;
    epoch : epoch_t;
  end;

-- STATE
var
  inst     : array [inst_t] of inst_rec_t;
  tok      : token_rec_t;
  on_ring  : boolean;
  epoch    : epoch_t;                 -- master
  issued   : boolean;                 -- master issued since reset or activation
  losses   : 0..LOSSES;
  resets   : 0..RESETS;
  disables : 0..DISABLES;
  writes   : 0..WRITES;
  armed    : boolean;
  calm     : 0..SETTLE;

-- HELPERS
function Min(a : int_t; b : int_t) : int_t;
begin
  if a < b then return a; else return b; endif;
end;

function Max(a : int_t; b : int_t) : int_t;
begin
  if a > b then return a; else return b; endif;
end;

function Floor(i : inst_t) : int_t;
begin
  switch i
    case 0: return FLOOR0;
    case 1: return FLOOR1;
  else
    return FLOOR2;
  endswitch;
end;

function Base(i : inst_t) : base_t;
begin
  switch i
    case 0: return BASE0;
    case 1: return BASE1;
  else
    return BASE2;
  endswitch;
end;

-- The sanitizer clamps POOL_FLOOR to PWR_LIMIT
function G(i : inst_t) : int_t;
begin
  return Min(Floor(i), inst[i].base);
end;

function Eff(i : inst_t) : int_t;
begin
  if inst[i].rejoin then
    return G(i);
  endif;
  return inst[i].base + inst[i].b - inst[i].lt;
end;

function Short(i : inst_t) : boolean;
begin
  return Eff(i) < G(i);
end;

function ActiveMaster(i : inst_t) : boolean;
begin
  return i = 0 & inst[0].enable;
end;

-- enabled or in drain
function Pooling(i : inst_t) : boolean;
begin
  return inst[i].enable | inst[i].b > 0 | inst[i].lt > 0;
end;

function AtBase(i : inst_t) : boolean;
begin
  return !inst[i].rejoin & inst[i].b = 0 & inst[i].lt = 0;
end;

function Next(i : inst_t) : inst_t;
begin
  return (i + 1) % N;
end;

function IssueDue() : boolean;
begin
  if !inst[0].enable then
    return false;
  endif;
  if issued then
    return inst[0].q > REGEN;
  endif;
  return inst[0].q > FIRST;
end;

-- The next tick must leave room for the rest of a round
function HopMayWait() : boolean;
begin
  return tok.age + 1 + tok.d1 + tok.d2 <= ROUND
       & tok.age + 1 + tok.d1 + 1 <= ROUND
       & tok.age + 1 + 2 <= ROUND;
end;

function Total() : int_t;
var s : int_t;
begin
  s := 0;
  for i : inst_t do
    s := s + Eff(i);
  endfor;
  if on_ring then
    s := s + tok.f;
  endif;
  return s;
end;

function Bases() : int_t;
var s : int_t;
begin
  s := 0;
  for i : inst_t do
    s := s + inst[i].base;
  endfor;
  return s;
end;

-- A rejoining instance can be short of a loan it forgot at its reset, when
-- it was short before the reset or its base was written below the loan since.
function Allowance() : int_t;
var s : int_t;
begin
  s := 0;
  for i : inst_t do
    if inst[i].rejoin & G(i) > inst[i].base - inst[i].forgot then
      s := s + G(i) - inst[i].base + inst[i].forgot;
    endif;
  endfor;
  return s;
end;

function Band() : int_t;
begin
  if BAND then return 2 * MARGIN; else return MARGIN; endif;
end;

-- Without MEASURE the choice stands for any measurement, with a surplus of at
-- least a step. With MEASURE it is V and K: IDLE has no measurement, WANTS is
-- bound and SURPLUS is not.
function Demand(i : inst_t; choice : demand_t) : demand_t;
begin
  if !MEASURE | choice = IDLE then
    return choice;
  endif;
  if choice = WANTS & inst[i].m + MARGIN >= Eff(i) then
    return WANTS;
  elsif inst[i].m + Band() < Eff(i) then
    return SURPLUS;
  endif;
  return IDLE;
end;

function Surplus(i : inst_t) : int_t;
begin
  if !MEASURE then
    return STEP;
  endif;
  return Eff(i) - Band() - inst[i].m;
end;

-- The arrival of a token at j starts a visit of an enabled instance
function Visits(j : inst_t) : boolean;
begin
  if ActiveMaster(j) then
    return issued & tok.epoch = epoch;
  elsif inst[j].rejoin then
    return inst[j].dropped & inst[j].enable
         & !(EPOCH_REJOIN & tok.epoch = inst[j].dep);
  endif;
  return inst[j].enable;
end;

-- MONITOR
-- Every instance must be back at its base within SETTLE ticks after the
-- token leaves the ring or an instance resets.
procedure Arm();
begin
  armed := true;
  calm := 0;
  for i : inst_t do
    inst[i].settled := AtBase(i);
  endfor;
end;

procedure Tidy();
begin
  for i : inst_t do
    if !(inst[i].rejoin | ActiveMaster(i) | inst[i].b > 0 | inst[i].lt > 0) then
      undefine inst[i].q;
    endif;
    if !inst[i].rejoin then
      undefine inst[i].dropped;
    endif;
    if !inst[i].rejoin | !EPOCH_REJOIN then
      undefine inst[i].dep;
    endif;
    if inst[i].lt = 0 then
      inst[i].asks := 0;
    endif;
    if inst[i].enable | inst[i].b = 0 then
      inst[i].stall := 0;
    endif;
    if !MEASURE then
      undefine inst[i].m;
      undefine inst[i].returned;
    endif;
  endfor;
  if !inst[0].enable then
    undefine issued;
  endif;
  if !on_ring then
    undefine tok;
  endif;

  -- a forgotten loan is gone once no loan is left
  if !on_ring & forall i : inst_t do inst[i].b = 0 endforall then
    for i : inst_t do
      inst[i].forgot := 0;
    endfor;
  endif;

  if armed then
    for i : inst_t do
      if AtBase(i) then
        inst[i].settled := true;
      endif;
    endfor;
    if forall i : inst_t do inst[i].settled endforall then
      armed := false;
    endif;
  endif;
  if !armed then
    undefine calm;
    for i : inst_t do
      undefine inst[i].settled;
    endfor;
  endif;
end;

-- VISIT
procedure TakeBack(i : inst_t; t : int_t);
var y : int_t;
    k : int_t;
    z : int_t;
begin
  y := Min(Min(STEP, t), tok.f);
  inst[i].lt := inst[i].lt - y;
  tok.f := tok.f - y;
  k := Min(inst[i].c, y);
  inst[i].c := inst[i].c - k;
  tok.r := tok.r - Min(k, tok.r);
  if RECALL then
    z := Min(t - y - inst[i].c, TOP - tok.r);
    if z > 0 then
      inst[i].c := inst[i].c + z;
      tok.r := tok.r + z;
    endif;
  endif;
end;

procedure Visit(i : inst_t; choice : demand_t);
var e : int_t;
    g : int_t;
    d : demand_t;
    x : int_t;
    k : int_t;
    u : int_t;
    lent_before : int_t;
begin
  e := Eff(i);
  lent_before := inst[i].lt;
  g := G(i);
  d := Demand(i, choice);
  assert inst[i].c <= tok.r "claim not carried by the token";

  -- a lender asking for its budget must get it within REPAY visits
  if inst[i].lt > 0 & (!inst[i].enable | d = WANTS | e < g) then
    assert inst[i].asks < REPAY "lender asking for its budget is never repaid";
    inst[i].asks := inst[i].asks + 1;
  else
    inst[i].asks := 0;
  endif;

  -- with a steady measurement, what was returned is not wanted back
  if MEASURE then
    assert !(inst[i].returned & inst[i].enable & inst[i].lt = 0 & d = WANTS)
      "instance wants back what it returned";
    inst[i].returned := false;
  endif;

  if !inst[i].enable & inst[i].b > 0 then
    -- drain, borrowed
    x := Min(Min(STEP, inst[i].b), TOP - tok.f);
    if x > 0 then
      inst[i].b := inst[i].b - x;
      tok.f := tok.f + x;
      inst[i].stall := 0;
    else
      assert inst[i].stall < STALLS "draining borrower never hands back";
      inst[i].stall := inst[i].stall + 1;
    endif;
  elsif !inst[i].enable & inst[i].lt > 0 then
    -- drain, lent
    TakeBack(i, inst[i].lt);
  elsif inst[i].b > 0 & tok.r > tok.f then
    -- pay a recall
    x := Min(Min(STEP, inst[i].b), tok.r - tok.f);
    inst[i].b := inst[i].b - x;
    tok.f := tok.f + x;
  elsif inst[i].lt = 0 & d = SURPLUS then
    -- return and lend
    if !KEEP then
      u := TOP;
    elsif RETURN_CAP then
      u := Min(TOP, Max(HIGH, tok.f + inst[i].b));
    elsif inst[i].b = 0 then
      u := HIGH;
    else
      u := TOP;
    endif;
    x := Min(Min(Min(STEP, Surplus(i)), e - g), u - tok.f);
    if x > 0 then
      tok.f := tok.f + x;
      k := Min(x, inst[i].b);
      inst[i].b := inst[i].b - k;
      inst[i].lt := inst[i].lt + x - k;
      if MEASURE then
        inst[i].returned := true;
      endif;
    endif;
  elsif inst[i].lt = 0 & d = WANTS & (tok.r <= tok.f | !COVERED) then
    -- borrow
    if COVERED then
      x := Min(Min(STEP, tok.f - tok.r), MAX_BORROW - inst[i].b);
    else
      x := Min(Min(STEP, tok.f), MAX_BORROW - inst[i].b);
    endif;
    if x > 0 then
      inst[i].b := inst[i].b + x;
      tok.f := tok.f - x;
    endif;
  elsif KEEP & inst[i].lt > 0 & d != WANTS & e >= g then
    -- keep: drop the claim, then take back above H or lend up to it
    tok.r := tok.r - Min(inst[i].c, tok.r);
    inst[i].c := 0;
    if tok.f > Max(HIGH, tok.r) then
      x := Min(Min(STEP, inst[i].lt), tok.f - Max(HIGH, tok.r));
      inst[i].lt := inst[i].lt - x;
      tok.f := tok.f - x;
    elsif d = SURPLUS then
      x := Min(Min(Min(STEP, Surplus(i)), e - g), HIGH - tok.f);
      if x > 0 then
        inst[i].lt := inst[i].lt + x;
        tok.f := tok.f + x;
      endif;
    endif;
  elsif !KEEP & inst[i].lt > 0 & d = SURPLUS & e >= g then
    -- lend more, the row before Keep, with no take-back
    x := Min(Min(Min(STEP, Surplus(i)), e - g), TOP - tok.f);
    if x > 0 then
      inst[i].lt := inst[i].lt + x;
      tok.f := tok.f + x;
    endif;
    tok.r := tok.r - Min(inst[i].c, tok.r);
    inst[i].c := 0;
  elsif inst[i].lt > 0 & (d = WANTS | e < g) then
    -- recall
    if d = WANTS then
      TakeBack(i, inst[i].lt);
    else
      TakeBack(i, Min(inst[i].lt, g - e));
    endif;
  endif;

  if KEEP & inst[i].lt > lent_before then
    assert tok.f <= HIGH "own budget lent past H";
  endif;
end;

procedure Pass(j : inst_t);
begin
  tok.pos := j;
  tok.d2 := tok.d1;
  tok.d1 := tok.age;
  tok.age := 0;
end;

procedure Take(j : inst_t; d : demand_t);
begin
  inst[j].q := 0;
  Visit(j, d);
  Pass(j);
end;

procedure Drop();
begin
  on_ring := false;
  Arm();
end;

-- The instance is at its base when it leaves rejoin, even if its visit lends at once
procedure Leave(j : inst_t);
begin
  inst[j].rejoin := false;
  if armed then
    inst[j].settled := true;
  endif;
end;

-- START
-- The master has just issued the first token, and every instance is enabled.
-- With MEASURE each instance starts with its own measurement, which then holds.
ruleset m0 : meas_t; m1 : meas_t; m2 : meas_t do
startstate "token issued"
begin
  for i : inst_t do
    inst[i].enable := true;
    inst[i].rejoin := false;
    inst[i].base := Base(i);
    inst[i].b := 0;
    inst[i].lt := 0;
    inst[i].c := 0;
    inst[i].asks := 0;
    inst[i].forgot := 0;
    inst[i].stall := 0;
    inst[i].returned := false;
  endfor;
  inst[0].m := m0;
  inst[1].m := m1;
  inst[2].m := m2;
  inst[0].q := 0;
  epoch := 1;
  issued := true;
  on_ring := true;
  tok.pos := 0;
  tok.age := 0;
  tok.d1 := 0;
  tok.d2 := 0;
  tok.f := 0;
  tok.r := 0;
  tok.epoch := 1;
  losses := LOSSES;
  resets := RESETS;
  disables := DISABLES;
  writes := WRITES;
  armed := false;
  Tidy();
end;
endruleset;

-- TOKEN
ruleset d : demand_t do
rule "token arrives"
  on_ring & tok.age >= 1 & (d = IDLE | Visits(Next(tok.pos)))
==>
var j : inst_t;
begin
  j := Next(tok.pos);
  if ActiveMaster(j) then
    if issued & tok.epoch = epoch then
      Take(j, d);
    else
      assert !issued "token of an old epoch reached the master";
      Drop();
    endif;
  elsif inst[j].rejoin then
    if !inst[j].dropped then
      inst[j].dropped := true;
      if EPOCH_REJOIN then
        inst[j].dep := tok.epoch;
      endif;
      inst[j].q := 0;
      Drop();
    elsif EPOCH_REJOIN & tok.epoch = inst[j].dep then
      Pass(j);
    else
      Leave(j);
      if inst[j].enable then
        Take(j, d);
      else
        Pass(j);
      endif;
    endif;
  elsif Pooling(j) then
    Take(j, d);
  else
    Pass(j);
  endif;
  Tidy();
end;

rule "master issues"
  IssueDue()
==>
begin
  assert !on_ring "master issued a second token";
  if inst[0].rejoin then
    Leave(0);
  endif;
  epoch := (epoch + 1) % EPOCHS;
  issued := true;
  on_ring := true;
  tok.pos := 0;
  tok.age := 0;
  tok.d1 := 0;
  tok.d2 := 0;
  tok.f := 0;
  tok.r := 0;
  tok.epoch := epoch;
  inst[0].q := 0;
  Visit(0, d);
  Tidy();
end;
endruleset;

-- TIME
-- Leases and rejoin timeouts act on the tick, arrivals between ticks. q counts
-- the ticks since the token, reset or write, so it is the idle counter Q plus
-- one, and Q >= X is q > X.
rule "tick"
  !IssueDue() & !(on_ring & !HopMayWait())
==>
begin
  for i : inst_t do
    if !isundefined(inst[i].q) then
      if inst[i].q < QMAX then
        inst[i].q := inst[i].q + 1;
      endif;
      if !inst[i].rejoin & Pooling(i) then
        if inst[i].q > LEASE & inst[i].b > 0 then
          inst[i].b := 0;
          if MEASURE then
            inst[i].returned := false;
          endif;
        endif;
        if inst[i].q > RESTORE & inst[i].lt > 0 then
          inst[i].lt := 0;
          inst[i].c := 0;
        endif;
      endif;
      if inst[i].rejoin & !ActiveMaster(i) & !EPOCH_REJOIN & inst[i].q > REJOIN_WAIT then
        Leave(i);
      endif;
    endif;
  endfor;
  if on_ring then
    tok.age := tok.age + 1;
  endif;
  if armed then
    assert calm < SETTLE "instance not back at its base in time";
    calm := calm + 1;
  endif;
  Tidy();
end;

-- ENVIRONMENT
rule "token lost"
  on_ring & losses > 0
==>
begin
  losses := losses - 1;
  Drop();
  Tidy();
end;

-- kill: the token is in the pipeline of the instance or reaches it in reset
ruleset i : inst_t; kill : boolean do
rule "reset"
  resets > 0 & (!kill | (on_ring & (tok.pos = i | Next(tok.pos) = i)))
==>
begin
  resets := resets - 1;
  inst[i].forgot := inst[i].forgot + inst[i].lt;
  inst[i].b := 0;
  inst[i].lt := 0;
  inst[i].c := 0;
  inst[i].asks := 0;
  if MEASURE then
    inst[i].returned := false;
  endif;
  inst[i].q := 0;
  inst[i].rejoin := REJOIN;
  if REJOIN then
    inst[i].dropped := false;
  endif;
  if i = 0 then
    epoch := 0;
    issued := false;
  endif;
  if kill then
    on_ring := false;
  endif;
  if REJOIN | kill then
    Arm();
  elsif armed then
    calm := 0;
  endif;
  Tidy();
end;
endruleset;

ruleset i : inst_t do
rule "pooling disabled"
  inst[i].enable & disables > 0
==>
begin
  disables := disables - 1;
  inst[i].enable := false;
  if !DRAIN then
    inst[i].b := 0;
    inst[i].lt := 0;
    inst[i].c := 0;
  endif;
  if armed then
    calm := 0;
  endif;
  Tidy();
end;

-- Enabling clears the idle counter, and makes the master drop tokens until
-- it issues its own. In drain the counter is kept, because clearing it would
-- give a borrower a new lease on a loan whose lender restores on the old one.
rule "pooling enabled"
  !inst[i].enable
==>
begin
  if !(DRAIN_KEEPS_Q & Pooling(i)) then
    inst[i].q := 0;
  endif;
  inst[i].enable := true;
  if i = 0 then
    issued := false;
  endif;
  if armed then
    calm := 0;
  endif;
  Tidy();
end;
endruleset;

ruleset i : inst_t; v : base_t do
rule "base written"
  writes > 0 & v != inst[i].base
==>
begin
  writes := writes - 1;
  inst[i].base := v;
  if MEASURE then
    inst[i].returned := false;
  endif;
  Tidy();
end;
endruleset;

-- PROPERTIES
invariant "conservation sum exceeded"
  Total() <= Bases() + Allowance();

invariant "token above 8191"
  !on_ring | (tok.f <= TOP & tok.r <= TOP);

invariant "claim above the lent budget"
  forall i : inst_t do inst[i].c <= inst[i].lt endforall;

invariant "borrowed and lent together"
  forall i : inst_t do !(inst[i].b > 0 & inst[i].lt > 0) endforall;

invariant "effective limit above base plus max borrow"
  forall i : inst_t do Eff(i) <= inst[i].base + MAX_BORROW endforall;

-- Each cover holds trivially in a run without the events it needs. A held
-- measurement keeps every lender two margins above it, so with MEASURE the
-- token is never full and no lender is short.
cover "recall amount raised"
  !RECALL | (on_ring & tok.r > 0);

cover "recall amount partly paid"
  !RECALL | (on_ring & tok.r > 0 & tok.f > 0);

cover "lender short after a base write"
  WRITES = 0 | MEASURE | exists i : inst_t do !inst[i].rejoin & Short(i) endexists;

cover "effective limit negative"
  WRITES = 0 | MEASURE | exists i : inst_t do Eff(i) < 0 endexists;

cover "token full"
  MEASURE | (on_ring & tok.f = TOP);

cover "token above H with a lender"
  MEASURE
  | (on_ring & tok.f > HIGH & exists i : inst_t do inst[i].enable & inst[i].lt > 0 endexists);

cover "token full while a borrower drains"
  DISABLES = 0 | MEASURE
  | (on_ring & tok.f = TOP & exists i : inst_t do !inst[i].enable & inst[i].b > 0 endexists);

cover "instance returned with a steady measurement"
  !MEASURE | exists i : inst_t do inst[i].enable & inst[i].returned endexists;

cover "trip at its bound"
  on_ring & tok.age + tok.d1 + tok.d2 = ROUND;

cover "drain with a loan"
  DISABLES = 0 | exists i : inst_t do !inst[i].enable & Pooling(i) endexists;

cover "loan held with no token on the ring"
  LOSSES + RESETS + DISABLES = 0 | (!on_ring & exists i : inst_t do inst[i].b > 0 endexists);

cover "lent budget held after every lease"
  LOSSES + RESETS + DISABLES = 0
  | (!on_ring & forall i : inst_t do inst[i].b = 0 endforall
     & exists i : inst_t do inst[i].lt > 0 endexists);

cover "master waits for its first issue"
  RESETS + DISABLES = 0 | (inst[0].enable & !issued & !on_ring);

cover "first token after reset dropped"
  RESETS = 0 | !REJOIN
  | exists i : inst_t do inst[i].rejoin & inst[i].dropped & !ActiveMaster(i) endexists;

cover "token on the ring after the drop"
  RESETS = 0 | !REJOIN
  | (on_ring & exists i : inst_t do
       inst[i].rejoin & inst[i].dropped & !ActiveMaster(i) endexists);

cover "rejoin timeout due"
  RESETS = 0 | !REJOIN | EPOCH_REJOIN
  | exists i : inst_t do
      inst[i].rejoin & !ActiveMaster(i) & inst[i].q = REJOIN_WAIT endexists;

cover "sum over the bases while an instance rejoins"
  RESETS = 0 | WRITES = 0 | !REJOIN | Total() > Bases();
