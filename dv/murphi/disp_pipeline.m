-- Cycle-level model of the flo_im_disp read-ahead pipeline.
--
-- One input module with two banks, two center modules, two classes and one
-- output module. Bank 0 holds queue 0 (port 0, class 0) and queue 1 (port 1,
-- class 0), and bank 1 holds queue 2 (port 0, class 1), each with its own
-- location in every center module. The location of queue 1 takes one cell, so
-- it has credit for one cell and never for two. Stage A picks one pinned
-- candidate per bank, class and center module and one free candidate per bank
-- and class by round robin. It also finds the class-0 turn of bank 0, the
-- first eligible class-0 queue from a pointer that passes a queue only when
-- it is granted, and while the bank is urgent it offers that queue alone. It
-- picks the link an urgent free candidate will claim, the link of its claim
-- dropped in the slot before or else the first by the link order of the slot
-- before. Stage B runs the class-0 pass beside the correction for the
-- matching in stage D, and the second pass with the kept class-0 requests in
-- its pinned level. No pool is shared here, so the correction drops a class-0
-- offer only for a grant of its own location, and a class-1 offer for any
-- grant on its link that leaves it less than two credits. A dropped urgent
-- claim leaves its link idle in the second pass. Both passes are done in stage
-- B, because stage C reads nothing that changes after stage B registers its
-- results. Stage D writes the tables, so a grant is on the outputs four cycles
-- after stage A. The enables pass an input register before stage A reads them.
--
-- Left out, to keep the run within five minutes: the round-robin pointers
-- of bank 0's pinned candidates, which share the one pointer of its free
-- candidate here, and the class-0 bound of queue 0, which is checked on
-- queue 1 alone. Left out as well: multicast, the fence, a class-1 queue in bank 0 and a class-0
-- queue in bank 1, the hold rule, the spread of free queues over crosspoint
-- banks, which never narrows a choice of two center modules, the pool shared
-- between locations and the summed cap (each location has a cap of its own),
-- and the links, which are taken as zero latency because every link of a
-- stage has the same latency. A return reaches the dispatcher one cycle after
-- its cell leaves, not two, to keep the run short, and a cell can leave in
-- either cycle of a slot, so returns still land in both phases. A center
-- module sends the head cell of any of its locations, one per slot, or none.
-- Progress is checked as a liveness property (a state with every queue empty
-- stays reachable), not as a bound, because the center modules may hold a
-- cell for ever. The class-0 bound is checked on queue 1: when stage A
-- finds it with a cell and credit on a link it may use, it is granted in the
-- matching of at most LATE_SLOTS such slots. The urgent
-- count of the bank saturates at URGENT_SLOTS, 1 here against 64 in the
-- design. The bound is one turn of URGENT_SLOTS + 4 slots for each class-0
-- queue of the bank.

const
  BANKS: 2;
  CMS: 2;
  CLASSES: 2;
  QUEUES: 3;
  LOCS: 3;
  QMAX: 2;
  CAP: 2;
  SEQ: 4;
  RET_LAT: 1;
  URGENT_SLOTS: 1;
  LATE_SLOTS: 2 * (URGENT_SLOTS + 4);

type
  bank_t: 0..BANKS-1;
  cm_t: 0..CMS-1;
  class_t: 0..CLASSES-1;
  queue_t: 0..QUEUES-1;
  loc_t: 0..LOCS-1;
  seq_t: 0..SEQ-1;
  count_t: 0..QMAX;
  used_t: 0..CAP;
  urgent_t: 0..URGENT_SLOTS;
  late_t: 0..LATE_SLOTS;
  slot_t: 0..CAP;
  level_t: 0..3;

  cell_t: record
    queue: queue_t;
    seq: seq_t;
  end;

  ret_t: record
    vld: boolean;
    queue: queue_t;
  end;

  grant_t: record
    vld: boolean;
    queue: queue_t;
    link: cm_t;
  end;

  link_vec_t: array[cm_t] of boolean;
  req_t: array[bank_t] of link_vec_t;
  order_t: array[cm_t] of cm_t;
  bank_vec_t: array[bank_t] of boolean;

  -- candidates of one bank and class
  cand_t: record
    pin_vld: link_vec_t;
    pin_queue: array[cm_t] of queue_t;
    pin_two: link_vec_t;
    pin_cred2: link_vec_t;
    free_vld: boolean;
    free_queue: queue_t;
    free_two: boolean;
    free_req: link_vec_t;
    free_cred2: link_vec_t;
    least_vld: boolean;
    least: cm_t;
  end;

  stage_a_t: record
    vld: boolean;
    cand: array[bank_t] of array[class_t] of cand_t;
    turn_vld: boolean;
    turn_q: queue_t;
    turn_two: boolean;
    en: link_vec_t;
    order: order_t;
    rot: bank_t;
  end;

  stage_g_t: record
    vld: boolean;
    gnt: array[bank_t] of grant_t;
    en: link_vec_t;
    fwait: array[bank_t] of array[class_t] of boolean;
    turn: boolean;
  end;

  wave_t: record
    gnt: req_t;
    rows: bank_vec_t;
    cols: link_vec_t;
  end;

var
  phase_read: boolean;
  rot: bank_t;
  order_vld: boolean;
  order_prev: order_t;

  -- input-module queues and output-port order check
  count: array[queue_t] of count_t;
  head: array[queue_t] of seq_t;

  -- pin table, round robin, starvation counts and credit counters
  pin: array[queue_t] of cm_t;
  inflight: array[queue_t] of slot_t;
  free_ptr: boolean;
  turn_ptr: boolean;
  keep_vld: boolean;
  keep_link: cm_t;
  urgent: array[bank_t] of array[class_t] of urgent_t;
  used: array[cm_t] of array[loc_t] of used_t;

  -- retry bound of one class-0 queue, chosen at reset
  watch: queue_t;
  late: late_t;

  -- center modules, return network and enables
  fifo: array[cm_t] of array[loc_t] of array[0..CAP-1] of cell_t;
  flen: array[cm_t] of array[loc_t] of slot_t;
  sent: array[cm_t] of boolean;
  ret: array[cm_t] of array[0..RET_LAT-1] of ret_t;
  en_in: link_vec_t;

  -- pipeline registers
  sa: stage_a_t;
  sb: stage_g_t;
  sc: stage_g_t;

-- queue layout
function qbank(q: queue_t): bank_t;
begin
  if q = 2 then return 1; end;
  return 0;
end;

function qclass(q: queue_t): class_t;
begin
  if q = 2 then return 1; end;
  return 0;
end;

function qloc(q: queue_t): loc_t;
begin
  return q;
end;

-- position in the round robin of bank 0, class 0
function qslot(q: queue_t): boolean;
begin
  return q = 1;
end;

function qmax(q: queue_t): count_t;
begin
  if q = 1 then return 1; end;
  return QMAX;
end;

function cap(l: loc_t): used_t;
begin
  if l = 1 then return 1; end;
  return CAP;
end;

function credit1(q: queue_t; j: cm_t): boolean;
begin
  return used[j][qloc(q)] < cap(qloc(q));
end;

function credit2(q: queue_t; j: cm_t): boolean;
begin
  return used[j][qloc(q)] + 1 < cap(qloc(q));
end;

function load(j: cm_t): 0..LOCS*CAP;
var
  sum: 0..LOCS*CAP;
begin
  sum := 0;
  for l: loc_t do
    sum := sum + used[j][l];
  end;
  return sum;
end;

function returns_to(j: cm_t; l: loc_t): 0..RET_LAT;
var
  n: 0..RET_LAT;
begin
  n := 0;
  for k: 0..RET_LAT-1 do
    if ret[j][k].vld then
      if qloc(ret[j][k].queue) = l then n := n + 1; end;
    end;
  end;
  return n;
end;

function cells_of(q: queue_t): 0..CMS*(CAP+RET_LAT);
var
  n: 0..CMS*(CAP+RET_LAT);
begin
  n := 0;
  for j: cm_t do
    for k: 0..CAP-1 do
      if k < flen[j][qloc(q)] then
        if fifo[j][qloc(q)][k].queue = q then n := n + 1; end;
      end;
    end;
    for k: 0..RET_LAT-1 do
      if ret[j][k].vld then
        if ret[j][k].queue = q then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

function pinned_elig(q: queue_t; j: cm_t): boolean;
begin
  return count[q] > 0 & inflight[q] > 0 & pin[q] = j & credit1(q, j) & en_in[j];
end;

function free_elig(q: queue_t): boolean;
begin
  return count[q] > 0 & inflight[q] = 0
    & ((en_in[0] & credit1(q, 0)) | (en_in[1] & credit1(q, 1)));
end;

function class0_elig(q: queue_t): boolean;
begin
  if free_elig(q) then return true; end;
  if inflight[q] > 0 then return pinned_elig(q, pin[q]); end;
  return false;
end;

procedure clear_stage_a(var s: stage_a_t);
begin
  undefine s;
  s.vld := false;
end;

procedure clear_stage_g(var s: stage_g_t);
begin
  undefine s;
  s.vld := false;
end;

procedure clear_cand(var c: cand_t);
begin
  undefine c;
  for j: cm_t do
    c.pin_vld[j] := false;
    c.free_req[j] := false;
  end;
  c.free_vld := false;
  c.least_vld := false;
end;

procedure set_pin(var c: cand_t; q: queue_t; j: cm_t);
begin
  c.pin_vld[j] := true;
  c.pin_queue[j] := q;
  c.pin_two[j] := count[q] >= 2;
  c.pin_cred2[j] := credit2(q, j);
end;

procedure set_free(var c: cand_t; q: queue_t);
begin
  c.free_vld := true;
  c.free_queue := q;
  c.free_two := count[q] >= 2;
  for j: cm_t do
    c.free_req[j] := en_in[j] & credit1(q, j);
    c.free_cred2[j] := credit2(q, j);
  end;

  -- link for the starvation bound, the link of a dropped claim or else by the
  -- order of the slot before
  if keep_vld & qclass(q) = 0 then
    if c.free_req[keep_link] then
      c.least_vld := true;
      c.least := keep_link;
    end;
  end;
  if order_vld then
    for r: cm_t do
      if !c.least_vld & c.free_req[order_prev[r]] then
        c.least_vld := true;
        c.least := order_prev[r];
      end;
    end;
  end;
end;

-- stage a: candidates from the registered tables
procedure stage_a(var s: stage_a_t);
var
  first: queue_t;
  second: queue_t;
begin
  s.vld := true;
  s.rot := rot;
  for j: cm_t do
    s.en[j] := en_in[j];
  end;

  -- least loaded first, ties by the rotating start
  if load(1) < load(0) | (load(1) = load(0) & rot = 1) then
    s.order[0] := 1;
    s.order[1] := 0;
  else
    s.order[0] := 0;
    s.order[1] := 1;
  end;

  for a: bank_t do
    for c: class_t do
      clear_cand(s.cand[a][c]);
    end;
  end;

  -- bank 0 class 0, the turn queue alone while urgent, else round robin
  s.turn_vld := false;
  undefine s.turn_q;
  undefine s.turn_two;
  if turn_ptr then first := 1; second := 0; else first := 0; second := 1; end;
  if !class0_elig(first) then
    first := second;
  end;
  if class0_elig(first) then
    s.turn_vld := true;
    s.turn_q := first;
    s.turn_two := count[first] >= 2;
  end;
  if urgent[0][0] = URGENT_SLOTS then
    if s.turn_vld then
      if free_elig(first) then
        set_free(s.cand[0][0], first);
      else
        set_pin(s.cand[0][0], first, pin[first]);
      end;
    end;
  else
    for j: cm_t do
      if free_ptr then first := 1; second := 0; else first := 0; second := 1; end;
      if pinned_elig(first, j) then
        set_pin(s.cand[0][0], first, j);
      elsif pinned_elig(second, j) then
        set_pin(s.cand[0][0], second, j);
      end;
    end;
    if free_ptr then first := 1; second := 0; else first := 0; second := 1; end;
    if free_elig(first) then
      set_free(s.cand[0][0], first);
    elsif free_elig(second) then
      set_free(s.cand[0][0], second);
    end;
  end;

  -- bank 1, class 1
  for q: 2..2 do
    for j: cm_t do
      if pinned_elig(q, j) then
        set_pin(s.cand[qbank(q)][qclass(q)], q, j);
      end;
    end;
    if free_elig(q) then
      set_free(s.cand[qbank(q)][qclass(q)], q);
    end;
  end;

  -- retry bound, counted in the slots in which stage a finds a class-0 queue
  -- with a cell and credit
  if count[watch] = 0 then
    late := 0;
  elsif (inflight[watch] > 0 & pinned_elig(watch, pin[watch])) | free_elig(watch) then
    assert late < LATE_SLOTS "class-0 queue with a cell and credit not granted in time";
    late := late + 1;
  end;

  order_vld := true;
  order_prev := s.order;
  keep_vld := false;
  undefine keep_link;
end;

-- one sub-pass of the wrapped wavefront, rows rotated, columns by load rank,
-- and for a free sub-pass the rows that request moved to the top
procedure wavefront(req: req_t; order: order_t; r: bank_t; pack: boolean;
                    var w: wave_t);
var
  row_bank: array[bank_t] of bank_t;
  active: bank_vec_t;
  a: bank_t;
  j: cm_t;
begin
  for i: bank_t do
    row_bank[i] := (i + r) % BANKS;
  end;
  if pack then
    for a0: bank_t do
      active[a0] := req[a0][0] | req[a0][1];
    end;
    if !active[row_bank[0]] & active[row_bank[1]] then
      a := row_bank[0];
      row_bank[0] := row_bank[1];
      row_bank[1] := a;
    end;
  end;
  for a0: bank_t do
    for j0: cm_t do
      w.gnt[a0][j0] := false;
    end;
  end;
  for d: 0..CMS-1 do
    for i: bank_t do
      a := row_bank[i];
      j := order[(i + d) % CMS];
      if req[a][j] & w.rows[a] & w.cols[j] then
        w.rows[a] := false;
        w.cols[j] := false;
        w.gnt[a][j] := true;
      end;
    end;
  end;
end;

-- stage b: both passes on the candidates as stage a read them, with the
-- correction for the matching in stage d
procedure stage_b(var s: stage_g_t; var kept0: boolean);
var
  pin_ok: array[bank_t] of array[class_t] of link_vec_t;
  free_fix: array[bank_t] of array[class_t] of link_vec_t;
  free_ok: array[bank_t] of array[class_t] of link_vec_t;
  urgent_on: array[bank_t] of array[class_t] of boolean;
  urgent_link: array[bank_t] of array[class_t] of link_vec_t;
  hit: link_vec_t;
  hit_queue: array[cm_t] of queue_t;
  want0: bank_vec_t;
  claim0: link_vec_t;
  claim1: link_vec_t;
  req_pin0: req_t;
  req_free0: req_t;
  ok_pin0: req_t;
  req_pin1: req_t;
  req_free1: req_t;
  w: wave_t;
  gnt_level: array[bank_t] of level_t;
  gnt_link: array[bank_t] of cm_t;
  gnt_any: bank_vec_t;
  rows: bank_vec_t;
  cols: link_vec_t;
  same: boolean;
  found: boolean;
  is_free: boolean;
  cls: class_t;
  k: cm_t;
  q: queue_t;
begin
  -- locations the matching in stage d writes, each of one queue here
  for j: cm_t do
    hit[j] := false;
    undefine hit_queue[j];
  end;
  if sc.vld then
    for a: bank_t do
      if sc.gnt[a].vld then
        hit[sc.gnt[a].link] := true;
        hit_queue[sc.gnt[a].link] := sc.gnt[a].queue;
      end;
    end;
  end;

  -- correction
  for a: bank_t do
    for c: class_t do
      for j: cm_t do
        pin_ok[a][c][j] := false;
        free_fix[a][c][j] := false;
        if sa.cand[a][c].pin_vld[j] then
          same := sc.vld & sc.gnt[a].vld & sc.gnt[a].queue = sa.cand[a][c].pin_queue[j];
          pin_ok[a][c][j] :=
            (!same | (sa.cand[a][c].pin_two[j] & sc.gnt[a].link = j))
            & (!hit[j] | (c = 0 & hit_queue[j] != sa.cand[a][c].pin_queue[j])
               | sa.cand[a][c].pin_cred2[j]);
        end;
        if sa.cand[a][c].free_vld & sa.cand[a][c].free_req[j] then
          same := sc.vld & sc.gnt[a].vld & sc.gnt[a].queue = sa.cand[a][c].free_queue;
          free_fix[a][c][j] :=
            (!same | (sa.cand[a][c].free_two & sc.gnt[a].link = j))
            & (!hit[j] | (c = 0 & hit_queue[j] != sa.cand[a][c].free_queue)
               | sa.cand[a][c].free_cred2[j]);
        end;
      end;
    end;
  end;

  -- An urgent bank's class-0 candidate claims its pinned link or its least
  -- loaded link before the correction, and an urgent free queue of class 1
  -- its least loaded link after it. A class-0 slot counts toward the urgent
  -- rule unless the offer is the queue granted in stage d without a second
  -- cell.
  for j: cm_t do
    claim0[j] := false;
    claim1[j] := false;
  end;
  for a: bank_t do
    want0[a] := false;
    if a = 0 & sa.turn_vld then
      want0[a] := true;
      if sc.vld then
        if sc.gnt[a].vld then
          if sc.gnt[a].queue = sa.turn_q & !sa.turn_two then want0[a] := false; end;
        end;
      end;
    end;
    for c: class_t do
      if c = 0 then
        urgent_on[a][c] := urgent[a][c] = URGENT_SLOTS
          & ((sa.cand[a][c].free_vld & sa.cand[a][c].least_vld)
             | sa.cand[a][c].pin_vld[0] | sa.cand[a][c].pin_vld[1]);
      else
        urgent_on[a][c] := urgent[a][c] = URGENT_SLOTS & sa.cand[a][c].least_vld
          & free_fix[a][c][sa.cand[a][c].least];
      end;
      for j: cm_t do
        if c = 0 & !sa.cand[a][c].free_vld then
          urgent_link[a][c][j] := urgent_on[a][c] & sa.cand[a][c].pin_vld[j];
        else
          urgent_link[a][c][j] := urgent_on[a][c] & sa.cand[a][c].least = j;
        end;
        free_ok[a][c][j] := !urgent_on[a][c] & free_fix[a][c][j];
        if urgent_link[a][c][j] then
          if c = 0 then claim0[j] := true; else claim1[j] := true; end;
        end;
      end;
    end;
  end;

  -- requests per level
  for a: bank_t do
    for j: cm_t do
      if urgent_on[a][0] then
        req_pin0[a][j] := urgent_link[a][0][j];
        req_free0[a][j] := false;
        ok_pin0[a][j] := free_fix[a][0][j] | pin_ok[a][0][j];
      else
        req_pin0[a][j] := sa.cand[a][0].pin_vld[j] & !claim0[j];
        req_free0[a][j] := sa.cand[a][0].free_vld & sa.cand[a][0].free_req[j] & !claim0[j];
        ok_pin0[a][j] := pin_ok[a][0][j];
      end;
      if urgent_on[a][1] then
        req_pin1[a][j] := urgent_link[a][1][j];
        req_free1[a][j] := free_fix[a][1][j] & !claim1[j];
      else
        req_pin1[a][j] := pin_ok[a][1][j] & !claim1[j];
        req_free1[a][j] := free_ok[a][1][j] & !claim1[j];
      end;

      -- class-0 requests the correction keeps, offered again in the second pass
      req_pin1[a][j] := req_pin1[a][j] | pin_ok[a][0][j] | free_fix[a][0][j];
    end;
    gnt_any[a] := false;
    undefine gnt_level[a];
    undefine gnt_link[a];
  end;

  -- pass one, class 0
  for a: bank_t do w.rows[a] := true; end;
  for j: cm_t do w.cols[j] := true; end;
  wavefront(req_pin0, sa.order, sa.rot, false, w);
  for a: bank_t do
    for j: cm_t do
      if w.gnt[a][j] then
        gnt_any[a] := true; gnt_level[a] := 0; gnt_link[a] := j;
      end;
    end;
  end;
  wavefront(req_free0, sa.order, sa.rot, true, w);
  for a: bank_t do
    for j: cm_t do
      if w.gnt[a][j] then
        gnt_any[a] := true; gnt_level[a] := 1; gnt_link[a] := j;
      end;
    end;
  end;

  -- A class-0 grant the correction does not confirm is dropped, and its bank
  -- and link go to the second pass. The link of a dropped urgent claim stays
  -- idle, and a free claim keeps it for the next slot.
  rows := w.rows;
  cols := w.cols;
  keep_vld := false;
  undefine keep_link;
  for a: bank_t do
    if gnt_any[a] then
      k := gnt_link[a];
      if (gnt_level[a] = 0 & !ok_pin0[a][k]) | (gnt_level[a] = 1 & !free_fix[a][0][k]) then
        gnt_any[a] := false;
        rows[a] := true;
        if urgent_on[a][0] then
          if sa.cand[a][0].free_vld then
            keep_vld := true;
            keep_link := k;
          end;
        else
          cols[k] := true;
        end;
      end;
    end;
  end;

  -- the turn passes a queue granted in the first pass of an urgent bank,
  -- which offers the turn queue alone
  if gnt_any[0] & urgent_on[0][0] then
    turn_ptr := !qslot(sa.turn_q);
    kept0 := true;
  end;

  -- pass two
  w.rows := rows;
  w.cols := cols;
  wavefront(req_pin1, sa.order, sa.rot, false, w);
  for a: bank_t do
    for j: cm_t do
      if w.gnt[a][j] then
        assert !gnt_any[a] "bank granted in both passes";
        gnt_any[a] := true; gnt_level[a] := 2; gnt_link[a] := j;
      end;
    end;
  end;
  wavefront(req_free1, sa.order, sa.rot, true, w);
  for a: bank_t do
    for j: cm_t do
      if w.gnt[a][j] then
        assert !gnt_any[a] "bank granted in both passes";
        gnt_any[a] := true; gnt_level[a] := 3; gnt_link[a] := j;
      end;
    end;
  end;

  -- granted queue of each bank, kept class 0 first in the pinned level of
  -- the second pass
  s.vld := true;
  s.en := sa.en;
  for a: bank_t do
    s.gnt[a].vld := false;
    undefine s.gnt[a].queue;
    undefine s.gnt[a].link;
    found := false;
    is_free := false;
    cls := 0;
    if gnt_any[a] then
      k := gnt_link[a];
      switch gnt_level[a]
      case 0:
        cls := 0;
        if urgent_on[a][0] then
          found := urgent_link[a][0][k];
          is_free := sa.cand[a][0].free_vld;
        else
          found := pin_ok[a][0][k];
        end;
      case 1:
        cls := 0;
        found := free_fix[a][0][k];
        is_free := true;
      case 2:
        if pin_ok[a][0][k] then
          found := true;
        elsif free_fix[a][0][k] then
          found := true;
          is_free := true;
        else
          cls := 1;
          if urgent_on[a][1] then
            found := urgent_link[a][1][k];
            is_free := true;
          else
            found := pin_ok[a][1][k];
          end;
        end;
      case 3:
        cls := 1;
        is_free := true;
        if urgent_on[a][1] then
          found := free_fix[a][1][k];
        else
          found := free_ok[a][1][k];
        end;
      end;
      assert found "grant without a queue";
      if is_free then
        q := sa.cand[a][cls].free_queue;
      else
        q := sa.cand[a][cls].pin_queue[k];
      end;
      s.gnt[a].vld := true;
      s.gnt[a].queue := q;
      s.gnt[a].link := k;
      if q = watch then
        late := 0;
      end;
    end;

    if a = 0 then
      s.turn := sa.turn_vld & s.gnt[a].vld;
      if s.turn then
        s.turn := s.gnt[a].queue = sa.turn_q;
      end;
    end;
    s.fwait[a][0] := want0[a] & !(a = 0 & s.turn);
    s.fwait[a][1] := (urgent_on[a][1] | free_ok[a][1][0] | free_ok[a][1][1])
      & !(s.gnt[a].vld & is_free & cls = 1);
  end;

  -- the round-robin pointer passes the queue offered, granted or not
  for j: cm_t do
    if sa.cand[0][0].pin_vld[j] then
      free_ptr := !qslot(sa.cand[0][0].pin_queue[j]);
    end;
  end;
  if sa.cand[0][0].free_vld then
    free_ptr := !qslot(sa.cand[0][0].free_queue);
  end;
end;

-- stage d: write the tables, hand the cells to the center modules
procedure stage_d(var inflight_next: array[queue_t] of slot_t;
                  var used_next: array[cm_t] of array[loc_t] of used_t;
                  kept0: boolean);
var
  j: cm_t;
  q: queue_t;
  l: loc_t;
begin
  for a: bank_t do
    if sc.gnt[a].vld then
      q := sc.gnt[a].queue;
      j := sc.gnt[a].link;
      l := qloc(q);
      assert qbank(q) = a "grant of a queue of another bank";
      assert count[q] > 0 "grant of an empty queue";
      assert sc.en[j] "grant to a disabled center module";
      if inflight_next[q] > 0 then
        assert pin[q] = j "queue placed on a second center module";
      end;
      assert used_next[j][l] < cap(l) "grant without credit";
      assert flen[j][l] < CAP "center module location overflow";
      count[q] := count[q] - 1;
      fifo[j][l][flen[j][l]].queue := q;
      fifo[j][l][flen[j][l]].seq := head[q];
      flen[j][l] := flen[j][l] + 1;
      assert head[q] < SEQ - 1 "sequence space exhausted";
      head[q] := head[q] + 1;
      pin[q] := j;
      inflight_next[q] := inflight_next[q] + 1;
      used_next[j][l] := used_next[j][l] + 1;
      if q = watch then
        late := 0;
      end;

      -- a grant of the turn queue moves the turn here, unless the first
      -- pass of the next matching moved it already
      if a = 0 & sc.turn & !kept0 then
        turn_ptr := !qslot(q);
      end;
    end;

    -- starvation bound of the bank's class-0 turn, cleared only by a grant
    -- of the turn queue, and of free queues of class 1
    if a = 0 & sc.turn then
      urgent[a][0] := 0;
    elsif sc.fwait[a][0] & urgent[a][0] < URGENT_SLOTS then
      urgent[a][0] := urgent[a][0] + 1;
    end;
    if !sc.fwait[a][1] then
      urgent[a][1] := 0;
    elsif urgent[a][1] < URGENT_SLOTS then
      urgent[a][1] := urgent[a][1] + 1;
    end;
  end;
end;

procedure cycle(enq0: 0..2; enq1: boolean; dep: array[cm_t] of 0..LOCS);
var
  inflight_next: array[queue_t] of slot_t;
  used_next: array[cm_t] of array[loc_t] of used_t;
  arrive: ret_t;
  cell: cell_t;
  next_a: stage_a_t;
  next_b: stage_g_t;
  next_c: stage_g_t;
  l: loc_t;
  kept0: boolean;
begin
  inflight_next := inflight;
  used_next := used;

  -- returns delivered this cycle
  for j: cm_t do
    arrive := ret[j][RET_LAT-1];
    if arrive.vld then
      l := qloc(arrive.queue);
      assert used_next[j][l] > 0 "credit counter underflow";
      assert inflight_next[arrive.queue] > 0 "in-flight count underflow";
      used_next[j][l] := used_next[j][l] - 1;
      inflight_next[arrive.queue] := inflight_next[arrive.queue] - 1;
    end;
    for k: 1..RET_LAT do
      if k < RET_LAT then
        ret[j][RET_LAT-k] := ret[j][RET_LAT-k-1];
      end;
    end;
    undefine ret[j][0];
    ret[j][0].vld := false;
  end;

  -- pipeline, stages a and c in write cycles, b and d in read cycles
  clear_stage_a(next_a);
  clear_stage_g(next_b);
  clear_stage_g(next_c);
  if phase_read then
    kept0 := false;
    if sa.vld then
      stage_b(next_b, kept0);
    end;
    if sc.vld then
      stage_d(inflight_next, used_next, kept0);
    end;
  else
    stage_a(next_a);
    next_c := sb;
    rot := (rot + 1) % BANKS;
  end;

  -- center modules, one cell per slot each
  for j: cm_t do
    if dep[j] > 0 then
      l := dep[j] - 1;
      cell := fifo[j][l][0];
      assert cell.seq = 0 "cell out of order, lost or duplicated";
      for k: 0..CAP-2 do
        fifo[j][l][k] := fifo[j][l][k+1];
      end;
      flen[j][l] := flen[j][l] - 1;
      undefine fifo[j][l][flen[j][l]];
      ret[j][0].vld := true;
      ret[j][0].queue := cell.queue;
      sent[j] := true;

      -- sequence numbers are kept relative to the next one expected
      for m: cm_t do
        for k: 0..CAP-1 do
          if k < flen[m][l] & fifo[m][l][k].queue = cell.queue then
            assert fifo[m][l][k].seq > 0 "cell duplicated";
            fifo[m][l][k].seq := fifo[m][l][k].seq - 1;
          end;
        end;
      end;
      assert head[cell.queue] > 0 "cell delivered before it was granted";
      head[cell.queue] := head[cell.queue] - 1;
    end;
  end;

  -- arrivals from the input-module buffer, one per bank in a read cycle
  if enq0 > 0 then
    count[enq0 - 1] := count[enq0 - 1] + 1;
  end;
  if enq1 then
    count[2] := count[2] + 1;
  end;

  -- pin table and credits
  inflight := inflight_next;
  used := used_next;

  -- enables, behind the input register after reset
  for j: cm_t do
    en_in[j] := true;
  end;

  sa := next_a;
  if phase_read then
    sb := next_b;
    clear_stage_g(sc);
  else
    clear_stage_g(sb);
    sc := next_c;
  end;
  phase_read := !phase_read;

  -- idle fields
  for q: queue_t do
    if inflight[q] = 0 then
      undefine pin[q];
    end;
  end;
  if !phase_read then
    for j: cm_t do
      sent[j] := false;
    end;
  end;
end;

-- the bound is checked on queue 1, whose location takes one cell
startstate "reset"
begin
  watch := 1;
  late := 0;
  phase_read := false;
  rot := 0;
  order_vld := false;
  undefine order_prev;
  for q: queue_t do
    count[q] := 0;
    head[q] := 0;
    undefine pin[q];
    inflight[q] := 0;
  end;
  free_ptr := false;
  turn_ptr := false;
  keep_vld := false;
  undefine keep_link;
  for a: bank_t do
    for c: class_t do
      urgent[a][c] := 0;
    end;
  end;
  for j: cm_t do
    for l: loc_t do
      used[j][l] := 0;
      undefine fifo[j][l];
      flen[j][l] := 0;
    end;
    sent[j] := false;
    for k: 0..RET_LAT-1 do
      undefine ret[j][k];
      ret[j][k].vld := false;
    end;
    en_in[j] := false;
  end;
  clear_stage_a(sa);
  clear_stage_g(sb);
  clear_stage_g(sc);
end;

-- bank 0 takes a cell for queue e0 - 1, bank 1 one for queue 2, and center
-- module j sends the head of location dj - 1
ruleset e0: 0..2; e1: boolean; d0: 0..LOCS; d1: 0..LOCS do
  rule "cycle"
    (phase_read | (e0 = 0 & !e1))
    & (e0 = 0 | count[e0 - 1] < qmax(e0 - 1)) & (!e1 | count[2] < qmax(2))
    & (d0 = 0 | (flen[0][d0 - 1] > 0 & !sent[0]))
    & (d1 = 0 | (flen[1][d1 - 1] > 0 & !sent[1]))
  ==>
  var
    dep: array[cm_t] of 0..LOCS;
  begin
    dep[0] := d0;
    dep[1] := d1;
    cycle(e0, e1, dep);
  end;
end;

-- credits plus occupancy equal capacity
invariant "credit count equals cells and returns in flight"
  forall j: cm_t do
    forall l: loc_t do
      used[j][l] = flen[j][l] + returns_to(j, l)
    end
  end;

-- exclusive occupancy
invariant "queue cells in at most one center module"
  forall j: cm_t do
    forall l: loc_t do
      forall k: 0..CAP-1 do
        k < flen[j][l] -> (inflight[fifo[j][l][k].queue] > 0 & pin[fifo[j][l][k].queue] = j)
      end
    end
  end;

invariant "in-flight count equals cells and returns in flight"
  forall q: queue_t do
    inflight[q] = cells_of(q)
  end;

liveness "every queue drains"
  forall q: queue_t do
    count[q] = 0
  end;
