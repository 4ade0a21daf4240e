-- =============================================================================
-- issue_pipeline.m : issue to start, cycle by cycle, with fast start
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------

const
  NUM_GROUP   : 2;
  NUM_BANK    : 2;
  NUM_UNIT    : 2;
  QUEUE_DEPTH : 1;
  MAX_TICKETS : 2;
  ABORT_GROUP : 0;
  JOB_GROUP   : 0;       -- the other group only claims and gives banks

  -- Fast start is blocked while the instruction in EX, which the registered
  -- flags do not show yet, names the same unit or bank. False reads the flags
  -- alone.
  FIX_FAST_START : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  group_t  : 0..NUM_GROUP-1;
  bank_t   : 0..NUM_BANK-1;
  unit_t   : 0..NUM_UNIT-1;
  qslot_t  : 0..QUEUE_DEPTH-1;
  ticket_t : 0..MAX_TICKETS-1;       -- position behind the serving ticket
  count_t  : 0..MAX_TICKETS;

  kind_t : enum { I_NONE, I_JOB, I_CLAIM, I_GIVE, I_RELEASE };

  instr_t : record
    kind  : kind_t;
    group : group_t;
    unit  : unit_t;
    bank  : bank_t;
    fast  : boolean;                 -- fast start decided in ID
  end;

  owner_t : 0..NUM_GROUP;            -- NUM_GROUP is FREE

  op_t : record
    kind  : kind_t;
    void  : boolean;
    group : group_t;
  end;

  bank_state_t : record
    owner   : owner_t;
    pending : owner_t;
    count   : count_t;
    op      : array [ticket_t] of op_t;
    busy    : boolean;
  end;

  job_t : record
    valid  : boolean;
    group  : group_t;
    bank   : bank_t;
    ticket : ticket_t;
  end;

  unit_state_t : record
    queue   : array [qslot_t] of job_t;
    running : job_t;
  end;

var
  id, ex     : instr_t;
  bank       : array [bank_t] of bank_state_t;
  unit       : array [unit_t] of unit_state_t;
  kill       : array [group_t] of boolean;

  -- Registered flags, computed from the state at the end of the last cycle
  unit_idle_r  : array [unit_t] of boolean;
  bank_ready_r : array [group_t] of array [bank_t] of boolean;
  served_r     : array [unit_t] of array [qslot_t] of boolean;

  draining : boolean;
  tick     : boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

procedure clear_instr(var i : instr_t);
begin
  i.kind := I_NONE;
  undefine i.group;
  undefine i.unit;
  undefine i.bank;
  undefine i.fast;
end;

procedure clear_op(var o : op_t);
begin
  o.kind := I_NONE;
  undefine o.void;
  undefine o.group;
end;

procedure clear_job(var j : job_t);
begin
  j.valid := false;
  undefine j.group;
  undefine j.bank;
  undefine j.ticket;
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

procedure queue_remove(u : unit_t; q : qslot_t);
begin
  for k : qslot_t do
    if k >= q & k < QUEUE_DEPTH-1 then
      unit[u].queue[k] := unit[u].queue[k+1];
    end;
  end;
  clear_job(unit[u].queue[QUEUE_DEPTH-1]);
end;

procedure shift_job(var j : job_t; b : bank_t);
begin
  if j.valid then
    if j.bank = b & j.ticket > 0 then
      j.ticket := j.ticket - 1;
    end;
  end;
end;

-- The bank serves its next ticket
procedure serve_next(b : bank_t);
begin
  for t : ticket_t do
    if t < MAX_TICKETS-1 then
      bank[b].op[t] := bank[b].op[t+1];
    end;
  end;
  clear_op(bank[b].op[MAX_TICKETS-1]);
  bank[b].count := bank[b].count - 1;
  for u : unit_t do
    for q : qslot_t do shift_job(unit[u].queue[q], b); end;
    shift_job(unit[u].running, b);
  end;
end;

procedure start_job(u : unit_t; j : job_t);
begin
  assert !unit[u].running.valid "unit starts a second job";
  assert j.ticket = 0 "job starts before its ticket is served";
  assert bank[j.bank].op[0].kind = I_JOB & !bank[j.bank].op[0].void
       & bank[j.bank].op[0].group = j.group "job starts on another ticket";
  assert !bank[j.bank].busy "bank connected to two ports";
  assert bank[j.bank].owner = j.group "job starts on a bank its group does not own";
  assert !kill[j.group] "job of a killed group starts";
  bank[j.bank].busy := true;
  unit[u].running := j;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  clear_instr(id);
  clear_instr(ex);
  for b : bank_t do
    bank[b].owner := NUM_GROUP;
    bank[b].pending := NUM_GROUP;
    bank[b].count := 0;
    bank[b].busy := false;
    for t : ticket_t do clear_op(bank[b].op[t]); end;
  end;
  for u : unit_t do
    for q : qslot_t do
      clear_job(unit[u].queue[q]);
      served_r[u][q] := false;
    end;
    clear_job(unit[u].running);
    unit_idle_r[u] := true;
  end;
  for g : group_t do
    kill[g] := false;
    for b : bank_t do bank_ready_r[g][b] := false; end;
  end;
  draining := false;
  tick := false;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

-- The parameters are this cycle's inputs: the instruction entering ID, which
-- unit completes its job, and whether an abort starts killing its group.
-- Release is left out because the flags see it like a give.
ruleset kind : kind_t; g : group_t; u : unit_t; b : bank_t;
        done : 0..NUM_UNIT; abort : boolean do
  rule "cycle"
    (kind = I_NONE -> (g = 0 & u = 0 & b = 0))
    & (kind != I_JOB -> u = 0)
    & kind != I_RELEASE
    & (kind = I_JOB -> g = JOB_GROUP)
    & (draining -> (kind = I_NONE & !abort))
  ==>
  var fetched : instr_t; j : job_t; o : op_t; started : array [unit_t] of boolean;
      blocked : boolean; q : 0..QUEUE_DEPTH;
  begin
    for x : unit_t do started[x] := false; end;

    -- Completion frees the bank and advances its serving count
    if done < NUM_UNIT then
      if unit[done].running.valid then
        j := unit[done].running;
        bank[j.bank].busy := false;
        clear_job(unit[done].running);
        serve_next(j.bank);
        started[done] := true;          -- no start in the cycle it completes
      end;
    end;

    -- Void tickets are skipped
    for x : bank_t do
      if bank[x].count > 0 then
        if bank[x].op[0].kind = I_JOB & bank[x].op[0].void then
          serve_next(x);
        end;
      end;
    end;

    -- Ownership operations take effect when served
    for x : bank_t do
      if bank[x].count > 0 then
        if bank[x].op[0].kind != I_JOB then
          assert !bank[x].busy "ownership changes under a connected job";
          o := bank[x].op[0];
          if o.kind = I_CLAIM then
            assert bank[x].owner = NUM_GROUP "claim of a bank that is not free";
            bank[x].owner := o.group;
          elsif o.kind = I_GIVE then
            assert bank[x].owner = o.group "give by a group that does not own";
            bank[x].owner := (o.group + 1) % NUM_GROUP;
          else
            assert bank[x].owner = o.group "release by a group that does not own";
            bank[x].owner := NUM_GROUP;
          end;
          serve_next(x);
        end;
      end;
    end;

    -- Queued jobs start on the registered ticket compare, oldest first
    for x : unit_t do
      if !unit[x].running.valid & !started[x] then
        for k : qslot_t do
          if !started[x] & unit[x].queue[k].valid & served_r[x][k]
             & !kill[unit[x].queue[k].group] then
            j := unit[x].queue[k];
            start_job(x, j);
            queue_remove(x, k);
            started[x] := true;
          end;
        end;
      end;
    end;

    -- Kill drops queued jobs and stops running ones
    for x : unit_t do
      for k : qslot_t do
        if unit[x].queue[QUEUE_DEPTH-1-k].valid then
          if kill[unit[x].queue[QUEUE_DEPTH-1-k].group] then
            j := unit[x].queue[QUEUE_DEPTH-1-k];
            bank[j.bank].op[j.ticket].void := true;
            queue_remove(x, QUEUE_DEPTH-1-k);
          end;
        end;
      end;
      if unit[x].running.valid then
        if kill[unit[x].running.group] then
          j := unit[x].running;
          bank[j.bank].busy := false;
          clear_job(unit[x].running);
          serve_next(j.bank);
        end;
      end;
    end;

    -- EX takes the tickets, then starts at once or queues
    if ex.kind != I_NONE then
      if kill[ex.group] then
        clear_instr(ex);
      elsif bank[ex.bank].count = MAX_TICKETS
            | (ex.kind = I_JOB & queue_count(ex.unit) = QUEUE_DEPTH) then
        clear_instr(ex);                -- retry later, nothing taken
      elsif (ex.kind = I_CLAIM & bank[ex.bank].pending != NUM_GROUP)
            | (ex.kind != I_CLAIM & bank[ex.bank].pending != ex.group) then
        clear_instr(ex);                -- BANK_OWNER fault
      else
        o.kind := ex.kind;
        o.void := false;
        o.group := ex.group;
        j.valid := true;
        j.group := ex.group;
        j.bank := ex.bank;
        j.ticket := bank[ex.bank].count;
        bank[ex.bank].op[bank[ex.bank].count] := o;
        bank[ex.bank].count := bank[ex.bank].count + 1;
        if ex.kind = I_CLAIM then
          bank[ex.bank].pending := ex.group;
        elsif ex.kind = I_GIVE then
          bank[ex.bank].pending := (ex.group + 1) % NUM_GROUP;
        elsif ex.kind = I_RELEASE then
          bank[ex.bank].pending := NUM_GROUP;
        elsif ex.fast then
          cover "fast start" true;
          assert queue_count(ex.unit) = 0 "fast start passes a queued job";
          start_job(ex.unit, j);
        else
          q := queue_count(ex.unit);
          unit[ex.unit].queue[q] := j;
        end;
      end;
    end;

    -- ID decides fast start from the registered flags
    if id.kind = I_JOB then
      blocked := false;
      if FIX_FAST_START & ex.kind != I_NONE then
        blocked := (ex.kind = I_JOB & ex.unit = id.unit) | ex.bank = id.bank;
      end;
      cover "fast start blocked by EX" blocked & unit_idle_r[id.unit]
                                       & bank_ready_r[id.group][id.bank];
      id.fast := unit_idle_r[id.unit] & bank_ready_r[id.group][id.bank] & !blocked;
    end;
    if id.kind != I_NONE then
      if kill[id.group] then clear_instr(id); end;
    end;
    ex := id;
    clear_instr(fetched);
    if kind != I_NONE then
      fetched.kind := kind;
      fetched.group := g;
      fetched.unit := u;
      fetched.bank := b;
      if kind != I_JOB then undefine fetched.unit; end;
    end;
    id := fetched;

    -- Abort: kill stays asserted until the group has no job left
    for x : group_t do
      if kill[x] then
        kill[x] := exists y : unit_t do
                     (unit[y].running.valid & unit[y].running.group = x)
                     | exists k : qslot_t do
                         unit[y].queue[k].valid & unit[y].queue[k].group = x end
                   end;
      end;
    end;
    if abort then
      kill[ABORT_GROUP] := true;
    end;

    -- Registered flags for the next cycle
    for x : unit_t do
      unit_idle_r[x] := !unit[x].running.valid & queue_count(x) = 0;
      for k : qslot_t do
        served_r[x][k] := unit[x].queue[k].valid & unit[x].queue[k].ticket = 0;
      end;
    end;
    for y : group_t do
      for x : bank_t do
        bank_ready_r[y][x] := bank[x].count = 0 & bank[x].pending = y & bank[x].owner = y;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Progress
-- -----------------------------------------------------------------------------

-- With no new work every job must finish, or only the idle cycle is left,
-- which the checker reports as a deadlock.
rule "start drain"
  !draining
==>
begin
  draining := true;
end;

rule "drained"
  draining & id.kind = I_NONE & ex.kind = I_NONE
  & (forall x : bank_t do bank[x].count = 0 end)
  & (forall x : unit_t do !unit[x].running.valid & queue_count(x) = 0 end)
==>
begin
  tick := !tick;
end;

invariant "pending owner follows the ticketed operations"
  forall x : bank_t do bank[x].count = 0 -> bank[x].pending = bank[x].owner end;
