-- =============================================================================
-- ownership.m : bank ownership, tickets, capture hand-over and abort
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------

const
  NUM_GROUP    : 2;      -- group 0 is the packet group of the capture channel
  NUM_BANK     : 2;      -- the last bank is the capture ring
  NUM_UNIT     : 2;
  QUEUE_DEPTH  : 2;
  MAX_TICKETS  : 2;      -- outstanding tickets at which an issue retries
  ABORT_GROUP  : 0;      -- the one group that is aborted
  MAX_ABORTS   : 1;

  -- Abort of g returns the banks whose final pending owner is g, after the
  -- ownership operations g ticketed before the abort. False gives the earlier
  -- rule: return banks currently owned by g and drop g's pending operations.
  FIX_ABORT_ORDER : true;

  -- Serve a claim or give toward an aborted group as a release to home, and
  -- serve gives and releases of an aborted group without the owner check.
  -- False keeps the owner tag with its old epoch instead.
  CONVERT_STALE : true;

  -- The return of a bank that the victim owns at the first step of its abort
  -- takes the bank's next ticket in that step, and when served sends the
  -- bank home only if the victim still owns it under its old epoch. False
  -- returns it whatever the owner is by then.
  RETURN_CHECK : true;

  -- A trigger hands the ring over only when the channel owns it with no
  -- ticket outstanding, a return owed included, and is held otherwise.
  -- False hands it over whenever the channel owns it.
  HAND_QUIET : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  group_t  : 0..NUM_GROUP-1;
  bank_t   : 0..NUM_BANK-1;
  unit_t   : scalarset(NUM_UNIT);
  qslot_t  : 0..QUEUE_DEPTH-1;
  ticket_t : 0..MAX_TICKETS;        -- position behind the serving ticket
  epoch_t  : 0..MAX_ABORTS;
  count_t  : 0..MAX_TICKETS+1;

  -- Owner tag: a group with the epoch it was handed the bank in, FREE or CAP
  tag_kind_t : enum { T_FREE, T_CAP, T_GROUP };
  tag_t : record
    kind  : tag_kind_t;
    group : group_t;
    epoch : epoch_t;
  end;

  op_kind_t : enum { OP_NONE, OP_JOB, OP_CLAIM, OP_GIVE, OP_RELEASE, OP_RETURN };
  op_t : record
    kind   : op_kind_t;
    void   : boolean;
    group  : group_t;        -- issuer
    epoch  : epoch_t;        -- issuer epoch
    target : group_t;        -- receiver of a give
    tepoch : epoch_t;        -- receiver epoch at issue
  end;

  bank_state_t : record
    owner   : tag_t;
    pending : tag_t;         -- owner after every pending operation
    home    : tag_kind_t;
    count   : count_t;
    op      : array [ticket_t] of op_t;
    busy    : boolean;       -- a stream port is connected
  end;

  job_t : record
    valid  : boolean;
    group  : group_t;
    epoch  : epoch_t;
    uses   : array [bank_t] of boolean;
    ticket : array [bank_t] of ticket_t;
  end;

  unit_state_t : record
    queue   : array [qslot_t] of job_t;     -- slot 0 is the oldest
    running : job_t;
  end;

  abort_step_t : enum { A_IDLE, A_DRAIN, A_RETURN, A_RESTART };

  group_state_t : record
    epoch       : epoch_t;
    parked      : boolean;
    kill        : boolean;
    outstanding : 0..NUM_UNIT*(QUEUE_DEPTH+2);
    armed       : boolean;       -- deadline
    aborts      : 0..MAX_ABORTS;
  end;

var
  bank    : array [bank_t] of bank_state_t;
  unit    : array [unit_t] of unit_state_t;
  grp     : array [group_t] of group_state_t;
  step    : abort_step_t;
  victim  : group_t;
  request : array [group_t] of record valid : boolean; epoch : epoch_t; end;
  capture : record armed : boolean; held : boolean; end;
  draining : boolean;        -- no new work, so everything outstanding must finish
  tick     : boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function ring() : bank_t;
begin
  return NUM_BANK-1;
end;

function is_group(t : tag_t; g : group_t) : boolean;
begin
  return t.kind = T_GROUP & t.group = g;
end;

function owns(t : tag_t; g : group_t; e : epoch_t) : boolean;
begin
  return t.kind = T_GROUP & t.group = g & t.epoch = e;
end;

procedure set_home(var t : tag_t; home : tag_kind_t);
begin
  t.kind := home;
  undefine t.group;
  undefine t.epoch;
end;

procedure set_group(var t : tag_t; g : group_t; e : epoch_t);
begin
  t.kind := T_GROUP;
  t.group := g;
  t.epoch := e;
end;

procedure clear_op(var o : op_t);
begin
  o.kind := OP_NONE;
  undefine o.void;
  undefine o.group;
  undefine o.epoch;
  undefine o.target;
  undefine o.tepoch;
end;

procedure clear_job(var j : job_t);
begin
  j.valid := false;
  undefine j.group;
  undefine j.epoch;
  for b : bank_t do
    undefine j.uses[b];
    undefine j.ticket[b];
  end;
end;

-- Take the next ticket of bank b for an operation. Tickets are held relative
-- to the serving count, so serving shifts them all down by one.
procedure take_ticket(b : bank_t; o : op_t);
begin
  assert bank[b].count <= MAX_TICKETS "ticket count past its bound";
  bank[b].op[bank[b].count] := o;
  bank[b].count := bank[b].count + 1;
end;

procedure shift_job(var j : job_t; b : bank_t);
begin
  if j.valid then
    if j.uses[b] & j.ticket[b] > 0 then
      j.ticket[b] := j.ticket[b] - 1;
    end;
  end;
end;

procedure serve_next(b : bank_t);
begin
  for t : ticket_t do
    if t < MAX_TICKETS then
      bank[b].op[t] := bank[b].op[t+1];
    end;
  end;
  clear_op(bank[b].op[MAX_TICKETS]);
  bank[b].count := bank[b].count - 1;
  for u : unit_t do
    for q : qslot_t do shift_job(unit[u].queue[q], b); end;
    shift_job(unit[u].running, b);
  end;
end;

-- Mark the tickets of a job that will never start
procedure void_job(j : job_t);
begin
  for b : bank_t do
    if j.uses[b] then
      assert bank[b].op[j.ticket[b]].kind = OP_JOB
           & bank[b].op[j.ticket[b]].group = j.group
           & !bank[b].op[j.ticket[b]].void "voided ticket is not this job";
      bank[b].op[j.ticket[b]].void := true;
    end;
  end;
end;

function queue_count(u : unit_t) : 0..QUEUE_DEPTH;
var n : 0..QUEUE_DEPTH;
begin
  n := 0;
  for q : qslot_t do
    if unit[u].queue[q].valid then n := n + 1; end;
  end;
  return n;
end;

function tickets_served(j : job_t) : boolean;
begin
  for b : bank_t do
    if j.uses[b] & j.ticket[b] != 0 then
      return false;
    end;
  end;
  return true;
end;

-- Jobs of g still held by a unit, completions included
function jobs_of(g : group_t) : boolean;
begin
  for u : unit_t do
    for q : qslot_t do
      if unit[u].queue[q].valid & unit[u].queue[q].group = g then return true; end;
    end;
    if unit[u].running.valid & unit[u].running.group = g then return true; end;
  end;
  return false;
end;

-- Current-epoch jobs of g, which the outstanding count must equal
function live_jobs(g : group_t) : 0..NUM_UNIT*(QUEUE_DEPTH+2);
var n : 0..NUM_UNIT*(QUEUE_DEPTH+2);
begin
  n := 0;
  for u : unit_t do
    for q : qslot_t do
      if unit[u].queue[q].valid & unit[u].queue[q].group = g
         & unit[u].queue[q].epoch = grp[g].epoch then n := n + 1; end;
    end;
    if unit[u].running.valid & unit[u].running.group = g
       & unit[u].running.epoch = grp[g].epoch then n := n + 1; end;
  end;
  return n;
end;

-- Remove queue slot q and close the gap, keeping the order
procedure queue_remove(u : unit_t; q : qslot_t);
begin
  for k : qslot_t do
    if k >= q & k < QUEUE_DEPTH-1 then
      unit[u].queue[k] := unit[u].queue[k+1];
    end;
  end;
  clear_job(unit[u].queue[QUEUE_DEPTH-1]);
end;

-- Hand the ring from the channel to its packet group on a trigger
procedure hand_ring();
begin
  assert bank[ring()].count = 0 "ring handed over with tickets outstanding";
  assert bank[ring()].pending.kind = T_CAP "ring pending owner is not the channel";
  set_group(bank[ring()].owner, 0, grp[0].epoch);
  bank[ring()].pending := bank[ring()].owner;
  grp[0].armed := true;
  capture.held := false;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  for b : bank_t do
    if b = ring() then
      bank[b].home := T_CAP;
    else
      bank[b].home := T_FREE;
    end;
    set_home(bank[b].owner, bank[b].home);
    set_home(bank[b].pending, bank[b].home);
    bank[b].count := 0;
    bank[b].busy := false;
    for t : ticket_t do clear_op(bank[b].op[t]); end;
  end;
  for u : unit_t do
    for q : qslot_t do clear_job(unit[u].queue[q]); end;
    clear_job(unit[u].running);
  end;
  for g : group_t do
    grp[g].epoch := 0;
    grp[g].parked := false;
    grp[g].kill := false;
    grp[g].outstanding := 0;
    grp[g].armed := false;
    grp[g].aborts := 0;
    request[g].valid := false;
    undefine request[g].epoch;
  end;
  step := A_IDLE;
  undefine victim;
  capture.armed := true;
  capture.held := false;
  draining := false;
  tick := false;
end;

-- -----------------------------------------------------------------------------
-- Controller issue
-- -----------------------------------------------------------------------------

ruleset g : group_t; u : unit_t; first : bank_t; second : bank_t do
  rule "issue job"
    !draining & !grp[g].parked
    & queue_count(u) < QUEUE_DEPTH
    & first <= second
    & is_group(bank[first].pending, g) & bank[first].count < MAX_TICKETS
    & is_group(bank[second].pending, g) & bank[second].count < MAX_TICKETS
  ==>
  var j : job_t; o : op_t; q : qslot_t;
  begin
    j.valid := true;
    j.group := g;
    j.epoch := grp[g].epoch;
    clear_op(o);
    o.kind := OP_JOB;
    o.void := false;
    o.group := g;
    o.epoch := grp[g].epoch;
    for b : bank_t do
      j.uses[b] := (b = first | b = second);
      if j.uses[b] then
        j.ticket[b] := bank[b].count;
        take_ticket(b, o);
      else
        undefine j.ticket[b];
      end;
    end;
    q := queue_count(u);
    unit[u].queue[q] := j;
    grp[g].outstanding := grp[g].outstanding + 1;
  end;
end;

ruleset g : group_t; b : bank_t do
  rule "claim"
    !draining & !grp[g].parked
    & bank[b].pending.kind = T_FREE & bank[b].count < MAX_TICKETS
  ==>
  var o : op_t;
  begin
    clear_op(o);
    o.kind := OP_CLAIM;
    o.void := false;
    o.group := g;
    o.epoch := grp[g].epoch;
    take_ticket(b, o);
    set_group(bank[b].pending, g, grp[g].epoch);
  end;

  rule "release"
    !draining & !grp[g].parked
    & is_group(bank[b].pending, g) & bank[b].count < MAX_TICKETS
  ==>
  var o : op_t;
  begin
    clear_op(o);
    o.kind := OP_RELEASE;
    o.void := false;
    o.group := g;
    o.epoch := grp[g].epoch;
    take_ticket(b, o);
    set_home(bank[b].pending, bank[b].home);
  end;

  -- A scalar access needs the current owner, so a pending hand-over waits
  rule "scalar access"
    !grp[g].parked & owns(bank[b].owner, g, grp[g].epoch)
  ==>
  begin
    for u : unit_t do
      assert !(unit[u].running.valid & unit[u].running.uses[b]
               & unit[u].running.group != g) "scalar access meets another group's job";
    end;
  end;
end;

ruleset g : group_t; h : group_t; b : bank_t do
  rule "give"
    !draining & !grp[g].parked & g != h
    & is_group(bank[b].pending, g) & bank[b].count < MAX_TICKETS
  ==>
  var o : op_t;
  begin
    clear_op(o);
    o.kind := OP_GIVE;
    o.void := false;
    o.group := g;
    o.epoch := grp[g].epoch;
    o.target := h;
    o.tepoch := grp[h].epoch;
    if CONVERT_STALE & step != A_IDLE & victim = h then
      -- A give toward a group under kill is served as a release, as if it
      -- had been served just before the kill
      cover "give toward a group under kill" true;
      o.tepoch := grp[h].epoch - 1;
      take_ticket(b, o);
      set_home(bank[b].pending, bank[b].home);
    else
      take_ticket(b, o);
      set_group(bank[b].pending, h, grp[h].epoch);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Units
-- -----------------------------------------------------------------------------

ruleset u : unit_t; q : qslot_t do
  -- Any job whose tickets are all served, keeping issue order within a group
  rule "start"
    !unit[u].running.valid
    & unit[u].queue[q].valid
    & !grp[unit[u].queue[q].group].kill
    & tickets_served(unit[u].queue[q])
    & !exists k : qslot_t do
         k < q & unit[u].queue[k].valid
         & unit[u].queue[k].group = unit[u].queue[q].group end
  ==>
  var j : job_t;
  begin
    j := unit[u].queue[q];
    for b : bank_t do
      if j.uses[b] then
        assert !bank[b].busy "bank connected to two ports";
        assert bank[b].op[j.ticket[b]].kind = OP_JOB
             & bank[b].op[j.ticket[b]].group = j.group
             & !bank[b].op[j.ticket[b]].void "started on a ticket that is not its own";
        bank[b].busy := true;
      end;
    end;
    unit[u].running := j;
    queue_remove(u, q);
  end;

  rule "drop queued job"
    unit[u].queue[q].valid & grp[unit[u].queue[q].group].kill
  ==>
  begin
    void_job(unit[u].queue[q]);
    queue_remove(u, q);
  end;
end;

ruleset u : unit_t do
  rule "stream access"
    unit[u].running.valid
  ==>
  begin
    for b : bank_t do
      if unit[u].running.uses[b] then
        assert owns(bank[b].owner, unit[u].running.group, unit[u].running.epoch)
          "stream access to a bank its group does not own";
      end;
    end;
  end;

  -- A job completes, or under kill is stopped with its remaining writes
  -- squashed. Either way its completion advances every bank it holds, and
  -- a completion of an old epoch leaves the outstanding count alone.
  rule "complete"
    unit[u].running.valid
  ==>
  var j : job_t;
  begin
    j := unit[u].running;
    clear_job(unit[u].running);
    for b : bank_t do
      if j.uses[b] then
        bank[b].busy := false;
        assert j.ticket[b] = 0 "completion of a job that is not served";
        assert bank[b].op[0].kind = OP_JOB
             & bank[b].op[0].group = j.group
             & !bank[b].op[0].void "completion meets a foreign ticket";
        serve_next(b);
      end;
    end;
    cover "completion of an old epoch discarded" j.epoch != grp[j.group].epoch;
    if j.epoch = grp[j.group].epoch then
      assert grp[j.group].outstanding > 0 "outstanding count underflow";
      grp[j.group].outstanding := grp[j.group].outstanding - 1;
    end;
  end;

  -- A bounds fault or error response of the running job requests an abort
  -- with the job's epoch, which may already be stale.
  rule "job fault"
    !draining & unit[u].running.valid
    & unit[u].running.group = ABORT_GROUP & !request[ABORT_GROUP].valid
    & (grp[ABORT_GROUP].aborts < MAX_ABORTS
       | unit[u].running.epoch != grp[ABORT_GROUP].epoch)
  ==>
  begin
    request[unit[u].running.group].valid := true;
    request[unit[u].running.group].epoch := unit[u].running.epoch;
  end;
end;

-- -----------------------------------------------------------------------------
-- Banks serve ownership operations and skip void tickets
-- -----------------------------------------------------------------------------

ruleset b : bank_t do
  rule "skip void ticket"
    bank[b].count > 0
    & bank[b].op[0].kind = OP_JOB
    & bank[b].op[0].void
  ==>
  begin
    cover "void ticket skipped" true;
    serve_next(b);
  end;

  rule "serve ownership operation"
    bank[b].count > 0
    & bank[b].op[0].kind != OP_JOB
  ==>
  var o : op_t;
  begin
    o := bank[b].op[0];
    assert !bank[b].busy "ownership changes under a connected job";
    if o.kind = OP_CLAIM then
      assert bank[b].owner.kind = T_FREE "claim served on a bank that is not free";
      cover "claim of an aborted group served" o.epoch != grp[o.group].epoch;
      if (!FIX_ABORT_ORDER | CONVERT_STALE) & o.epoch != grp[o.group].epoch then
        set_home(bank[b].owner, bank[b].home);
      else
        set_group(bank[b].owner, o.group, o.epoch);
      end;
    elsif o.kind = OP_GIVE then
      assert owns(bank[b].owner, o.group, o.epoch)
             | (CONVERT_STALE & o.epoch != grp[o.group].epoch & bank[b].owner.kind != T_GROUP)
        "give served by a group that does not own the bank";
      cover "give by an aborted group served" o.epoch != grp[o.group].epoch;
      cover "give toward an aborted group served" o.tepoch != grp[o.target].epoch;
      if (!FIX_ABORT_ORDER | CONVERT_STALE) & o.tepoch != grp[o.target].epoch then
        set_home(bank[b].owner, bank[b].home);
      else
        set_group(bank[b].owner, o.target, o.tepoch);
      end;
    elsif o.kind = OP_RELEASE then
      assert owns(bank[b].owner, o.group, o.epoch)
             | (CONVERT_STALE & o.epoch != grp[o.group].epoch & bank[b].owner.kind != T_GROUP)
        "release served by a group that does not own the bank";
      set_home(bank[b].owner, bank[b].home);
    elsif o.kind = OP_RETURN then
      if owns(bank[b].owner, o.group, o.epoch) then
        cover "abort return served" true;
        set_home(bank[b].owner, bank[b].home);
      else
        cover "abort return skipped, the owner moved on" true;
        assert RETURN_CHECK | bank[b].owner.kind != T_GROUP
          "abort return takes a bank from another group";
        if !RETURN_CHECK then
          set_home(bank[b].owner, bank[b].home);
        end;
      end;
    end;
    serve_next(b);
  end;
end;

-- -----------------------------------------------------------------------------
-- Capture channel
-- -----------------------------------------------------------------------------

function ring_back() : boolean;
begin
  return bank[ring()].owner.kind = T_CAP & (!HAND_QUIET | bank[ring()].count = 0);
end;

rule "trigger"
  !draining & capture.armed & !capture.held
==>
begin
  if ring_back() then
    hand_ring();
  else
    capture.held := true;
  end;
end;

rule "held trigger posted"
  capture.armed & capture.held & ring_back()
==>
begin
  cover "held trigger posted" true;
  hand_ring();
end;

rule "capture write"
  capture.armed & bank[ring()].owner.kind = T_CAP
==>
begin
  assert !bank[ring()].busy "capture write into a connected ring";
end;

-- -----------------------------------------------------------------------------
-- Abort sequencer
-- -----------------------------------------------------------------------------

ruleset g : group_t do
  rule "abort request"
    !draining & g = ABORT_GROUP & !request[g].valid & grp[g].aborts < MAX_ABORTS
  ==>
  begin
    request[g].valid := true;
    request[g].epoch := grp[g].epoch;
  end;

  rule "stale or duplicate request ignored"
    request[g].valid
    & (request[g].epoch != grp[g].epoch | (step != A_IDLE & victim = g))
  ==>
  begin
    cover "stale abort request ignored" true;
    request[g].valid := false;
    undefine request[g].epoch;
  end;

  -- First cycle: disarm, advance the epoch, park, assert kill
  rule "abort accepted"
    step = A_IDLE & request[g].valid & request[g].epoch = grp[g].epoch
  ==>
  var o : op_t;
  begin
    -- Design rule: a bank that g owns now owes a return behind the tickets
    -- already issued, and every operation toward g will be served as a
    -- release, so no bank's pending owner stays g
    if FIX_ABORT_ORDER & CONVERT_STALE then
      for b : bank_t do
        if is_group(bank[b].owner, g) & bank[b].owner.epoch = grp[g].epoch then
          clear_op(o);
          o.kind := OP_RETURN;
          o.void := false;
          o.group := g;
          o.epoch := grp[g].epoch;
          take_ticket(b, o);
        end;
        if is_group(bank[b].pending, g) then
          set_home(bank[b].pending, bank[b].home);
        end;
      end;
    end;
    request[g].valid := false;
    undefine request[g].epoch;
    victim := g;
    step := A_DRAIN;
    grp[g].armed := false;
    grp[g].epoch := grp[g].epoch + 1;
    grp[g].aborts := grp[g].aborts + 1;
    grp[g].parked := true;
    grp[g].kill := true;
    if g = 0 then
      capture.armed := false;
    end;
  end;
end;

-- Units have dropped or stopped every job of the victim
rule "abort drained"
  step = A_DRAIN & !jobs_of(victim)
==>
var o : op_t;
begin
  step := A_RETURN;
  for b : bank_t do
    if FIX_ABORT_ORDER & CONVERT_STALE then
      -- Returns were ticketed in the first step
    elsif FIX_ABORT_ORDER then
      -- Operations already ticketed keep their order, and a bank whose final
      -- pending owner is the old epoch of the victim gets a return after
      -- them. A give toward the victim issued during the abort carries the
      -- new epoch and stands. The return may pass the ticket bound by one.
      if is_group(bank[b].pending, victim)
         & bank[b].pending.epoch != grp[victim].epoch then
        clear_op(o);
        o.kind := OP_RETURN;
        o.void := false;
        o.group := victim;
        o.epoch := bank[b].pending.epoch;
        take_ticket(b, o);
        set_home(bank[b].pending, bank[b].home);
      end;
    else
      -- Earlier rule: banks that the victim owns now go home at once, and
      -- operations toward it turn into releases when served.
      if is_group(bank[b].owner, victim)
         & bank[b].owner.epoch != grp[victim].epoch then
        set_home(bank[b].owner, bank[b].home);
      end;
      if is_group(bank[b].pending, victim)
         & bank[b].pending.epoch != grp[victim].epoch then
        set_home(bank[b].pending, bank[b].home);
      end;
    end;
  end;
end;

rule "abort restart"
  step = A_RETURN
==>
begin
  grp[victim].outstanding := 0;
  grp[victim].parked := false;
  grp[victim].kill := false;
  if victim = 0 then
    capture.armed := true;
  end;
  step := A_IDLE;
  undefine victim;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

-- The pending tag of the victim is only brought home once its jobs are
-- drained, so it may disagree until then.
invariant "pending owner follows the ticketed operations"
  forall b : bank_t do
    bank[b].count = 0
    -> (bank[b].pending = bank[b].owner
        | (step = A_DRAIN & is_group(bank[b].pending, victim)))
  end;

invariant "outstanding count equals live jobs"
  forall g : group_t do
    (step = A_IDLE | victim != g) -> grp[g].outstanding = live_jobs(g)
  end;

invariant "aborted group holds no armed deadline"
  step != A_IDLE -> !grp[victim].armed;

-- -----------------------------------------------------------------------------
-- Progress
-- -----------------------------------------------------------------------------

-- From any state the model may stop taking new work. Everything outstanding
-- must then finish, or the checker reports a deadlock because only rules that
-- change nothing remain enabled.
rule "start drain"
  !draining
==>
begin
  draining := true;
end;

rule "drained"
  draining & step = A_IDLE
  & (forall b : bank_t do bank[b].count = 0 end)
  & (forall g : group_t do !request[g].valid end)
  & (forall u : unit_t do !unit[u].running.valid
       & forall q : qslot_t do !unit[u].queue[q].valid end end)
==>
begin
  tick := !tick;
end;
