-- =============================================================================
-- qm_sideband.m : sideband barrier and partial-render protocol
-- =============================================================================
-- All instances run on one clock and read the same registered sideband, so
-- the model advances every instance in one synchronous step. The choice
-- bits of a step stand for what the environment decides in that cycle:
-- input beats present, flushes and renders finished, watermarks crossed and
-- a software abort. A barrier pass and a cut need their condition in the
-- views of two consecutive steps and take kind and cut from the older one.

const
  N        : 4;          -- instances
  L        : 3;          -- beats per input stream, the last carries TLAST
  TOP      : 5;          -- sequence numbers 0..TOP-1, TOP means none
  MAXPART  : 3;          -- partial renders per run

type
  inst_t   : 0..N-1;
  seq_t    : 0..TOP;
  pos_t    : 0..L;
  beat_t   : enum { TRI, MARK };
  mode_t   : enum { BIN, CATCH, FLUSH, WAITB, RENDER, WAITR, DONE, DRAIN, ABORTED };
  entry_t  : record
               kind : beat_t;
               seq  : seq_t;
             end;
  inst_r   : record
               mode    : mode_t;
               pos     : pos_t;
               phase   : 0..3;
               stop    : boolean;
               frozen  : boolean;
               ended   : boolean;
               abort   : boolean;
               grew    : boolean;
               partial : boolean;
               cutp    : seq_t;
               lastm   : seq_t;
               cut     : seq_t;
             end;

  view_r   : record
               stop    : boolean;
               abort   : boolean;
               frozen  : boolean;
               ended   : boolean;
               same    : boolean;
               waitb   : boolean;
               waitr   : boolean;
               lim     : seq_t;
               cut     : seq_t;
               pass_b  : boolean;
               pass_r  : boolean;
               take    : boolean;
               kind    : boolean;
             end;

var
  inst     : array [inst_t] of inst_r;
  stream   : array [inst_t] of array [0..L-1] of entry_t;
  len      : array [inst_t] of pos_t;
  window   : 1..2;
  binned   : array [0..TOP-1] of 0..MAXPART+1;  -- epoch + 1 of the binning, 0 when not binned
  listed   : array [inst_t] of 0..MAXPART+1;     -- epoch + 1 of the lists in DRAM, 0 when empty
  owner    : array [0..TOP-1] of 0..N;     -- stream of each triangle, N for none
  rendered : array [0..TOP-1] of 0..2;
  epoch    : 0..MAXPART;
  partials : 0..MAXPART;
  fin      : boolean;
  -- conditions of the view of the step before
  held_b   : boolean;
  held_r   : boolean;
  held_f   : boolean;
  held_k   : boolean;
  held_cut : seq_t;

-- -----------------------------------------------------------------------------
-- Sideband views
-- -----------------------------------------------------------------------------
function any_stop() : boolean;
begin
  for j : inst_t do
    if inst[j].stop then return true; endif;
  endfor;
  return false;
end;

function any_abort() : boolean;
begin
  for j : inst_t do
    if inst[j].abort then return true; endif;
  endfor;
  return false;
end;

function all_ended() : boolean;
begin
  for j : inst_t do
    if !inst[j].ended then return false; endif;
  endfor;
  return true;
end;

function all_frozen() : boolean;
begin
  for j : inst_t do
    if !inst[j].frozen then return false; endif;
  endfor;
  return true;
end;

function phases_equal() : boolean;
begin
  for j : inst_t do
    if inst[j].phase != inst[0].phase then return false; endif;
  endfor;
  return true;
end;

-- An instance still binning, or waiting without the cut
function cut_pending() : boolean;
begin
  for j : inst_t do
    if inst[j].mode = BIN | (inst[j].mode = WAITB & isundefined(inst[j].cut)) then return true; endif;
  endfor;
  return false;
end;

function all_in(m : mode_t) : boolean;
begin
  for j : inst_t do
    if inst[j].mode != m then return false; endif;
  endfor;
  return true;
end;

-- Lowest sequence number an instance may still bin
function winp(j : inst_t) : seq_t;
var w : seq_t;
begin
  if inst[j].ended then return TOP; endif;
  w := inst[j].cutp;
  if !isundefined(inst[j].lastm) & inst[j].lastm > w then w := inst[j].lastm; endif;
  if inst[j].pos < len[j] & stream[j][inst[j].pos].kind = TRI & stream[j][inst[j].pos].seq > w then
    w := stream[j][inst[j].pos].seq;
  endif;
  return w;
end;

function is_tri(t : seq_t) : boolean;
begin
  return owner[t] != N;
end;

function limit() : seq_t;
var m : seq_t;
    w : seq_t;
begin
  m := TOP;
  for j : inst_t do
    w := winp(j);
    if w < m then m := w; endif;
  endfor;
  if m + window > TOP then return TOP; endif;
  return m + window;
end;

function cut_value() : seq_t;
var s : seq_t;
begin
  s := 0;
  for j : inst_t do
    if inst[j].cutp > s then s := inst[j].cutp; endif;
  endfor;
  return s;
end;

-- -----------------------------------------------------------------------------
-- Input acceptance, shared by binning and catch-up
-- -----------------------------------------------------------------------------
procedure accept(var s : inst_r; i : inst_t; lim : seq_t);
var e : entry_t;
begin
  e := stream[i][s.pos];
  if e.kind = TRI then
    if e.seq < lim then
      assert binned[e.seq] = 0 "triangle binned twice";
      binned[e.seq] := epoch + 1;
      listed[i] := epoch + 1;
      s.cutp := e.seq + 1;
      s.grew := true;
      s.pos := s.pos + 1;
    endif;
  else
    s.lastm := e.seq;
    s.pos := s.pos + 1;
  endif;
  if s.pos = len[i] then
    s.ended := true;
    undefine s.lastm;
    s.mode := FLUSH;
  endif;
end;

-- -----------------------------------------------------------------------------
-- One instance for one clock
-- -----------------------------------------------------------------------------
procedure step(var s : inst_r; i : inst_t; v : view_r; go : boolean; wm : boolean; ab : boolean);
var stop_seen : boolean;
    lim       : seq_t;
begin
  stop_seen := v.stop;
  lim := v.lim;

  -- Abort
  if ab then s.abort := true; endif;
  if v.abort & s.mode != DRAIN & s.mode != ABORTED then
    s.mode := DRAIN;
    return;
  endif;

  switch s.mode
  case BIN:
    if wm & !s.stop & s.grew & partials < MAXPART then
      s.stop := true;
    endif;
    if stop_seen then
      if go then s.frozen := true; endif;
      if v.take then
        s.cut := v.cut;
        s.mode := CATCH;
      endif;
    elsif go then
      accept(s, i, lim);
    endif;

  case CATCH:
    if go then
      if stream[i][s.pos].seq >= s.cut then
        s.mode := FLUSH;
      else
        accept(s, i, lim);
      endif;
    endif;

  case FLUSH:
    if go then
      s.phase := (s.phase + 1) % 4;
      s.mode := WAITB;
    endif;

  case WAITB:
    if stop_seen then s.frozen := true; endif;
    if v.take & isundefined(s.cut) then s.cut := v.cut; endif;
    if v.pass_b then
      s.partial := v.kind;
      if !s.partial then s.stop := false; endif;
      s.mode := RENDER;
    endif;

  case RENDER:
    if go then
      s.phase := (s.phase + 1) % 4;
      s.mode := WAITR;
    endif;

  case WAITR:
    if v.pass_r then
      if s.partial then
        listed[i] := 0;
        s.stop := false;
        s.frozen := false;
        s.grew := false;
        undefine s.cut;
        if s.ended then s.mode := FLUSH; else s.mode := BIN; endif;
      else
        s.mode := DONE;
      endif;
      s.partial := false;
    endif;

  case DONE:

  case DRAIN:
    if go then s.mode := ABORTED; endif;

  case ABORTED:

  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Start: one stream set per scenario
-- -----------------------------------------------------------------------------
procedure beat(i : inst_t; p : 0..L-1; k : beat_t; q : seq_t);
begin
  stream[i][p].kind := k;
  stream[i][p].seq := q;
end;

ruleset scenario : 0..4; w : 1..2 do
  startstate "start"
    for i : inst_t do
      inst[i].mode := BIN;
      inst[i].pos := 0;
      inst[i].phase := 0;
      inst[i].stop := false;
      inst[i].frozen := false;
      inst[i].ended := false;
      inst[i].abort := false;
      inst[i].grew := false;
      inst[i].partial := false;
      inst[i].cutp := 0;
      undefine inst[i].lastm;
      undefine inst[i].cut;
      listed[i] := 0;
      for p : 0..L-1 do
        stream[i][p].kind := MARK;
        stream[i][p].seq := TOP;
      endfor;
    endfor;
    for t : 0..TOP-1 do
      binned[t] := 0;
      rendered[t] := 0;
      owner[t] := N;
    endfor;
    -- Scenario 4 runs with W = 1 only, both choices give one start state
    if scenario = 4 then window := 1; else window := w; endif;
    epoch := 0;
    partials := 0;
    fin := false;
    held_b := false;
    held_r := false;
    held_f := false;
    held_k := false;
    undefine held_cut;

    switch scenario
    case 0:
      -- interleaved streams
      beat(0, 0, TRI, 0); beat(0, 1, TRI, 4); len[0] := 2;
      beat(1, 0, TRI, 1); len[1] := 1;
      beat(2, 0, TRI, 2); len[2] := 1;
      beat(3, 0, TRI, 3); beat(3, 1, MARK, 4); len[3] := 2;
    case 1:
      -- one instance ends early with a high number
      beat(0, 0, TRI, 0); beat(0, 1, TRI, 2); len[0] := 2;
      beat(1, 0, TRI, 4); len[1] := 1;
      beat(2, 0, TRI, 1); beat(2, 1, TRI, 3); len[2] := 2;
      beat(3, 0, MARK, 4); len[3] := 1;
    case 2:
      -- one stream far ahead of the others
      beat(0, 0, TRI, 0); beat(0, 1, TRI, 1); len[0] := 2;
      beat(1, 0, TRI, 3); beat(1, 1, TRI, 4); len[1] := 2;
      beat(2, 0, MARK, 4); len[2] := 1;
      beat(3, 0, TRI, 2); len[3] := 1;
    case 3:
      -- a marker far ahead of the triangles
      beat(0, 0, TRI, 0); beat(0, 1, TRI, 1); len[0] := 2;
      beat(1, 0, MARK, 3); beat(1, 1, TRI, 4); len[1] := 2;
      beat(2, 0, TRI, 2); len[2] := 1;
      beat(3, 0, MARK, 4); len[3] := 1;
    case 4:
      -- two long streams, room for three partial renders
      beat(0, 0, TRI, 0); beat(0, 1, TRI, 2); beat(0, 2, TRI, 4); len[0] := 3;
      beat(1, 0, TRI, 1); beat(1, 1, TRI, 3); len[1] := 2;
      beat(2, 0, MARK, 4); len[2] := 1;
      beat(3, 0, MARK, 4); len[3] := 1;
    endswitch;
    for i : inst_t do
      for p : 0..L-1 do
        if p < len[i] & stream[i][p].kind = TRI then owner[stream[i][p].seq] := i; endif;
      endfor;
    endfor;
  endstartstate;
endruleset;

-- -----------------------------------------------------------------------------
-- Choices that can change the step
-- -----------------------------------------------------------------------------
-- A choice bit that the instance ignores in its mode gives the same successor
-- as the bit left clear, so such rules are disabled to save firings. Every
-- successor stays reachable through the rule with the bit clear.
function uses_go(i : inst_t) : boolean;
begin
  switch inst[i].mode
  case BIN, CATCH, FLUSH, RENDER, DRAIN: return true;
  else return false;
  endswitch;
end;

function can_stop(i : inst_t) : boolean;
begin
  return inst[i].mode = BIN & !inst[i].stop & inst[i].grew & partials < MAXPART;
end;

function stoppers() : 0..N;
var c : 0..N;
begin
  c := 0;
  for j : inst_t do
    if can_stop(j) then c := c + 1; endif;
  endfor;
  return c;
end;

function choice_counts(g0 : boolean; g1 : boolean; g2 : boolean; g3 : boolean;
                       wi : 0..N+1) : boolean;
begin
  if (g0 & !uses_go(0)) | (g1 & !uses_go(1)) | (g2 & !uses_go(2)) | (g3 & !uses_go(3)) then
    return false;
  endif;
  if wi < N then return can_stop(wi); endif;
  if wi = N + 1 then return stoppers() >= 2; endif;
  return true;
end;

-- -----------------------------------------------------------------------------
-- One clock
-- -----------------------------------------------------------------------------
ruleset g0 : boolean; g1 : boolean; g2 : boolean; g3 : boolean; wi : 0..N+1 do
  rule "clock"
    !all_in(DONE) & !all_in(ABORTED) & choice_counts(g0, g1, g2, g3, wi)
  ==>
  var next : array [inst_t] of inst_r;
      go   : array [inst_t] of boolean;
      wm   : array [inst_t] of boolean;
      kind : boolean;
      cv   : seq_t;
      v    : view_r;
  begin
    cv := cut_value();
    v.stop := any_stop();
    v.abort := any_abort();
    v.frozen := all_frozen();
    v.ended := all_ended();
    v.same := phases_equal();
    v.waitb := all_in(WAITB);
    v.waitr := all_in(WAITR);
    v.lim := limit();
    v.pass_b := v.same & v.waitb & held_b;
    v.pass_r := v.same & v.waitr & held_r;
    v.take := v.frozen & held_f;
    v.kind := held_k;
    if v.take then
      assert held_cut = cv "cutp changed while every instance was frozen";
      v.cut := held_cut;
    else
      v.cut := cv;
    endif;
    if v.pass_b then
      assert held_k = (v.stop & !v.ended) "barrier kind changed while every instance waited";
    endif;

    go[0] := g0; go[1] := g1; go[2] := g2; go[3] := g3;
    -- wi = N raises no watermark, N + 1 raises all four in this cycle
    for i : inst_t do wm[i] := (wi = i) | (wi = N + 1); endfor;

    -- End-of-binning barrier: common cut and agreement
    if v.pass_b & !v.abort then
      kind := v.kind;
      for t : 0..TOP-1 do
        if kind then
          assert (binned[t] != 0) = (t < inst[0].cut) | !is_tri(t)
                 "partial render is not a prefix of the sequence";
        endif;
      endfor;
      if kind then
        for j : inst_t do
          assert inst[j].cut = inst[0].cut "instances disagree on the cut";
        endfor;
      endif;
      if kind then partials := partials + 1; endif;
    endif;

    -- End-of-render barrier: what the render drew
    if v.pass_r & !v.abort then
      for t : 0..TOP-1 do
        if owner[t] != N & binned[t] != 0 & listed[owner[t]] = binned[t] then
          rendered[t] := rendered[t] + 1;
          assert rendered[t] = 1 "triangle drawn twice";
        endif;
      endfor;
      if inst[0].partial then epoch := epoch + 1; endif;
    endif;

    for i : inst_t do
      next[i] := inst[i];
      step(next[i], i, v, go[i], wm[i], false);
    endfor;
    inst := next;

    -- Only a condition that can still be acted on in the next step is kept
    held_b := v.same & v.waitb & !v.pass_b;
    held_r := v.same & v.waitr & !v.pass_r;
    held_f := v.frozen & cut_pending();
    held_k := held_b & v.stop & !v.ended;
    if held_f then held_cut := cv; else undefine held_cut; endif;
  end;
endruleset;

rule "software abort"
  !any_abort() & !all_in(DONE)
==>
begin
  inst[0].abort := true;
end;

rule "idle after the job"
  all_in(DONE) | all_in(ABORTED)
==>
begin
  fin := !fin;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "every triangle drawn once at the end"
  all_in(DONE) ->
    forall t : 0..TOP-1 do
      is_tri(t) -> rendered[t] = 1
    endforall;

invariant "a final render never runs beside binning"
  forall i : inst_t do forall j : inst_t do
    (inst[i].mode = RENDER & !inst[i].partial) -> (inst[j].mode != BIN & inst[j].mode != CATCH)
  endforall endforall;

invariant "stop only inside a job"
  forall i : inst_t do
    inst[i].stop -> inst[i].mode != DONE
  endforall;

invariant "phases within one"
  forall i : inst_t do forall j : inst_t do
    inst[i].phase = inst[j].phase | inst[i].phase = (inst[j].phase + 1) % 4
    | inst[j].phase = (inst[i].phase + 1) % 4
  endforall endforall;

cover "every partial render of a run taken"
  partials = MAXPART;
