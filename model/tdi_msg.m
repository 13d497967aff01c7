-- ============================================================================
-- tdi_msg.m : deinterleaver DRAM messages, slots and restart
-- ============================================================================

-- Burst tags wrap, so TAGS must exceed RING for a stale ring word to be seen
const
  BRANCHES   : 2;
  DEPTH      : 2;
  RING       : 4;
  MAX_OUT    : 2;
  WR_RETRIES : 1;
  RD_RETRIES : 1;
  TAGS       : 8;
  ERRORS     : 2;
  RESTARTS   : 2;

type
  branch_t : 0..BRANCHES-1;
  ring_t   : 0..RING-1;
  slot_t   : 0..1;
  tag_t    : 0..TAGS-1;
  tries_t  : 0..1;
  count_t  : 0..MAX_OUT;
  index_t  : 0..MAX_OUT-1;

  wslot_e  : enum { W_FREE, W_FULL, W_SENT, W_DONE };
  ghost_e  : enum { G_FREE, G_WRITING, G_WRITTEN, G_READING };
  kind_e   : enum { K_STALE, K_BAD, K_ERASED, K_DATA };
  phase_e  : enum { RUN, DRAIN };

  cell_t : record
    kind : kind_e;
    tag  : tag_t;
  end;

  burst_t : record
    branch : branch_t;
    slot   : slot_t;
    ring   : ring_t;
    tries  : tries_t;
    epoch  : boolean;
  end;

  addr_t : record
    branch : branch_t;
    ring   : ring_t;
    epoch  : boolean;
  end;

  resp_t : record
    branch : branch_t;
    ring   : ring_t;
    epoch  : boolean;
    failed : boolean;
    data   : cell_t;
  end;

  burst_queue_t : record
    count : count_t;
    entry : array [index_t] of burst_t;
  end;

  addr_queue_t : record
    count : count_t;
    entry : array [index_t] of addr_t;
  end;

  cell_queue_t : record
    count : count_t;
    entry : array [index_t] of cell_t;
  end;

  resp_queue_t : record
    count : count_t;
    entry : array [index_t] of resp_t;
  end;

  branch_state_t : record
    wslot    : array [slot_t] of wslot_e;
    wdata    : array [slot_t] of tag_t;
    head     : slot_t;
    wr_ring  : ring_t;
    rd_ring  : ring_t;
    ok_count : 0..RING;
    rb_used  : 0..2;
    rb_next  : slot_t;
    rb_avail : array [slot_t] of boolean;
    rb_data  : array [slot_t] of cell_t;
    wr_n     : tag_t;
    rd_n     : tag_t;
    primed   : 0..DEPTH;
  end;

  side_t : record
    sel_valid   : boolean;
    sel         : burst_t;
    addr_valid  : boolean;
    addr        : burst_t;
    outstanding : count_t;
    pending     : burst_queue_t;
    retry       : burst_queue_t;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  phase         : phase_e;
  epoch         : boolean;
  turn          : branch_t;
  branch        : array [branch_t] of branch_state_t;
  wr            : side_t;
  rd            : side_t;
  wdata_queue   : burst_queue_t;
  ic_aw         : addr_queue_t;
  ic_w          : cell_queue_t;
  ic_b          : resp_queue_t;
  ic_ar         : addr_queue_t;
  ic_r          : resp_queue_t;
  mem           : array [branch_t] of array [ring_t] of cell_t;
  ghost         : array [branch_t] of array [ring_t] of ghost_e;
  errors_left   : 0..ERRORS;
  restarts_left : 0..RESTARTS;
  delivered     : boolean;

-- ============================================================================
-- Queues
-- ============================================================================
procedure burst_push(var q : burst_queue_t; e : burst_t);
begin
  assert q.count < MAX_OUT "burst queue overflow";
  q.entry[q.count] := e;
  q.count := q.count + 1;
end;

procedure burst_pop(var q : burst_queue_t);
begin
  assert q.count > 0 "burst queue underflow";
  for i : 0..MAX_OUT-2 do
    q.entry[i] := q.entry[i + 1];
  end;
  q.count := q.count - 1;
  for i : index_t do
    if i >= q.count then
      undefine q.entry[i];
    end;
  end;
end;

procedure burst_clear(var q : burst_queue_t);
begin
  q.count := 0;
  undefine q.entry;
end;

procedure addr_push(var q : addr_queue_t; e : addr_t);
begin
  assert q.count < MAX_OUT "address queue overflow";
  q.entry[q.count] := e;
  q.count := q.count + 1;
end;

procedure addr_pop(var q : addr_queue_t);
begin
  assert q.count > 0 "address queue underflow";
  for i : 0..MAX_OUT-2 do
    q.entry[i] := q.entry[i + 1];
  end;
  q.count := q.count - 1;
  for i : index_t do
    if i >= q.count then
      undefine q.entry[i];
    end;
  end;
end;

procedure cell_push(var q : cell_queue_t; e : cell_t);
begin
  assert q.count < MAX_OUT "write data queue overflow";
  q.entry[q.count] := e;
  q.count := q.count + 1;
end;

procedure cell_pop(var q : cell_queue_t);
begin
  assert q.count > 0 "write data queue underflow";
  for i : 0..MAX_OUT-2 do
    q.entry[i] := q.entry[i + 1];
  end;
  q.count := q.count - 1;
  for i : index_t do
    if i >= q.count then
      undefine q.entry[i];
    end;
  end;
end;

procedure resp_push(var q : resp_queue_t; e : resp_t);
begin
  assert q.count < MAX_OUT "response queue overflow";
  q.entry[q.count] := e;
  q.count := q.count + 1;
end;

procedure resp_pop(var q : resp_queue_t);
begin
  assert q.count > 0 "response queue underflow";
  for i : 0..MAX_OUT-2 do
    q.entry[i] := q.entry[i + 1];
  end;
  q.count := q.count - 1;
  for i : index_t do
    if i >= q.count then
      undefine q.entry[i];
    end;
  end;
end;

-- ============================================================================
-- Fill start and restart
-- ============================================================================
procedure clear_side(var s : side_t);
begin
  s.sel_valid := false;
  undefine s.sel;
  s.addr_valid := false;
  undefine s.addr;
  s.outstanding := 0;
  burst_clear(s.pending);
  burst_clear(s.retry);
end;

procedure clear_branches();
begin
  for b : branch_t do
    for s : slot_t do
      branch[b].wslot[s] := W_FREE;
      undefine branch[b].wdata[s];
      branch[b].rb_avail[s] := false;
      undefine branch[b].rb_data[s];
    end;
    branch[b].head := 0;
    branch[b].wr_ring := 0;
    branch[b].rd_ring := 0;
    branch[b].ok_count := 0;
    branch[b].rb_used := 0;
    branch[b].rb_next := 0;
    branch[b].wr_n := 0;
    branch[b].rd_n := 0;
    branch[b].primed := 0;
    for r : ring_t do
      ghost[b][r] := G_FREE;
    end;
  end;
  turn := 0;
end;

-- Issue stops at once, and the selected but unissued burst and every
-- waiting retry are dropped. An address already raised stays up.
procedure begin_drain();
begin
  phase := DRAIN;
  wr.sel_valid := false;
  undefine wr.sel;
  burst_clear(wr.retry);
  rd.sel_valid := false;
  undefine rd.sel;
  burst_clear(rd.retry);
end;

function next_ring(r : ring_t) : ring_t;
begin
  if r = RING - 1 then
    return 0;
  else
    return r + 1;
  end;
end;

function next_tag(t : tag_t) : tag_t;
begin
  if t = TAGS - 1 then
    return 0;
  else
    return t + 1;
  end;
end;

function slot_of(t : tag_t) : slot_t;
begin
  return t % 2;
end;

startstate "reset"
begin
  phase := RUN;
  epoch := false;
  clear_branches();
  clear_side(wr);
  clear_side(rd);
  burst_clear(wdata_queue);
  ic_aw.count := 0;
  undefine ic_aw.entry;
  ic_w.count := 0;
  undefine ic_w.entry;
  ic_b.count := 0;
  undefine ic_b.entry;
  ic_ar.count := 0;
  undefine ic_ar.entry;
  ic_r.count := 0;
  undefine ic_r.entry;
  for b : branch_t do
    for r : ring_t do
      mem[b][r].kind := K_STALE;
      undefine mem[b][r].tag;
    end;
  end;
  errors_left := ERRORS;
  restarts_left := RESTARTS;
  delivered := false;
end;

-- ============================================================================
-- Visits
-- ============================================================================

-- One rule is one burst of visits to the branch in turn. It fills the next
-- write slot and, once the branch holds DEPTH bursts, empties the read slot
-- of the burst written DEPTH bursts earlier.
rule "visit"
  phase = RUN
  & branch[turn].wslot[slot_of(branch[turn].wr_n)] = W_FREE
  & (branch[turn].primed < DEPTH | branch[turn].rb_avail[slot_of(branch[turn].rd_n)])
==>
var
  ws : slot_t;
  rs : slot_t;
begin
  alias bs : branch[turn] do
    ws := slot_of(bs.wr_n);
    bs.wslot[ws] := W_FULL;
    bs.wdata[ws] := bs.wr_n;
    bs.wr_n := next_tag(bs.wr_n);

    if bs.primed < DEPTH then
      bs.primed := bs.primed + 1;
      delivered := false;
    else
      rs := slot_of(bs.rd_n);
      assert bs.rb_used > 0 "read slot consumed but never requested";
      if bs.rb_data[rs].kind = K_DATA then
        assert bs.rb_data[rs].tag = bs.rd_n "words leave out of order";
      else
        assert bs.rb_data[rs].kind = K_ERASED "stale or spoiled word delivered";
      end;
      bs.rb_avail[rs] := false;
      undefine bs.rb_data[rs];
      bs.rb_used := bs.rb_used - 1;
      bs.rd_n := next_tag(bs.rd_n);
      delivered := true;
    end;
  end;

  if turn = BRANCHES - 1 then
    turn := 0;
  else
    turn := turn + 1;
  end;
end;

-- ============================================================================
-- Write side
-- ============================================================================
function write_candidate(b : branch_t) : boolean;
begin
  return branch[b].wslot[0] = W_FULL | branch[b].wslot[1] = W_FULL;
end;

rule "write select retry"
  phase = RUN & !wr.sel_valid & wr.retry.count > 0
==>
begin
  wr.sel_valid := true;
  wr.sel := wr.retry.entry[0];
  burst_pop(wr.retry);
end;

-- Lowest branch with a full slot, its older slot first
rule "write select new"
  phase = RUN & !wr.sel_valid & wr.retry.count = 0
  & exists b : branch_t do write_candidate(b) end
  & wr.outstanding + wr.retry.count < MAX_OUT
==>
var
  found : branch_t;
  done  : boolean;
  s     : slot_t;
begin
  done := false;
  for b : branch_t do
    if !done & write_candidate(b) then
      found := b;
      done := true;
    end;
  end;

  if branch[found].wslot[branch[found].head] = W_FULL then
    s := branch[found].head;
  else
    s := 1 - branch[found].head;
  end;

  branch[found].wslot[s] := W_SENT;
  wr.sel_valid := true;
  wr.sel.branch := found;
  wr.sel.slot := s;
  wr.sel.ring := branch[found].wr_ring;
  wr.sel.tries := 0;
  wr.sel.epoch := epoch;
  branch[found].wr_ring := next_ring(branch[found].wr_ring);
end;

rule "write address load"
  phase = RUN & wr.sel_valid & !wr.addr_valid
==>
begin
  alias e : wr.sel do
    if e.tries = 0 then
      assert ghost[e.branch][e.ring] = G_FREE "ring slot rewritten before its read";
    else
      assert ghost[e.branch][e.ring] = G_WRITING "retry of a write that is not open";
    end;
    ghost[e.branch][e.ring] := G_WRITING;
    wr.addr_valid := true;
    wr.addr := e;
    wr.outstanding := wr.outstanding + 1;
    burst_push(wr.pending, e);
    burst_push(wdata_queue, e);
  end;
  wr.sel_valid := false;
  undefine wr.sel;
end;

rule "write address handshake"
  wr.addr_valid & ic_aw.count < MAX_OUT
==>
var
  a : addr_t;
begin
  a.branch := wr.addr.branch;
  a.ring := wr.addr.ring;
  a.epoch := wr.addr.epoch;
  addr_push(ic_aw, a);
  wr.addr_valid := false;
  undefine wr.addr;
end;

-- Write data is fetched from the write buffer, so the slot must still hold
-- the burst when its W beats go out.
rule "write data"
  wdata_queue.count > 0 & ic_w.count < MAX_OUT
==>
var
  c : cell_t;
begin
  alias e : wdata_queue.entry[0] do
    assert branch[e.branch].wslot[e.slot] = W_SENT "write data from a slot not in flight";
    c.kind := K_DATA;
    c.tag := branch[e.branch].wdata[e.slot];
  end;
  cell_push(ic_w, c);
  burst_pop(wdata_queue);
end;

-- Head OKAY frees the head slot, and the other slot too if it was DONE
procedure write_okay(b : branch_t; s : slot_t);
begin
  alias bs : branch[b] do
    assert bs.wslot[s] = W_SENT "write response for a slot not in flight";
    if s = bs.head then
      bs.wslot[s] := W_FREE;
      undefine bs.wdata[s];
      if bs.wslot[1 - s] = W_DONE then
        bs.wslot[1 - s] := W_FREE;
        undefine bs.wdata[1 - s];
        bs.ok_count := bs.ok_count + 2;
      else
        bs.ok_count := bs.ok_count + 1;
        bs.head := 1 - s;
      end;
    else
      bs.wslot[s] := W_DONE;
    end;
  end;
end;

rule "write response"
  ic_b.count > 0
==>
var
  e : burst_t;
begin
  assert wr.pending.count > 0 "write response with no write outstanding";
  e := wr.pending.entry[0];
  alias r : ic_b.entry[0] do
    assert r.branch = e.branch & r.ring = e.ring & r.epoch = e.epoch
      "write response matched to another burst";

    if phase = RUN then
      if !r.failed then
        ghost[e.branch][e.ring] := G_WRITTEN;
        write_okay(e.branch, e.slot);
      elsif e.tries < WR_RETRIES then
        e.tries := e.tries + 1;
        burst_push(wr.retry, e);
      else
        begin_drain();
      end;
    end;
  end;
  resp_pop(ic_b);
  burst_pop(wr.pending);
  wr.outstanding := wr.outstanding - 1;
end;

-- ============================================================================
-- Read side
-- ============================================================================
function read_candidate(b : branch_t) : boolean;
begin
  return branch[b].ok_count > 0 & branch[b].rb_used != 2;
end;

rule "read select retry"
  phase = RUN & !rd.sel_valid & rd.retry.count > 0
==>
begin
  rd.sel_valid := true;
  rd.sel := rd.retry.entry[0];
  burst_pop(rd.retry);
end;

rule "read select new"
  phase = RUN & !rd.sel_valid & rd.retry.count = 0
  & exists b : branch_t do read_candidate(b) end
  & rd.outstanding + rd.retry.count < MAX_OUT
==>
var
  found : branch_t;
  done  : boolean;
begin
  done := false;
  for b : branch_t do
    if !done & read_candidate(b) then
      found := b;
      done := true;
    end;
  end;

  alias bs : branch[found] do
    rd.sel_valid := true;
    rd.sel.branch := found;
    rd.sel.slot := bs.rb_next;
    rd.sel.ring := bs.rd_ring;
    rd.sel.tries := 0;
    rd.sel.epoch := epoch;
    bs.ok_count := bs.ok_count - 1;
    bs.rd_ring := next_ring(bs.rd_ring);
    bs.rb_next := 1 - bs.rb_next;
    bs.rb_used := bs.rb_used + 1;
  end;
end;

rule "read address load"
  phase = RUN & rd.sel_valid & !rd.addr_valid
==>
begin
  alias e : rd.sel do
    if e.tries = 0 then
      assert ghost[e.branch][e.ring] = G_WRITTEN "read of a ring slot before its write OKAY";
    else
      assert ghost[e.branch][e.ring] = G_READING "retry of a read that is not open";
    end;
    ghost[e.branch][e.ring] := G_READING;
    rd.addr_valid := true;
    rd.addr := e;
    rd.outstanding := rd.outstanding + 1;
    burst_push(rd.pending, e);
  end;
  rd.sel_valid := false;
  undefine rd.sel;
end;

rule "read address handshake"
  rd.addr_valid & ic_ar.count < MAX_OUT
==>
var
  a : addr_t;
begin
  a.branch := rd.addr.branch;
  a.ring := rd.addr.ring;
  a.epoch := rd.addr.epoch;
  addr_push(ic_ar, a);
  rd.addr_valid := false;
  undefine rd.addr;
end;

rule "read response"
  ic_r.count > 0
==>
var
  e : burst_t;
begin
  assert rd.pending.count > 0 "read response with no read outstanding";
  e := rd.pending.entry[0];
  alias r : ic_r.entry[0] do
    assert r.branch = e.branch & r.ring = e.ring & r.epoch = e.epoch
      "read response matched to another burst";

    if phase = RUN then
      if r.failed & e.tries < RD_RETRIES then
        e.tries := e.tries + 1;
        burst_push(rd.retry, e);
      else
        alias bs : branch[e.branch] do
          assert !bs.rb_avail[e.slot] "read data for a read slot already full";
          bs.rb_avail[e.slot] := true;
          if r.failed then
            bs.rb_data[e.slot].kind := K_ERASED;
            undefine bs.rb_data[e.slot].tag;
          else
            bs.rb_data[e.slot] := r.data;
          end;
        end;
        ghost[e.branch][e.ring] := G_FREE;
      end;
    end;
  end;
  resp_pop(ic_r);
  burst_pop(rd.pending);
  rd.outstanding := rd.outstanding - 1;
end;

-- ============================================================================
-- DRAM and interconnect
-- ============================================================================

-- A write is performed once its address and data are both in. The memory
-- cell is lost on an error response.
ruleset fail : boolean do
  rule "dram write"
    ic_aw.count > 0 & ic_w.count > 0 & ic_b.count < MAX_OUT
    & (!fail | errors_left > 0)
  ==>
  var
    r : resp_t;
  begin
    alias a : ic_aw.entry[0] do
      if fail then
        mem[a.branch][a.ring].kind := K_BAD;
        undefine mem[a.branch][a.ring].tag;
        errors_left := errors_left - 1;
      else
        mem[a.branch][a.ring] := ic_w.entry[0];
      end;
      r.branch := a.branch;
      r.ring := a.ring;
      r.epoch := a.epoch;
      r.failed := fail;
      undefine r.data;
    end;
    resp_push(ic_b, r);
    addr_pop(ic_aw);
    cell_pop(ic_w);
  end;

  rule "dram read"
    ic_ar.count > 0 & ic_r.count < MAX_OUT
    & (!fail | errors_left > 0)
  ==>
  var
    r : resp_t;
  begin
    alias a : ic_ar.entry[0] do
      r.branch := a.branch;
      r.ring := a.ring;
      r.epoch := a.epoch;
      r.failed := fail;
      if fail then
        undefine r.data;
        errors_left := errors_left - 1;
      else
        r.data := mem[a.branch][a.ring];
      end;
    end;
    resp_push(ic_r, r);
    addr_pop(ic_ar);
  end;
end;

-- ============================================================================
-- Restart
-- ============================================================================

-- Stands for a timeout, an input check, a change of M and enable cleared
rule "restart"
  phase = RUN & restarts_left > 0
==>
begin
  restarts_left := restarts_left - 1;
  begin_drain();
end;

-- The DRAM keeps what was written, and none of it belongs to the new fill
rule "drain done"
  phase = DRAIN
  & wr.outstanding = 0 & !wr.sel_valid & !wr.addr_valid
  & wr.pending.count = 0 & wr.retry.count = 0 & wdata_queue.count = 0
  & rd.outstanding = 0 & !rd.sel_valid & !rd.addr_valid
  & rd.pending.count = 0 & rd.retry.count = 0
==>
begin
  clear_branches();
  for b : branch_t do
    for r : ring_t do
      if mem[b][r].kind = K_DATA then
        mem[b][r].kind := K_STALE;
        undefine mem[b][r].tag;
      end;
    end;
  end;
  epoch := !epoch;
  delivered := false;
  phase := RUN;
end;

-- ============================================================================
-- Properties
-- ============================================================================
invariant "interconnect empty after drain"
  phase = RUN & wr.outstanding = 0 & rd.outstanding = 0
  -> (ic_aw.count = 0 & ic_w.count = 0 & ic_b.count = 0
      & ic_ar.count = 0 & ic_r.count = 0);

invariant "outstanding matches the response queues"
  wr.outstanding = wr.pending.count & rd.outstanding = rd.pending.count;

invariant "write credits"
  wr.outstanding + wr.retry.count + (wr.sel_valid ? 1 : 0) <= MAX_OUT;

invariant "read credits"
  rd.outstanding + rd.retry.count + (rd.sel_valid ? 1 : 0) <= MAX_OUT;

liveness "output keeps flowing"
  delivered;

-- ============================================================================
-- Collisions that must be reached
-- ============================================================================
cover "two writes of one branch open"
  exists b : branch_t do
    branch[b].wslot[0] != W_FREE & branch[b].wslot[0] != W_FULL
    & branch[b].wslot[1] != W_FREE & branch[b].wslot[1] != W_FULL
  end;

cover "newer write OKAY while the older waits"
  exists b : branch_t do
    branch[b].wslot[0] = W_DONE | branch[b].wslot[1] = W_DONE
  end;

cover "write retry waiting"
  wr.retry.count > 0;

cover "read retry waiting"
  rd.retry.count > 0;

cover "erased burst in a read slot"
  exists b : branch_t do
    exists s : slot_t do
      branch[b].rb_avail[s] & branch[b].rb_data[s].kind = K_ERASED
    end
  end;

cover "both directions at the outstanding limit"
  wr.outstanding = MAX_OUT & rd.outstanding = MAX_OUT;

cover "write and read of one branch in the interconnect"
  ic_aw.count > 0 & ic_ar.count > 0 & ic_aw.entry[0].branch = ic_ar.entry[0].branch;

cover "response discarded in a drain"
  phase = DRAIN & (ic_b.count > 0 | ic_r.count > 0);

cover "ring wraps"
  exists b : branch_t do branch[b].wr_ring < branch[b].rd_ring end;
