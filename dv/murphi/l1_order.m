-- L1 ordering and replay rules at message level
--
-- One line, requests entering the LSU in age order, two MSHRs, an L2 that
-- serves reads in any order and writes in order on one ID, error responses,
-- and kills that drop stores still held in the LSU. A load must return
-- exactly the newest write older than it that was neither dropped nor failed.

const
  NumReqs: 6;        -- requests entering the LSU over the run
  NumMshrs: 2;
  NumValues: 7;      -- 0 is the initial value, store i writes i
  HeldMark: true;    -- a store marks older reads still held
  DropRetires: true; -- a dropped store leaves the write table as if answered

type
  ReqIndex: 1..NumReqs;
  MshrIndex: 1..NumMshrs;
  Value: 0..NumValues;
  ReqKind: enum { Load, Store };
  ReqState: enum { Absent, Held, Sent, Done };
  ReadState: enum { Idle, InFlight, Served, Returned };

  Request: record
    kind: ReqKind;
    state: ReqState;
    marked: boolean;     -- a younger store entered while this read was held
    mshr: 0..NumMshrs;
    failed: boolean;
    dropped: boolean;    -- a held store of a killed CTA, never sent
  end;

  Mshr: record
    busy: boolean;
    marked: boolean;     -- not installed and takes no merges
    read: ReadState;
    data: Value;
    failed_read: boolean;
  end;

var
  reqs: array [ReqIndex] of Request;
  entered: 0..NumReqs;
  mshrs: array [MshrIndex] of Mshr;
  l1_valid: boolean;
  l1_data: Value;
  l2_data: Value;
  -- writes on AXI, in order: head and tail index into the request list
  write_sent: array [ReqIndex] of boolean;
  write_applied: array [ReqIndex] of boolean;
  write_error: array [ReqIndex] of boolean;
  load_value: array [ReqIndex] of Value;
  ar_count: 0..NumReqs;
  r_count: 0..NumReqs;

-- Newest store older than request r, or 0
function newest_older_store(r: ReqIndex): Value;
var result: Value;
begin
  result := 0;
  for i: ReqIndex do
    if i < r & reqs[i].kind = Store & !write_error[i] & !reqs[i].dropped then
      result := i;
    endif;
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

function free_mshr(): 0..NumMshrs;
begin
  for m: MshrIndex do
    if !mshrs[m].busy then return m; endif;
  endfor;
  return 0;
end;

function open_mshr(): 0..NumMshrs;
begin
  for m: MshrIndex do
    if mshrs[m].busy & !mshrs[m].marked & mshrs[m].read != Returned then return m; endif;
  endfor;
  return 0;
end;

-- Entry into the LSU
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
      if HeldMark then
        for i: ReqIndex do
          if i < r & reqs[i].kind = Load & reqs[i].state = Held then
            reqs[i].marked := true;
          endif;
        endfor;
      endif;
    endif;
  end;
endruleset;

ruleset r: ReqIndex do
  -- A held read leaves once every older write is answered
  rule "load hit"
    reqs[r].kind = Load & reqs[r].state = Held & !older_write_pending(r) & l1_valid
  ==>
  begin
    reqs[r].state := Done;
    load_value[r] := l1_data;
  end;

  rule "load merge"
    reqs[r].kind = Load & reqs[r].state = Held & !older_write_pending(r) & !l1_valid
    & !reqs[r].marked & open_mshr() != 0
  ==>
  begin
    reqs[r].state := Sent;
    reqs[r].mshr := open_mshr();
  end;

  rule "load miss"
    reqs[r].kind = Load & reqs[r].state = Held & !older_write_pending(r) & !l1_valid
    & (reqs[r].marked | open_mshr() = 0) & free_mshr() != 0
  ==>
  var m: MshrIndex;
  begin
    m := free_mshr();
    mshrs[m].busy := true;
    mshrs[m].marked := reqs[r].marked;
    mshrs[m].read := InFlight;
    mshrs[m].failed_read := false;
    reqs[r].state := Sent;
    reqs[r].mshr := m;
    ar_count := ar_count + 1;
  end;

  -- A held write leaves once every older read has its data
  rule "store send"
    reqs[r].kind = Store & reqs[r].state = Held & !reqs[r].dropped & !older_read_pending(r)
  ==>
  begin
    reqs[r].state := Sent;
    write_sent[r] := true;
  end;

  -- A kill drops a store that has not reached AXI. Any held store may be
  -- dropped at any time, whatever its CTA's other requests do.
  rule "kill drops a held store"
    reqs[r].kind = Store & reqs[r].state = Held & !reqs[r].dropped
  ==>
  begin
    reqs[r].dropped := true;
    if DropRetires then
      reqs[r].state := Done;
      write_applied[r] := true;
    endif;
  end;

  -- The L2 applies writes in order on one ID
  rule "write apply"
    reqs[r].kind = Store & write_sent[r] & !write_applied[r]
    & forall i: ReqIndex do (i < r & reqs[i].kind = Store) -> write_applied[i] endforall
  ==>
  begin
    write_applied[r] := true;
    l2_data := r;
  end;

  rule "write error"
    reqs[r].kind = Store & write_sent[r] & !write_applied[r]
    & forall i: ReqIndex do (i < r & reqs[i].kind = Store) -> write_applied[i] endforall
  ==>
  begin
    write_applied[r] := true;
    write_error[r] := true;
  end;

  rule "write response"
    reqs[r].kind = Store & reqs[r].state = Sent & write_applied[r]
    & forall i: ReqIndex do (i < r & reqs[i].kind = Store) -> reqs[i].state = Done endforall
  ==>
  begin
    reqs[r].state := Done;
    write_sent[r] := false;
  end;
endruleset;

ruleset m: MshrIndex do
  rule "read serve"
    mshrs[m].busy & mshrs[m].read = InFlight
  ==>
  begin
    mshrs[m].read := Served;
    mshrs[m].data := l2_data;
  end;

  rule "read serve error"
    mshrs[m].busy & mshrs[m].read = InFlight
  ==>
  begin
    mshrs[m].read := Served;
    mshrs[m].failed_read := true;
    undefine mshrs[m].data;
  end;

  rule "read response"
    mshrs[m].busy & mshrs[m].read = Served
  ==>
  begin
    r_count := r_count + 1;
    if !mshrs[m].marked & !mshrs[m].failed_read then
      l1_valid := true;
      l1_data := mshrs[m].data;
    endif;
    for r: ReqIndex do
      if reqs[r].state = Sent & reqs[r].kind = Load & reqs[r].mshr = m then
        reqs[r].state := Done;
        reqs[r].failed := mshrs[m].failed_read;
        if !mshrs[m].failed_read then load_value[r] := mshrs[m].data; endif;
        reqs[r].mshr := 0;
      endif;
    endfor;
    mshrs[m].busy := false;
    mshrs[m].marked := false;
    mshrs[m].read := Idle;
    mshrs[m].failed_read := false;
    undefine mshrs[m].data;
  end;
endruleset;

startstate
begin
  for r: ReqIndex do
    reqs[r].kind := Load;
    reqs[r].state := Absent;
    reqs[r].marked := false;
    reqs[r].mshr := 0;
    reqs[r].failed := false;
    reqs[r].dropped := false;
    write_sent[r] := false;
    write_applied[r] := false;
    write_error[r] := false;
    undefine load_value[r];
  endfor;
  for m: MshrIndex do
    mshrs[m].busy := false;
    mshrs[m].marked := false;
    mshrs[m].read := Idle;
    mshrs[m].failed_read := false;
    undefine mshrs[m].data;
  endfor;
  entered := 0;
  l1_valid := false;
  undefine l1_data;
  l2_data := 0;
  ar_count := 0;
  r_count := 0;
end;

-- Every load returns the newest write older than it
invariant "load sees newest older write"
  forall r: ReqIndex do
    (reqs[r].kind = Load & reqs[r].state = Done & !reqs[r].failed)
      -> load_value[r] = newest_older_store(r)
  endforall;

-- A valid line holds the newest answered write
invariant "no stale line"
  l1_valid -> l1_data = l2_data;

-- Every read request is answered once
invariant "reads answered once"
  r_count <= ar_count;

-- No deadlock: requests left means a rule can fire
invariant "progress"
  (exists r: ReqIndex do reqs[r].state = Held | reqs[r].state = Sent endexists)
  -> (exists r: ReqIndex do
        (reqs[r].state = Held & reqs[r].kind = Store & !reqs[r].dropped & !older_read_pending(r))
      | (reqs[r].state = Held & reqs[r].kind = Load & !older_write_pending(r)
         & (l1_valid | (!reqs[r].marked & open_mshr() != 0) | free_mshr() != 0))
      | (reqs[r].state = Sent & reqs[r].kind = Store)
      | (reqs[r].state = Sent & reqs[r].kind = Load)
      endexists);

-- The run is over once every request is done
rule "finished"
  entered = NumReqs & forall r: ReqIndex do reqs[r].state = Done endforall
==>
begin
end;
