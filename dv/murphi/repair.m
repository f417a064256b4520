-- One center module k with the input module that feeds it and one output
-- module port behind it, carrying two classes, so two OM locations that share
-- the port's bank pool. Location 0 may be paused, and its pause ends only
-- once location 1 is not under repair, so location 1 must never wait for it.
-- Location 1 is never paused.
-- Up to three faults are allowed, each a cell dropped on the CM to OM link
-- with its drop notice, a lost OM to CM return or drop notice, or a lost CM to
-- IM return, so a loss can come during a repair. A lost OM to CM lane names
-- the port, which holds both locations here.
--
-- The input link and the CM bank are one count per location, and the CM to OM
-- link, the returns and the notices are counts per location, so order is not
-- modelled here (protocol.m checks it). The settling window of a location is
-- modelled as what its fixed latencies give: the location has no cell on the
-- link and no return or notice on the way back.

const
  LOCS: 2;
  LOC_CAP: 1;
  POOL: 1;
  CM_CAP: 2;
  FAULTS: 3;
  BUDGET: 3;
  OM_MAX: 1 + LOC_CAP;

type
  loc_t: 0..LOCS-1;
  cm_count_t: 0..CM_CAP;
  om_count_t: 0..OM_MAX;
  credit_t: 0..OM_MAX + FAULTS;
  im_count_t: 0..LOCS * CM_CAP + FAULTS;
  wrong_t: 0..FAULTS;
  fence_t: enum { SERVICE, DRAIN, FENCED, REPAIR, RESYNC };

var
  -- input module
  im_used: im_count_t;
  ret_ci: im_count_t;

  -- center module
  cm_cells: array [loc_t] of cm_count_t;
  om_count: array [loc_t] of credit_t;
  pending: array [loc_t] of boolean;

  -- link, output module and the way back
  on_link: array [loc_t] of om_count_t;
  om_cells: array [loc_t] of om_count_t;
  ret_oc: array [loc_t] of om_count_t;
  notice: array [loc_t] of om_count_t;
  paused: boolean;

  -- fence unit and software
  state: fence_t;
  fence_req: boolean;
  repair: boolean;
  budget: 0..BUDGET;
  faults: 0..FAULTS;

  -- checker state: returns lost since a count was last cleared
  om_wrong: array [loc_t] of wrong_t;
  im_wrong: wrong_t;

function pool_used(): 0..LOCS * OM_MAX;
var n: 0..LOCS * OM_MAX;
begin
  n := 0;
  for l: loc_t do
    if om_count[l] > 1 then n := n + om_count[l] - 1; end;
  end;
  return n;
end;

function om_pool_held(): 0..LOCS * OM_MAX;
var n: 0..LOCS * OM_MAX;
begin
  n := 0;
  for l: loc_t do
    if om_cells[l] > 1 then n := n + om_cells[l] - 1; end;
  end;
  return n;
end;

function om_owed(l: loc_t): credit_t;
begin
  return om_cells[l] + on_link[l] + ret_oc[l] + notice[l];
end;

function cm_held(): 0..LOCS * CM_CAP;
var n: 0..LOCS * CM_CAP;
begin
  n := 0;
  for l: loc_t do
    n := n + cm_cells[l];
  end;
  return n;
end;

function cm_empty(): boolean;
begin
  return forall l: loc_t do cm_cells[l] = 0 & on_link[l] = 0 end;
end;

function enabled(): boolean;
begin
  return state = SERVICE & !fence_req;
end;

-- A loss puts k under repair and sends a repair under way back to wait for
-- the OM locations. A lost OM to CM lane names the port, so both locations,
-- which the CM repairs at once, in service or not.
procedure lose(names_port: boolean);
begin
  if faults = 0 then
    error "fault without budget";
  end;
  faults := faults - 1;
  repair := true;
  if state = RESYNC then
    state := REPAIR;
  end;
  if names_port then
    for l: loc_t do
      pending[l] := true;
    end;
  end;
end;

-- traffic
ruleset l: loc_t do
  rule "im send"
    enabled() & cm_cells[l] < CM_CAP & im_used < LOCS * CM_CAP
  ==>
  begin
    im_used := im_used + 1;
    cm_cells[l] := cm_cells[l] + 1;
  end;

  rule "cm pick"
    cm_cells[l] > 0 & !pending[l]
    & (om_count[l] = 0 | (om_count[l] < OM_MAX & pool_used() < POOL))
  ==>
  begin
    cm_cells[l] := cm_cells[l] - 1;
    om_count[l] := om_count[l] + 1;
    on_link[l] := on_link[l] + 1;
    ret_ci := ret_ci + 1;
  end;

  rule "om arrive"
    on_link[l] > 0
  ==>
  begin
    on_link[l] := on_link[l] - 1;
    if om_cells[l] = OM_MAX then
      error "cell without room in its output module location";
    end;
    om_cells[l] := om_cells[l] + 1;
    if om_pool_held() > POOL then
      error "cell without room in the output module pool";
    end;
  end;

  rule "om drop"
    on_link[l] > 0 & faults > 0
  ==>
  begin
    faults := faults - 1;
    on_link[l] := on_link[l] - 1;
    notice[l] := notice[l] + 1;
  end;

  rule "egress"
    om_cells[l] > 0 & !(paused & l = 0)
  ==>
  begin
    om_cells[l] := om_cells[l] - 1;
    ret_oc[l] := ret_oc[l] + 1;
  end;

  rule "cm return"
    ret_oc[l] > 0
  ==>
  begin
    ret_oc[l] := ret_oc[l] - 1;
    if om_count[l] = 0 then
      error "output module return without a charge";
    end;
    om_count[l] := om_count[l] - 1;
  end;

  rule "lose return"
    ret_oc[l] > 0 & faults > 0
  ==>
  begin
    ret_oc[l] := ret_oc[l] - 1;
    om_wrong[l] := om_wrong[l] + 1;
    lose(true);
  end;

  rule "cm notice"
    notice[l] > 0
  ==>
  begin
    notice[l] := notice[l] - 1;
    if om_count[l] = 0 then
      error "drop notice without a charge";
    end;
    om_count[l] := om_count[l] - 1;
  end;

  rule "lose notice"
    notice[l] > 0 & faults > 0
  ==>
  begin
    notice[l] := notice[l] - 1;
    om_wrong[l] := om_wrong[l] + 1;
    lose(true);
  end;

  -- the settling window has passed with the location empty
  rule "clear location"
    pending[l] & om_owed(l) = 0
  ==>
  begin
    pending[l] := false;
    om_count[l] := 0;
    om_wrong[l] := 0;
  end;
end;

rule "pause starts"
  !paused
==>
begin
  paused := true;
end;

rule "pause ends"
  paused & !pending[1]
==>
begin
  paused := false;
end;

rule "im return"
  ret_ci > 0
==>
begin
  ret_ci := ret_ci - 1;
  if im_used = 0 then
    error "center module return without a charge";
  end;
  im_used := im_used - 1;
end;

rule "lose im return"
  ret_ci > 0 & faults > 0
==>
begin
  ret_ci := ret_ci - 1;
  im_wrong := im_wrong + 1;
  lose(false);
end;

-- software
rule "request fence"
  budget > 0 & !fence_req
==>
begin
  budget := budget - 1;
  fence_req := true;
end;

rule "clear fence"
  budget > 0 & fence_req
==>
begin
  budget := budget - 1;
  fence_req := false;
end;

-- fence unit
rule "drain"
  state = SERVICE & fence_req
==>
begin
  state := DRAIN;
end;

rule "drain ends"
  state = DRAIN & !repair & (!fence_req | im_used = 0)
==>
begin
  if fence_req then
    state := FENCED;
  else
    state := SERVICE;
  end;
end;

rule "unfence"
  state = FENCED & !repair & !fence_req
==>
begin
  state := SERVICE;
end;

rule "repair starts"
  (state = DRAIN | state = FENCED) & repair
==>
begin
  state := REPAIR;
end;

rule "locations repaired"
  state = REPAIR & forall l: loc_t do !pending[l] end
==>
begin
  state := RESYNC;
end;

rule "clear input module"
  state = RESYNC & cm_empty() & ret_ci = 0
==>
begin
  if cm_held() + ret_ci != 0 then
    error "input module count cleared with cells or returns in flight";
  end;
  im_used := 0;
  im_wrong := 0;
  repair := false;
  if fence_req then
    state := FENCED;
  else
    state := SERVICE;
  end;
end;

startstate
begin
  im_used := 0;
  ret_ci := 0;
  for l: loc_t do
    cm_cells[l] := 0;
    om_count[l] := 0;
    pending[l] := false;
    on_link[l] := 0;
    om_cells[l] := 0;
    ret_oc[l] := 0;
    notice[l] := 0;
    om_wrong[l] := 0;
  end;
  paused := false;
  im_wrong := 0;
  state := SERVICE;
  fence_req := false;
  repair := false;
  budget := BUDGET;
  faults := FAULTS;
end;

-- credits plus occupancy equal capacity, or exceed it by a lost return
invariant "output module counts exceed their cells by the returns lost"
  forall l: loc_t do
    om_count[l] = om_owed(l) + om_wrong[l]
  end;

invariant "input module count exceeds its cells by the returns lost"
  im_used = cm_held() + ret_ci + im_wrong;

invariant "a wrong count is under repair"
  (im_wrong = 0 & forall l: loc_t do om_wrong[l] = 0 end) | repair;

invariant "a wrong output module count is repaired in the CM"
  forall l: loc_t do om_wrong[l] = 0 | pending[l] end;

invariant "the IMs' counts wait for the OM locations"
  state != RESYNC | forall l: loc_t do !pending[l] end;

-- progress
liveness "a location whose port is not paused leaves its repair"
  !pending[1];

liveness "the repair ends once the module is fenced"
  !repair | state = SERVICE;

liveness "the OM locations are repaired in service too"
  forall l: loc_t do !pending[l] end;

-- reachability of the cases above
cover "the unpaused location is repaired while the paused one waits"
  state = REPAIR & pending[0] & !pending[1] & paused & om_cells[0] > 0 & om_wrong[0] = 0
  & cm_cells[1] > 0;

cover "a lost output module return is repaired"
  om_wrong[1] > 0 & state = REPAIR;

cover "a lost return leaves a location without room while the pool is held"
  paused & om_cells[0] = OM_MAX & om_wrong[1] > 0 & om_owed(1) = 0 & cm_cells[1] > 0;

cover "a fence is cleared during the repair and takes effect after it"
  state = RESYNC & !fence_req;

cover "a drop notice reverses its charge"
  exists l: loc_t do notice[l] > 0 end;
