-- L1 pipeline, cycle by cycle
--
-- Held requests enter a two-stage lookup (S1 reads tags, data and MSHR
-- state, S2 acts on what S1 read), and fills pass F1 (read the MSHR mark) and F2
-- (install and answer the merged loads). Stores invalidate and mark at LSU
-- entry. The two bypass switches are the decisions the model was run for.

const
  NumReqs: 7;
  NumMshrs: 3;
  FillMarkBypass: true;  -- F2 installs only if the mark is still clear
  AllocBypass: true;     -- an allocation in S2 patches the views read behind it

type
  ReqIndex: 1..NumReqs;
  MshrIndex: 1..NumMshrs;
  Value: 0..NumReqs;
  ReqKind: enum { Load, Store };
  ReqState: enum { Absent, Held, Piped, Sent, Done };
  ReadState: enum { Idle, InFlight, Served, Filling };

  Request: record
    kind: ReqKind;
    state: ReqState;
    marked: boolean;
    mshr: 0..NumMshrs;
  end;

  Mshr: record
    busy: boolean;
    marked: boolean;
    read: ReadState;
    data: Value;
  end;

  Stage: record
    valid: boolean;
    req: ReqIndex;
    hit: boolean;        -- tag valid as read in S1
    data: Value;         -- data array read beside the tags
    open: 0..NumMshrs;   -- unmarked MSHR of the line as read in S1
  end;

  FillStage: record
    valid: boolean;
    mshr: MshrIndex;
    install: boolean;    -- mark clear as read in F1
  end;

var
  reqs: array [ReqIndex] of Request;
  entered: 0..NumReqs;
  mshrs: array [MshrIndex] of Mshr;
  s1: Stage;
  s2: Stage;
  f1: FillStage;
  f2: FillStage;
  l1_valid: boolean;
  l1_data: Value;
  l2_data: Value;
  write_applied: array [ReqIndex] of boolean;
  load_value: array [ReqIndex] of Value;

function newest_older_store(r: ReqIndex): Value;
var result: Value;
begin
  result := 0;
  for i: ReqIndex do
    if i < r & reqs[i].kind = Store then result := i; endif;
  endfor;
  return result;
end;

function older_write_pending(r: ReqIndex): boolean;
begin
  for i: ReqIndex do
    if i < r & reqs[i].kind = Store & reqs[i].state != Absent & reqs[i].state != Done then
      return true;
    endif;
  endfor;
  return false;
end;

function older_read_pending(r: ReqIndex): boolean;
begin
  for i: ReqIndex do
    if i < r & reqs[i].kind = Load & reqs[i].state != Absent & reqs[i].state != Done then
      return true;
    endif;
  endfor;
  return false;
end;

function open_mshr(): 0..NumMshrs;
begin
  for m: MshrIndex do
    if mshrs[m].busy & !mshrs[m].marked & mshrs[m].read != Filling then return m; endif;
  endfor;
  return 0;
end;

function free_mshr(): 0..NumMshrs;
begin
  for m: MshrIndex do
    if !mshrs[m].busy then return m; endif;
  endfor;
  return 0;
end;

function may_enter_pipe(r: ReqIndex): boolean;
begin
  if reqs[r].state != Held then return false; endif;
  if reqs[r].kind = Load then return !older_write_pending(r); endif;
  return !older_read_pending(r);
end;

-- LSU entry, concurrent with the pipeline
ruleset kind: ReqKind do
  rule "enter"
    entered < NumReqs
  ==>
  var r: ReqIndex;
  begin
    entered := entered + 1;
    r := entered;
    reqs[r].kind := kind;
    reqs[r].state := Held;
    if kind = Store then
      l1_valid := false;
      undefine l1_data;
      for m: MshrIndex do
        if mshrs[m].busy then mshrs[m].marked := true; endif;
      endfor;
      for i: ReqIndex do
        if i < r & reqs[i].kind = Load & (reqs[i].state = Held | reqs[i].state = Piped) then
          reqs[i].marked := true;
        endif;
      endfor;
    endif;
  end;
endruleset;

-- One clock: pick a held request for S1 (0 for none) and whether a served
-- read starts its fill
ruleset pick: 0..NumReqs do
ruleset fill: 0..NumMshrs do
  rule "clock"
    (pick = 0 | (pick <= entered & may_enter_pipe(pick) & !(s1.valid & s1.req = pick)))
    & (fill = 0 | (mshrs[fill].busy & mshrs[fill].read = Served))
  ==>
  var r: ReqIndex;
      m: 0..NumMshrs;
      allocated: 0..NumMshrs;
      next_s2: Stage;
      next_f2: FillStage;
      install: boolean;
  begin
    allocated := 0;

    -- F2: install and answer
    if f2.valid then
      install := f2.install;
      if FillMarkBypass then install := install & !mshrs[f2.mshr].marked; endif;
      if install then
        l1_valid := true;
        l1_data := mshrs[f2.mshr].data;
      endif;
      for i: ReqIndex do
        if reqs[i].state = Sent & reqs[i].kind = Load & reqs[i].mshr = f2.mshr then
          reqs[i].state := Done;
          load_value[i] := mshrs[f2.mshr].data;
          reqs[i].mshr := 0;
        endif;
      endfor;
      mshrs[f2.mshr].busy := false;
      mshrs[f2.mshr].marked := false;
      mshrs[f2.mshr].read := Idle;
      undefine mshrs[f2.mshr].data;
    endif;

    -- F1: read the mark
    next_f2.valid := f1.valid;
    if f1.valid then
      next_f2.mshr := f1.mshr;
      next_f2.install := !mshrs[f1.mshr].marked;
    else
      undefine next_f2.mshr;
      undefine next_f2.install;
    endif;

    -- S2: act on the view read in S1
    if s2.valid then
      r := s2.req;
      if reqs[r].kind = Store then
        reqs[r].state := Sent;
      elsif s2.hit then
        reqs[r].state := Done;
        load_value[r] := s2.data;
      elsif s2.open != 0 & !reqs[r].marked & mshrs[s2.open].busy & !mshrs[s2.open].marked then
        reqs[r].state := Sent;
        reqs[r].mshr := s2.open;
      else
        m := free_mshr();
        if m = 0 then
          reqs[r].state := Held;
        else
          mshrs[m].busy := true;
          mshrs[m].marked := reqs[r].marked;
          mshrs[m].read := InFlight;
          reqs[r].state := Sent;
          reqs[r].mshr := m;
          if !reqs[r].marked then allocated := m; endif;
        endif;
      endif;
    endif;

    -- S1: read tag and MSHR state
    next_s2.valid := s1.valid;
    if s1.valid then
      next_s2.req := s1.req;
      next_s2.hit := s1.hit;
      if s1.hit then next_s2.data := s1.data; else undefine next_s2.data; endif;
      next_s2.open := s1.open;
      if AllocBypass & allocated != 0 then next_s2.open := allocated; endif;
    else
      undefine next_s2.req;
      undefine next_s2.hit;
      undefine next_s2.data;
      undefine next_s2.open;
    endif;
    s2 := next_s2;

    if pick != 0 then
      s1.valid := true;
      s1.req := pick;
      reqs[pick].state := Piped;
      s1.hit := l1_valid;
      if l1_valid then s1.data := l1_data; else undefine s1.data; endif;
      s1.open := open_mshr();
      if AllocBypass & allocated != 0 then s1.open := allocated; endif;
    else
      s1.valid := false;
      undefine s1.req;
      undefine s1.hit;
      undefine s1.data;
      undefine s1.open;
    endif;

    f2 := next_f2;
    if fill != 0 then
      f1.valid := true;
      f1.mshr := fill;
      mshrs[fill].read := Filling;
    else
      f1.valid := false;
      undefine f1.mshr;
    endif;
  end;
endruleset;
endruleset;

-- L2
ruleset m: MshrIndex do
  rule "read serve"
    mshrs[m].busy & mshrs[m].read = InFlight
  ==>
  begin
    mshrs[m].read := Served;
    mshrs[m].data := l2_data;
  end;
endruleset;

ruleset r: ReqIndex do
  rule "write apply and respond"
    reqs[r].kind = Store & reqs[r].state = Sent
    & forall i: ReqIndex do (i < r & reqs[i].kind = Store) -> reqs[i].state = Done endforall
  ==>
  begin
    l2_data := r;
    reqs[r].state := Done;
  end;
endruleset;

startstate
begin
  for r: ReqIndex do
    reqs[r].kind := Load;
    reqs[r].state := Absent;
    reqs[r].marked := false;
    reqs[r].mshr := 0;
    write_applied[r] := false;
    undefine load_value[r];
  endfor;
  for m: MshrIndex do
    mshrs[m].busy := false;
    mshrs[m].marked := false;
    mshrs[m].read := Idle;
    undefine mshrs[m].data;
  endfor;
  s1.valid := false;
  undefine s1.req;
  undefine s1.hit;
  undefine s1.data;
  undefine s1.open;
  s2.valid := false;
  undefine s2.req;
  undefine s2.hit;
  undefine s2.data;
  undefine s2.open;
  f1.valid := false;
  undefine f1.mshr;
  undefine f1.install;
  f2.valid := false;
  undefine f2.mshr;
  undefine f2.install;
  entered := 0;
  l1_valid := false;
  undefine l1_data;
  l2_data := 0;
end;

invariant "load sees newest older write"
  forall r: ReqIndex do
    (reqs[r].kind = Load & reqs[r].state = Done) -> load_value[r] = newest_older_store(r)
  endforall;

invariant "no stale line"
  l1_valid -> l1_data = l2_data;

-- One read in flight per line unless a store marked the older one
invariant "no duplicate open MSHR"
  forall a: MshrIndex do forall b: MshrIndex do
    (a != b & mshrs[a].busy & mshrs[b].busy) -> (mshrs[a].marked | mshrs[b].marked)
  endforall endforall;

rule "finished"
  entered = NumReqs & forall r: ReqIndex do reqs[r].state = Done endforall
==>
begin
end;
