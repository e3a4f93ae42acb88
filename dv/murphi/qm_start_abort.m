-- =============================================================================
-- qm_start_abort.m : job start and abort across instances
-- =============================================================================
-- Every instance reads the registered bundles of the cycle before, so one
-- rule steps all instances together. Software acts between two clocks: it
-- starts the instances of a job one by one, in any order and after any
-- delay, aborts any instance at any time, and starts the next job once every
-- instance of the job has been started and has ended. Once an instance of
-- the job has shown an abort, software may also give up on the instances
-- not yet started and never start them. Each job takes either of two tags,
-- the same as the job before or the other one. A start under the tag of an
-- aborted job that some instances never joined is refused, and software
-- then gives up on the rest of the job without any abort. An abort of an instance without a job is not shown on the bundle.
-- The calm rule ends errors and spontaneous software aborts for good, so the
-- liveness property asks that every job can still end from every state
-- without their help.

const
  N        : 3;          -- instances

type
  inst_t   : 0..N-1;
  count_t  : 1..N;
  mode_t   : enum { IDLE, START, WAIT, RUN, ABORT, IABORT };
  inst_r   : record
               mode  : mode_t;
               insts : count_t;                   -- instance count of its last job
               tag   : boolean;                   -- tag of its last job
               pend  : array [inst_t] of boolean; -- members not yet seen in the job
             end;

var
  inst     : array [inst_t] of inst_r;
  job      : count_t;                     -- instance count of the current job
  tag      : boolean;                     -- tag of the current job
  failed   : boolean;                     -- an instance of the job has shown an abort
  refused  : boolean;                     -- a start of the job was refused
  reused   : boolean;                     -- the job took the tag of the aborted job before
  handled  : array [inst_t] of boolean;   -- started by software in the job
  calm     : boolean;
  clean    : boolean;                     -- the job began after the calm rule

-- -----------------------------------------------------------------------------
-- Bundle fields, as registered at the start of the cycle
-- -----------------------------------------------------------------------------
function active(p : inst_t) : boolean;
begin
  return inst[p].mode = WAIT | inst[p].mode = RUN;
end;

function shows_abort(p : inst_t) : boolean;
begin
  return inst[p].mode = ABORT;
end;

-- owe bit q of instance p, hidden while p starts or runs a job
function shows_owe(p : inst_t; q : inst_t) : boolean;
begin
  return inst[p].pend[q] & (inst[p].mode = IDLE | inst[p].mode = ABORT | inst[p].mode = IABORT);
end;

-- the owe bit counts for q only under the tag of q's own job
function owes(p : inst_t; q : inst_t) : boolean;
begin
  return shows_owe(p, q) & inst[p].tag = inst[q].tag;
end;

-- another instance takes part in a later job
function later_job(i : inst_t) : boolean;
begin
  for p : inst_t do
    if p != i & (active(p) | shows_abort(p)) & inst[p].tag != inst[i].tag then return true; endif;
  endfor;
  return false;
end;

-- A start of instance i under tag t is refused when another instance shows
-- any owe bit under t, or when its own owe bits were noted under t
function stale(i : inst_t; t : boolean) : boolean;
begin
  for p : inst_t do
    for q : inst_t do
      if p != i & shows_owe(p, q) & inst[p].tag = t then return true; endif;
    endfor;
    if inst[i].pend[p] & inst[i].tag = t then return true; endif;
  endfor;
  return false;
end;

function member(i : inst_t; p : inst_t) : boolean;
begin
  return p < inst[i].insts;
end;

function stale_owed(i : inst_t) : boolean;
begin
  for p : inst_t do
    if p != i & member(i, p) & shows_owe(p, i) & !owes(p, i) then return true; endif;
  endfor;
  return false;
end;

function member_abort(i : inst_t) : boolean;
begin
  for p : inst_t do
    if p != i & member(i, p) & shows_abort(p) then return true; endif;
  endfor;
  return false;
end;

function owed_to(i : inst_t) : boolean;
begin
  for p : inst_t do
    if p != i & member(i, p) & owes(p, i) then return true; endif;
  endfor;
  return false;
end;

function members_in(i : inst_t; m : mode_t) : boolean;
begin
  for p : inst_t do
    if member(i, p) & inst[p].mode != m then return false; endif;
  endfor;
  return true;
end;

function members_active(i : inst_t) : boolean;
begin
  for p : inst_t do
    if member(i, p) & !active(p) then return false; endif;
  endfor;
  return true;
end;

function all_idle() : boolean;
begin
  for p : inst_t do
    if inst[p].mode != IDLE then return false; endif;
  endfor;
  return true;
end;

function job_ended() : boolean;
begin
  for p : inst_t do
    if p < job & !handled[p] then return false; endif;
  endfor;
  return all_idle();
end;

-- -----------------------------------------------------------------------------
-- One instance for one clock
-- -----------------------------------------------------------------------------
procedure step(var s : inst_r; i : inst_t; go : boolean; fin : boolean);
begin
  switch s.mode
  case IDLE:

  case START:
    -- A member that shows abort, or owes this instance its abort, ends the
    -- start. Otherwise the descriptor and state table arrive at some time.
    if member_abort(i) | owed_to(i) then
      s.mode := ABORT;
    elsif go then
      s.mode := WAIT;
    endif;

  case WAIT:
    if member_abort(i) then
      s.mode := ABORT;
    elsif members_active(i) then
      s.mode := RUN;
    endif;

  case RUN:
    if member_abort(i) then
      s.mode := ABORT;
    elsif fin & members_in(i, RUN) then
      s.mode := IDLE;
    endif;

  case ABORT, IABORT:
    if go then s.mode := IDLE; endif;
  endswitch;

  -- A member seen active or aborting, or owing this instance, has taken
  -- part. An instance seen in a later job ends every note.
  if later_job(i) then
    for p : inst_t do s.pend[p] := false; endfor;
  else
    for p : inst_t do
      if active(p) | shows_abort(p) | owes(p, i) then s.pend[p] := false; endif;
    endfor;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Start: reset
-- -----------------------------------------------------------------------------
startstate "reset"
  for i : inst_t do
    inst[i].mode := IDLE;
    inst[i].insts := 1;
    inst[i].tag := false;
    for p : inst_t do inst[i].pend[p] := false; endfor;
  endfor;
  job := 1;
  tag := false;
  failed := false;
  refused := false;
  reused := false;

  for p : inst_t do handled[p] := true; endfor;
  calm := false;
  clean := false;
endstartstate;

-- -----------------------------------------------------------------------------
-- Clock
-- -----------------------------------------------------------------------------
ruleset g0 : boolean; g1 : boolean; g2 : boolean; fin : boolean do
  rule "clock"
    !all_idle()
  ==>
  var next : array [inst_t] of inst_r;
      go   : array [inst_t] of boolean;
  begin
    go[0] := g0; go[1] := g1; go[2] := g2;
    for i : inst_t do
      next[i] := inst[i];
      step(next[i], i, go[i], fin);
    endfor;
    inst := next;
    for i : inst_t do
      if inst[i].mode = ABORT then failed := true; endif;
    endfor;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Software
-- -----------------------------------------------------------------------------
ruleset n : count_t; t : boolean do
  rule "next job"
    job_ended()
  ==>
  begin
    job := n;
    reused := failed & t = tag;
    tag := t;
    failed := false;
    refused := false;
    for p : inst_t do handled[p] := p >= n; endfor;
    clean := calm;
  end;
endruleset;

ruleset i : inst_t do
  -- A refused start changes nothing on the bundle
  rule "start"
    !handled[i] & inst[i].mode = IDLE
  ==>
  begin
    handled[i] := true;
    if stale(i, tag) then
      refused := true;
      clean := false;
    else
      inst[i].mode := START;
      inst[i].insts := job;
      inst[i].tag := tag;
      for p : inst_t do inst[i].pend[p] := p < job & p != i; endfor;
    endif;
  end;

  -- A driver that stops after an error or a refused start
  rule "give up"
    !handled[i] & (failed | refused)
  ==>
  begin
    handled[i] := true;
  end;

  -- CTRL.ABORT at any time, or an error of a started job
  rule "abort"
    !calm & inst[i].mode != ABORT & inst[i].mode != IABORT
  ==>
  begin
    if inst[i].mode = IDLE then
      inst[i].mode := IABORT;
    else
      inst[i].mode := ABORT;
      failed := true;
    endif;
  end;
endruleset;

rule "calm"
  !calm
==>
begin
  calm := true;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
liveness "every job ends"
  job_ended();

invariant "a job started after the last abort completes"
  clean -> forall i : inst_t do inst[i].mode != ABORT & inst[i].mode != IABORT endforall;

invariant "the first barrier passes only with every member active"
  forall i : inst_t do
    inst[i].mode = RUN -> forall p : inst_t do
      member(i, p) -> (inst[p].mode != START & inst[p].mode != WAIT)
    endforall
  endforall;

cover "a start refused for a stale tag"
  refused;

cover "a job under the tag of an aborted one passes its first barrier"
  reused & exists i : inst_t do inst[i].mode = RUN endexists;

cover "a start beside an owe bit of an earlier job"
  exists i : inst_t do inst[i].mode = START & stale_owed(i) endexists;
