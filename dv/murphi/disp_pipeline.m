-- Cycle-level model of the flo_im_disp read-ahead pipeline.
--
-- One input module with two banks, two center modules, one output port and
-- one class, so each bank holds exactly one queue and both queues share one
-- location in each center module. Stage A reads the tables in a write cycle
-- and picks the link a starving free queue will claim, by the link order of
-- the slot before. Stage B runs the wavefront on the requests as stage A read
-- them and, beside it, the correction for the matching in stage D, and keeps
-- only the grants that the correction confirms. Stage C carries the second
-- pass (empty with one class) and stage D writes the tables, so a grant is on
-- the outputs four cycles after stage A. The enables pass an input register
-- before stage A reads them. Center module 1 can be fenced at any cycle.
--
-- Left out: multicast, a second class and with it the second pass, the
-- priority of pinned over free queues inside one bank, the credit pool shared
-- between locations of one crosspoint bank (one location per bank here), the
-- input-module buffer and the links, which are taken as zero latency because
-- every link of a stage has the same latency, and the hold rule, which only
-- delays grants and was cut to keep the run under five minutes. Progress is
-- checked as a liveness property (a state with the queue empty stays
-- reachable), not as a bound, because the center modules may hold a cell for
-- ever. The starvation bound is kept in its simplest form (a count that
-- clears), not with the counts of the design.

const
  BANKS: 2;
  CMS: 2;
  QMAX: 2;
  CAP: 2;
  SEQ: 4;
  RET_LAT: 2;
  URGENT_SLOTS: 1;

type
  bank_t: 0..BANKS-1;
  cm_t: 0..CMS-1;
  seq_t: 0..SEQ-1;
  count_t: 0..QMAX;
  used_t: 0..CAP;
  urgent_t: 0..URGENT_SLOTS;
  slot_t: 0..CAP;

  cell_t: record
    bank: bank_t;
    seq: seq_t;
  end;

  ret_t: record
    vld: boolean;
    bank: bank_t;
  end;

  grant_t: record
    vld: boolean;
    link: cm_t;
  end;

  link_vec_t: array[cm_t] of boolean;
  req_t: array[bank_t] of link_vec_t;

  stage_a_t: record
    vld: boolean;
    preq: req_t;
    freq: req_t;
    cnt2: array[bank_t] of boolean;
    cred2: link_vec_t;
    en: link_vec_t;
    order: array[cm_t] of cm_t;
    rot: bank_t;
    least_vld: array[bank_t] of boolean;
    least: array[bank_t] of cm_t;
  end;

  stage_g_t: record
    vld: boolean;
    gnt: array[bank_t] of grant_t;
    en: link_vec_t;
    fwait: array[bank_t] of boolean;
  end;

var
  phase_read: boolean;
  rot: bank_t;
  order_vld: boolean;
  order_prev: array[cm_t] of cm_t;

  -- input-module queues and output-port order check
  count: array[bank_t] of count_t;
  head: array[bank_t] of seq_t;

  -- pin table, starvation counts and credit counters
  pin: array[bank_t] of cm_t;
  inflight: array[bank_t] of slot_t;
  urgent: array[bank_t] of urgent_t;
  used: array[cm_t] of used_t;

  -- center modules, return network and fence
  fifo: array[cm_t] of array[0..CAP-1] of cell_t;
  flen: array[cm_t] of slot_t;
  sent: array[cm_t] of boolean;
  ret: array[cm_t] of array[0..RET_LAT-1] of ret_t;
  enable: link_vec_t;
  en_in: link_vec_t;
  fenced: link_vec_t;

  -- pipeline registers
  sa: stage_a_t;
  sb: stage_g_t;
  sc: stage_g_t;

function credit1(j: cm_t): boolean;
begin
  return used[j] < CAP;
end;

function credit2(j: cm_t): boolean;
begin
  return used[j] + 1 < CAP;
end;

function cm_idle(j: cm_t): boolean;
begin
  return !enable[j]
    & !en_in[j]
    & !(sa.vld & sa.en[j])
    & !(sb.vld & sb.en[j])
    & !(sc.vld & sc.en[j])
    & used[j] = 0;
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

-- stage a: eligibility from the registered tables
procedure stage_a(var s: stage_a_t);
begin
  s.vld := true;
  s.rot := rot;
  for j: cm_t do
    s.en[j] := en_in[j];
    s.cred2[j] := credit2(j);
  end;

  -- least loaded first, ties by the rotating start
  if used[1] < used[0] | (used[1] = used[0] & rot = 1) then
    s.order[0] := 1;
    s.order[1] := 0;
  else
    s.order[0] := 0;
    s.order[1] := 1;
  end;

  for a: bank_t do
    s.cnt2[a] := count[a] >= 2;
    for j: cm_t do
      s.preq[a][j] := false;
      s.freq[a][j] := false;
    end;
    if count[a] > 0 then
      if inflight[a] > 0 then
        s.preq[a][pin[a]] := en_in[pin[a]] & credit1(pin[a]);
      else
        for j: cm_t do
          s.freq[a][j] := en_in[j] & credit1(j);
        end;
      end;
    end;

    -- link for the starvation bound, by the order of the slot before
    s.least_vld[a] := false;
    undefine s.least[a];
    if order_vld then
      for r: cm_t do
        if !s.least_vld[a] & s.freq[a][order_prev[r]] then
          s.least_vld[a] := true;
          s.least[a] := order_prev[r];
        end;
      end;
    end;
  end;
  order_vld := true;
  order_prev := s.order;
end;

-- one sub-pass of the wrapped wavefront, rows rotated, columns by load rank
procedure wavefront(req: req_t; order: array[cm_t] of cm_t; r: bank_t;
                    var rowfree: array[bank_t] of boolean;
                    var colfree: link_vec_t;
                    var gnt: array[bank_t] of grant_t);
var
  a: bank_t;
  j: cm_t;
begin
  for d: 0..CMS-1 do
    for i: 0..BANKS-1 do
      a := (i + r) % BANKS;
      j := order[(i + d) % CMS];
      if req[a][j] & rowfree[a] & colfree[j] then
        rowfree[a] := false;
        colfree[j] := false;
        gnt[a].vld := true;
        gnt[a].link := j;
      end;
    end;
  end;
end;

-- stage b: match on the requests as read, and keep only the grants that the
-- correction for the matching in stage d confirms
procedure stage_b(var s: stage_g_t);
var
  preq: req_t;
  freq: req_t;
  pok: req_t;
  fok: req_t;
  urgent_on: array[bank_t] of boolean;
  rowfree: array[bank_t] of boolean;
  colfree: link_vec_t;
  gp: array[bank_t] of grant_t;
  gf: array[bank_t] of grant_t;
  target: cm_t;
begin
  preq := sa.preq;
  freq := sa.freq;
  pok := sa.preq;
  fok := sa.freq;

  if sc.vld then
    for a: bank_t do
      if sc.gnt[a].vld then
        for j: cm_t do
          if !sa.cnt2[a] | j != sc.gnt[a].link then
            pok[a][j] := false;
            fok[a][j] := false;
          end;
        end;
      end;
    end;
    for a: bank_t do
      if sc.gnt[a].vld & !sa.cred2[sc.gnt[a].link] then
        for b: bank_t do
          pok[b][sc.gnt[a].link] := false;
          fok[b][sc.gnt[a].link] := false;
        end;
      end;
    end;
  end;

  -- a free queue that waited too long takes its link from stage a ahead of
  -- pinned queues, and the correction confirms it like a free grant
  for a: bank_t do
    urgent_on[a] := urgent[a] = URGENT_SLOTS & sa.least_vld[a];
  end;
  for a: bank_t do
    if urgent_on[a] then
      target := sa.least[a];
      for b: bank_t do
        if b != a then
          preq[b][target] := false;
          freq[b][target] := false;
        end;
      end;
      for j: cm_t do
        freq[a][j] := false;
        preq[a][j] := j = target;
      end;
    end;
  end;

  for a: bank_t do
    s.fwait[a] := urgent_on[a];
    for j: cm_t do
      if fok[a][j] then
        s.fwait[a] := true;
      end;
    end;
  end;

  s.vld := true;
  s.en := sa.en;
  for a: bank_t do
    rowfree[a] := true;
    gp[a].vld := false;
    undefine gp[a].link;
    gf[a].vld := false;
    undefine gf[a].link;
  end;
  for j: cm_t do
    colfree[j] := true;
  end;
  wavefront(preq, sa.order, sa.rot, rowfree, colfree, gp);
  wavefront(freq, sa.order, sa.rot, rowfree, colfree, gf);

  for a: bank_t do
    s.gnt[a].vld := false;
    undefine s.gnt[a].link;
    if gp[a].vld then
      if (urgent_on[a] & fok[a][gp[a].link]) | (!urgent_on[a] & pok[a][gp[a].link]) then
        s.gnt[a] := gp[a];
      end;
    elsif gf[a].vld then
      if fok[a][gf[a].link] then
        s.gnt[a] := gf[a];
      end;
    end;
  end;

  for a: bank_t do
    if s.gnt[a].vld then
      s.fwait[a] := false;
    end;
  end;
end;

-- stage d: write the tables, hand the cells to the center modules
procedure stage_d(var inflight_next: array[bank_t] of slot_t;
                  var used_next: array[cm_t] of used_t);
var
  j: cm_t;
begin
  for a: bank_t do
    if sc.gnt[a].vld then
      j := sc.gnt[a].link;
      assert count[a] > 0 "grant of an empty queue";
      assert !fenced[j] "grant to a fenced center module";
      assert sc.en[j] "grant to a disabled center module";
      if inflight_next[a] > 0 then
        assert pin[a] = j "queue placed on a second center module";
      end;
      assert used_next[j] < CAP "grant without credit";
      assert flen[j] < CAP "center module location overflow";
      count[a] := count[a] - 1;
      fifo[j][flen[j]].bank := a;
      fifo[j][flen[j]].seq := head[a];
      flen[j] := flen[j] + 1;
      assert head[a] < SEQ - 1 "sequence space exhausted";
      head[a] := head[a] + 1;
      pin[a] := j;
      inflight_next[a] := inflight_next[a] + 1;
      used_next[j] := used_next[j] + 1;
      urgent[a] := 0;
    else
      -- starvation bound of free queues
      if sc.fwait[a] then
        if urgent[a] < URGENT_SLOTS then
          urgent[a] := urgent[a] + 1;
        end;
      else
        urgent[a] := 0;
      end;
    end;
  end;
end;

procedure cycle(enq: array[bank_t] of boolean; dep: link_vec_t; tog: link_vec_t);
var
  inflight_next: array[bank_t] of slot_t;
  used_next: array[cm_t] of used_t;
  arrive: ret_t;
  cell: cell_t;
  next_a: stage_a_t;
  next_b: stage_g_t;
  next_c: stage_g_t;
begin
  inflight_next := inflight;
  used_next := used;

  -- returns delivered this cycle
  for j: cm_t do
    arrive := ret[j][RET_LAT-1];
    if arrive.vld then
      assert used_next[j] > 0 "credit counter underflow";
      assert inflight_next[arrive.bank] > 0 "in-flight count underflow";
      used_next[j] := used_next[j] - 1;
      inflight_next[arrive.bank] := inflight_next[arrive.bank] - 1;
    end;
    for k: 1..RET_LAT-1 do
      ret[j][k] := ret[j][k-1];
    end;
    undefine ret[j][0];
    ret[j][0].vld := false;
  end;

  -- pipeline, stages a and c in write cycles, b and d in read cycles
  clear_stage_a(next_a);
  clear_stage_g(next_b);
  clear_stage_g(next_c);
  if phase_read then
    if sa.vld then
      stage_b(next_b);
    end;
    if sc.vld then
      stage_d(inflight_next, used_next);
    end;
  else
    stage_a(next_a);
    next_c := sb;
    rot := (rot + 1) % BANKS;
  end;

  -- center modules, one cell per slot each
  for j: cm_t do
    if !phase_read then
      sent[j] := false;
    end;
    if flen[j] > 0 & !sent[j] & dep[j] then
      cell := fifo[j][0];
      assert cell.seq = 0 "cell out of order, lost or duplicated";
      for k: 0..CAP-2 do
        fifo[j][k] := fifo[j][k+1];
      end;
      flen[j] := flen[j] - 1;
      undefine fifo[j][flen[j]];
      ret[j][0].vld := true;
      ret[j][0].bank := cell.bank;
      sent[j] := true;

      -- sequence numbers are kept relative to the next one expected
      for l: cm_t do
        for k: 0..CAP-1 do
          if k < flen[l] & fifo[l][k].bank = cell.bank then
            assert fifo[l][k].seq > 0 "cell duplicated";
            fifo[l][k].seq := fifo[l][k].seq - 1;
          end;
        end;
      end;
      assert head[cell.bank] > 0 "cell delivered before it was granted";
      head[cell.bank] := head[cell.bank] - 1;
    end;
  end;

  -- arrivals from the input-module buffer, one per bank in a read cycle
  for a: bank_t do
    if enq[a] & phase_read & count[a] < QMAX then
      count[a] := count[a] + 1;
    end;
  end;

  -- pin table, holds and credits
  for a: bank_t do
    inflight[a] := inflight_next[a];
  end;
  used := used_next;

  -- fence, behind the input register
  en_in := enable;
  for j: cm_t do
    if tog[j] then
      enable[j] := !enable[j];
      fenced[j] := false;
    end;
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

  for j: cm_t do
    if cm_idle(j) then
      fenced[j] := true;
    end;
  end;

  -- idle fields
  for a: bank_t do
    if inflight[a] = 0 then
      undefine pin[a];
    end;
  end;
  if !phase_read then
    for j: cm_t do
      sent[j] := false;
    end;
  end;
end;

startstate "reset"
begin
  phase_read := false;
  rot := 0;
  order_vld := false;
  undefine order_prev;
  for a: bank_t do
    count[a] := 0;
    head[a] := 0;
    undefine pin[a];
    inflight[a] := 0;
    urgent[a] := 0;
  end;
  for j: cm_t do
    used[j] := 0;
    undefine fifo[j];
    flen[j] := 0;
    sent[j] := false;
    for k: 0..RET_LAT-1 do
      undefine ret[j][k];
      ret[j][k].vld := false;
    end;
    enable[j] := true;
    en_in[j] := false;
    fenced[j] := false;
  end;
  clear_stage_a(sa);
  clear_stage_g(sb);
  clear_stage_g(sc);
end;

-- only center module 1 is ever fenced, because one must stay in service
ruleset e0: boolean; e1: boolean; d0: boolean; d1: boolean; t1: boolean do
  rule "cycle"
    (phase_read | (!e0 & !e1))
    & (!e0 | count[0] < QMAX) & (!e1 | count[1] < QMAX)
    & (!d0 | (flen[0] > 0 & !sent[0])) & (!d1 | (flen[1] > 0 & !sent[1]))
  ==>
  var
    enq: array[bank_t] of boolean;
    dep: link_vec_t;
    tog: link_vec_t;
  begin
    enq[0] := e0;
    enq[1] := e1;
    dep[0] := d0;
    dep[1] := d1;
    tog[0] := false;
    tog[1] := t1;
    cycle(enq, dep, tog);
  end;
end;

-- credits plus occupancy equal capacity
invariant "credit count equals cells and returns in flight"
  forall j: cm_t do
    used[j] = flen[j]
      + (ret[j][0].vld ? 1 : 0)
      + (ret[j][1].vld ? 1 : 0)
  end;

-- exclusive occupancy and in-flight counts
invariant "queue cells in at most one center module"
  forall a: bank_t do
    forall j: cm_t do
      forall k: 0..CAP-1 do
        (k < flen[j] & fifo[j][k].bank = a) -> (inflight[a] > 0 & pin[a] = j)
      end
    end
  end;

invariant "in-flight count equals cells and returns in flight"
  forall a: bank_t do
    inflight[a] =
      (flen[0] > 0 & fifo[0][0].bank = a ? 1 : 0)
      + (flen[0] > 1 & fifo[0][1].bank = a ? 1 : 0)
      + (flen[1] > 0 & fifo[1][0].bank = a ? 1 : 0)
      + (flen[1] > 1 & fifo[1][1].bank = a ? 1 : 0)
      + (ret[0][0].vld & ret[0][0].bank = a ? 1 : 0)
      + (ret[0][1].vld & ret[0][1].bank = a ? 1 : 0)
      + (ret[1][0].vld & ret[1][0].bank = a ? 1 : 0)
      + (ret[1][1].vld & ret[1][1].bank = a ? 1 : 0)
  end;

-- fence only once nothing is on its way to or from the center module
invariant "fenced center module is empty"
  forall j: cm_t do
    fenced[j] ->
      (flen[j] = 0 & !ret[j][0].vld & !ret[j][1].vld
       & !(sb.vld & (sb.gnt[0].vld & sb.gnt[0].link = j | sb.gnt[1].vld & sb.gnt[1].link = j))
       & !(sc.vld & (sc.gnt[0].vld & sc.gnt[0].link = j | sc.gnt[1].vld & sc.gnt[1].link = j)))
  end;

liveness "every queue drains"
  forall a: bank_t do
    count[a] = 0
  end;
