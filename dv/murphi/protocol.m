-- A link and the bank behind it are one FIFO here, and the two center
-- module to output module links are one FIFO in departure order, which is
-- what links of equal fixed latency give.
--
-- Order is checked on one pair of consecutive cells of a queue at a time,
-- chosen at grant. A queue that reorders any two of its cells also reorders
-- some consecutive pair, so tracking pairs is enough and keeps the other
-- cells anonymous.

const
  INPUTS: 2;
  CMS: 2;
  BANK_CAP: 1;
  CM_CAP: 2;
  OM_CAP: 1;
  BUDGET: 3;
  TAG_CAP: CMS * OM_CAP;

type
  in_t: scalarset(INPUTS);
  cm_t: scalarset(CMS);
  cm_count_t: 0..CM_CAP;
  om_count_t: 0..OM_CAP;
  budget_t: 0..BUDGET;
  outstanding_t: 0..CM_CAP + TAG_CAP;

  mark_t: enum { PLAIN, FIRST, SECOND };
  track_t: enum { NOT_TRACKING, FIRST_GRANTED, BOTH_GRANTED, SECOND_LEFT };

  cell_t: record
    src: in_t;
    mark: mark_t;
  end;

  cm_fifo_t: record
    n: cm_count_t;
    e: array [0..CM_CAP-1] of cell_t;
  end;

  om_fifo_t: record
    n: om_count_t;
    e: array [0..OM_CAP-1] of cell_t;
  end;

  tag_fifo_t: record
    n: 0..TAG_CAP;
    e: array [0..TAG_CAP-1] of cm_t;
  end;

  ctl_t: enum { DRAIN, RESUME };

  ctl_fifo_t: record
    n: budget_t;
    e: array [0..BUDGET-1] of ctl_t;
  end;

  fence_t: enum { IN_SERVICE, DRAINING, FENCED };

var
  -- input module
  bank: array [in_t] of 0..BANK_CAP;
  pin: array [in_t] of cm_t;
  inflight: array [in_t] of cm_count_t;
  held: array [in_t] of boolean;
  credit_used: array [cm_t] of cm_count_t;
  sel_valid: boolean;
  sel_queue: in_t;
  sel_cm: cm_t;
  drain: array [cm_t] of boolean;
  ack_due: array [cm_t] of boolean;

  -- center modules, with the link in front of each
  cm_loc: array [cm_t] of cm_fifo_t;
  om_used: array [cm_t] of om_count_t;
  ret_ci: array [cm_t] of array [in_t] of cm_count_t;

  -- output module, with the links in front of it
  om_loc: array [cm_t] of om_fifo_t;
  tags: tag_fifo_t;
  ret_oc: array [cm_t] of om_count_t;

  -- checker state
  outstanding: array [in_t] of outstanding_t;
  track: track_t;
  track_queue: in_t;

  -- fence unit and software
  fence: array [cm_t] of fence_t;
  pending: array [cm_t] of budget_t;
  ctl: array [cm_t] of ctl_fifo_t;
  acks: array [cm_t] of budget_t;
  budget: budget_t;

-- fifo helpers
procedure cm_pop(var f: cm_fifo_t);
var i: cm_count_t;
begin
  i := 0;
  while i + 1 < f.n do
    f.e[i] := f.e[i + 1];
    i := i + 1;
  end;
  f.n := f.n - 1;
  undefine f.e[f.n];
end;

procedure om_pop(var f: om_fifo_t);
var i: om_count_t;
begin
  i := 0;
  while i + 1 < f.n do
    f.e[i] := f.e[i + 1];
    i := i + 1;
  end;
  f.n := f.n - 1;
  undefine f.e[f.n];
end;

procedure tag_pop(var f: tag_fifo_t);
var i: 0..TAG_CAP;
begin
  i := 0;
  while i + 1 < f.n do
    f.e[i] := f.e[i + 1];
    i := i + 1;
  end;
  f.n := f.n - 1;
  undefine f.e[f.n];
end;

procedure ctl_pop(var f: ctl_fifo_t);
var i: budget_t;
begin
  i := 0;
  while i + 1 < f.n do
    f.e[i] := f.e[i + 1];
    i := i + 1;
  end;
  f.n := f.n - 1;
  undefine f.e[f.n];
end;

procedure ctl_push(var f: ctl_fifo_t; c: ctl_t);
begin
  if f.n = BUDGET then
    error "control queue overflow";
  end;
  f.e[f.n] := c;
  f.n := f.n + 1;
end;

-- counting helpers
function cm_cells(j: cm_t; q: in_t): cm_count_t;
var n: cm_count_t;
begin
  n := 0;
  for i: 0..CM_CAP-1 do
    if i < cm_loc[j].n then
      if cm_loc[j].e[i].src = q then n := n + 1; end;
    end;
  end;
  return n;
end;

function queue_cells_past_grant(q: in_t): outstanding_t;
var n: outstanding_t;
begin
  n := 0;
  for j: cm_t do
    n := n + cm_cells(j, q);
    for i: 0..OM_CAP-1 do
      if i < om_loc[j].n then
        if om_loc[j].e[i].src = q then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

function returns_from(j: cm_t): 0..INPUTS * CM_CAP;
var n: 0..INPUTS * CM_CAP;
begin
  n := 0;
  for q: in_t do
    n := n + ret_ci[j][q];
  end;
  return n;
end;

function om_stored(): 0..TAG_CAP;
var n: 0..TAG_CAP;
begin
  n := 0;
  for j: cm_t do
    n := n + om_loc[j].n;
  end;
  return n;
end;

function fabric_empty(): boolean;
begin
  return forall q: in_t do bank[q] = 0 & inflight[q] = 0 end
       & forall j: cm_t do credit_used[j] = 0 & om_used[j] = 0 end
       & tags.n = 0 & !sel_valid;
end;

-- arrivals
ruleset q: in_t do
  rule "arrive"
    bank[q] < BANK_CAP
  ==>
  begin
    bank[q] := bank[q] + 1;
  end;
end;

-- dispatcher read-ahead picks a queue and link
ruleset q: in_t; j: cm_t do
  rule "select"
    !sel_valid & bank[q] > 0 & !held[q] & !drain[j]
    & (inflight[q] = 0 | pin[q] = j)
    & credit_used[j] < CM_CAP
  ==>
  begin
    sel_valid := true;
    sel_queue := q;
    sel_cm := j;
  end;
end;

-- a backlogged queue sharing its link while another link idles is held
-- until its in-flight count is zero, then placed again
ruleset q: in_t do
  rule "hold"
    !held[q] & inflight[q] > 0 & bank[q] > 0
    & exists other: in_t do
        other != q & inflight[other] > 0 & pin[other] = pin[q] & bank[other] > 0
      end
    & exists j: cm_t do
        j != pin[q] & !drain[j] & credit_used[j] = 0
      end
  ==>
  begin
    held[q] := true;
  end;
end;

-- the grant stage does not look at drain again
ruleset start_pair: boolean do
  rule "grant"
    sel_valid & (!start_pair | track = NOT_TRACKING)
  ==>
  var q: in_t;
      j: cm_t;
      c: cell_t;
  begin
    q := sel_queue;
    j := sel_cm;
    if credit_used[j] = CM_CAP then
      error "grant without credit";
    end;
    if inflight[q] > 0 & pin[q] != j then
      error "grant to a second center module";
    end;
    credit_used[j] := credit_used[j] + 1;
    inflight[q] := inflight[q] + 1;
    pin[q] := j;
    bank[q] := bank[q] - 1;

    c.src := q;
    c.mark := PLAIN;
    if start_pair then
      c.mark := FIRST;
      track := FIRST_GRANTED;
      track_queue := q;
    elsif track = FIRST_GRANTED then
      if track_queue = q then
        c.mark := SECOND;
        track := BOTH_GRANTED;
      end;
    end;
    outstanding[q] := outstanding[q] + 1;

    if cm_loc[j].n = CM_CAP then
      error "cell without room in the center module";
    end;
    cm_loc[j].e[cm_loc[j].n] := c;
    cm_loc[j].n := cm_loc[j].n + 1;

    sel_valid := false;
    undefine sel_queue;
    undefine sel_cm;
  end;
end;

-- center module output
ruleset j: cm_t do
  rule "cm send"
    cm_loc[j].n > 0 & om_used[j] < OM_CAP
  ==>
  var c: cell_t;
  begin
    c := cm_loc[j].e[0];
    cm_pop(cm_loc[j]);
    om_used[j] := om_used[j] + 1;
    ret_ci[j][c.src] := ret_ci[j][c.src] + 1;

    if om_loc[j].n = OM_CAP then
      error "cell without room in the output module";
    end;
    om_loc[j].e[om_loc[j].n] := c;
    om_loc[j].n := om_loc[j].n + 1;
    if tags.n = TAG_CAP then
      error "tag fifo overflow";
    end;
    tags.e[tags.n] := j;
    tags.n := tags.n + 1;
  end;

  rule "cm return"
    ret_oc[j] > 0
  ==>
  begin
    ret_oc[j] := ret_oc[j] - 1;
    if om_used[j] = 0 then
      error "output module return without a charge";
    end;
    om_used[j] := om_used[j] - 1;
  end;
end;

-- egress, may stall for pause at any time
rule "egress send"
  tags.n > 0
==>
var j: cm_t;
    c: cell_t;
begin
  j := tags.e[0];
  tag_pop(tags);
  if om_loc[j].n = 0 then
    error "tag names an empty location";
  end;
  c := om_loc[j].e[0];
  om_pop(om_loc[j]);
  ret_oc[j] := ret_oc[j] + 1;

  if outstanding[c.src] = 0 then
    error "cell delivered twice";
  end;
  outstanding[c.src] := outstanding[c.src] - 1;
  switch c.mark
  case FIRST:
    if track = BOTH_GRANTED then
      track := SECOND_LEFT;
    else
      track := NOT_TRACKING;
      undefine track_queue;
    end;
  case SECOND:
    if track != SECOND_LEFT then
      error "cell overtook an earlier cell of its queue";
    end;
    track := NOT_TRACKING;
    undefine track_queue;
  end;
end;

-- returns reach the input module
ruleset j: cm_t; q: in_t do
  rule "im return"
    ret_ci[j][q] > 0
  ==>
  begin
    ret_ci[j][q] := ret_ci[j][q] - 1;
    if credit_used[j] = 0 then
      error "center module return without a charge";
    end;
    if inflight[q] = 0 | pin[q] != j then
      error "return for a queue not pinned there";
    end;
    credit_used[j] := credit_used[j] - 1;
    inflight[q] := inflight[q] - 1;
    if inflight[q] = 0 then
      undefine pin[q];
      held[q] := false;
    end;
  end;
end;

-- software
ruleset j: cm_t do
  rule "request fence"
    budget > 0 & forall k: cm_t do fence[k] = IN_SERVICE end
  ==>
  begin
    budget := budget - 1;
    fence[j] := DRAINING;
    pending[j] := pending[j] + 1;
    ctl_push(ctl[j], DRAIN);
  end;

  rule "clear fence"
    budget > 0 & fence[j] != IN_SERVICE
  ==>
  begin
    budget := budget - 1;
    fence[j] := IN_SERVICE;
    ctl_push(ctl[j], RESUME);
  end;
end;

rule "software stops"
  budget > 0
==>
begin
  budget := 0;
end;

-- input module side of the fence
ruleset j: cm_t do
  rule "im control"
    ctl[j].n > 0
  ==>
  begin
    switch ctl[j].e[0]
    case DRAIN:
      if drain[j] | ack_due[j] then
        error "drain while draining";
      end;
      drain[j] := true;
      ack_due[j] := true;
    case RESUME:
      if !drain[j] then
        error "resume while in service";
      end;
      drain[j] := false;
      -- a report still due goes out at once and the fence unit drops it
      if ack_due[j] then
        ack_due[j] := false;
        acks[j] := acks[j] + 1;
      end;
    end;
    ctl_pop(ctl[j]);
  end;

  rule "im drained"
    ack_due[j] & credit_used[j] = 0 & !(sel_valid & sel_cm = j)
  ==>
  begin
    ack_due[j] := false;
    acks[j] := acks[j] + 1;
  end;

  rule "fence report"
    acks[j] > 0
  ==>
  begin
    acks[j] := acks[j] - 1;
    if pending[j] = 0 then
      error "drained report without a request";
    end;
    pending[j] := pending[j] - 1;
    if pending[j] = 0 & fence[j] = DRAINING then
      fence[j] := FENCED;
    end;
  end;
end;

startstate
begin
  for q: in_t do
    bank[q] := 0;
    undefine pin[q];
    inflight[q] := 0;
    held[q] := false;
    outstanding[q] := 0;
  end;
  for j: cm_t do
    credit_used[j] := 0;
    drain[j] := false;
    ack_due[j] := false;
    cm_loc[j].n := 0;
    undefine cm_loc[j].e;
    om_used[j] := 0;
    for q: in_t do
      ret_ci[j][q] := 0;
    end;
    om_loc[j].n := 0;
    undefine om_loc[j].e;
    ret_oc[j] := 0;
    fence[j] := IN_SERVICE;
    pending[j] := 0;
    ctl[j].n := 0;
    undefine ctl[j].e;
    acks[j] := 0;
  end;
  sel_valid := false;
  undefine sel_queue;
  undefine sel_cm;
  tags.n := 0;
  undefine tags.e;
  track := NOT_TRACKING;
  undefine track_queue;
  budget := BUDGET;
end;

-- exclusive occupancy
invariant "a queue has cells in at most one center module"
  forall q: in_t do
    forall j: cm_t do
      (cm_cells(j, q) = 0 & ret_ci[j][q] = 0)
      | (inflight[q] > 0 & pin[q] = j)
    end
  end;

invariant "in-flight count matches the pinned center module"
  forall q: in_t do
    inflight[q] = 0
    | inflight[q] = cm_cells(pin[q], q) + ret_ci[pin[q]][q]
  end;

-- credits plus occupancy equal capacity
invariant "center module credits"
  forall j: cm_t do
    credit_used[j] = cm_loc[j].n + returns_from(j)
  end;

invariant "output module credits"
  forall j: cm_t do
    om_used[j] = om_loc[j].n + ret_oc[j]
  end;

invariant "one tag per stored cell"
  tags.n = om_stored();

-- no loss or duplication
invariant "granted cells are conserved"
  forall q: in_t do
    queue_cells_past_grant(q) = outstanding[q]
  end;

-- fence safety
invariant "a fenced center module has nothing in flight"
  forall j: cm_t do
    fence[j] != FENCED
    | (credit_used[j] = 0 & cm_loc[j].n = 0 & returns_from(j) = 0
       & drain[j] & !(sel_valid & sel_cm = j))
  end;

invariant "one center module stays in service"
  exists j: cm_t do fence[j] = IN_SERVICE end;

-- progress
liveness "the fabric can always drain"
  fabric_empty();

liveness "a drain completes while the output module drains"
  budget > 0 | forall j: cm_t do fence[j] != DRAINING end;

-- reachability of the cases above
cover "a queue is held"
  exists q: in_t do held[q] end;

cover "both queues pinned to one center module"
  exists q: in_t do
    exists other: in_t do
      q != other & inflight[q] > 0 & inflight[other] > 0 & pin[q] = pin[other]
    end
  end;

cover "a report from an earlier request is in flight"
  exists j: cm_t do pending[j] > 1 end;

cover "fenced while the output module still holds its cells"
  exists j: cm_t do fence[j] = FENCED & om_used[j] > 0 end;

cover "a tracked pair reaches the output module"
  track = SECOND_LEFT;
