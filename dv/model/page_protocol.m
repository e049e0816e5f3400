-- Host-to-device page protocol with credit and quiesce

const
  NCMD: 2;          -- Write commands through one stream
  NPAGE: 2;         -- pages per command
  PAGE: 2;          -- beats per page
  NBLK: 4;          -- blocks per command, NPAGE * PAGE
  DEPTH: 4;         -- staging entries
  PMOD: 8;          -- pointer modulus
  NREAD: 2;         -- page reads in flight, DEPTH / PAGE
  WINDOW: 4;        -- credit window the back end keeps open
  FAULTS: 2;        -- bad beats the host may return

type
  cmd_t: 0..NCMD-1;
  page_t: 0..NPAGE-1;
  beat_t: 0..PAGE-1;
  ptr_t: 0..PMOD-1;
  slot_t: 0..DEPTH-1;
  blk_t: 0..NBLK;
  total_t: 0..NCMD * NBLK;
  ridx_t: 0..NREAD-1;
  state_t: enum { IDLE, ADMITTED, ACTIVE, ENDED };

  cmd_rec: record
    st: state_t;
    next_page: 0..NPAGE;    -- next page to request
    committed: 0..NPAGE;    -- pages committed
    attempt: 0..2;          -- attempts of the page at the boundary
    stopped: boolean;       -- stopped or failed
    stop_drained: blk_t;    -- model only: blocks drained when it stopped
    drained: blk_t;         -- blocks written to DRAM, in order
    bpend: blk_t;           -- DRAM write responses outstanding
    rsv: blk_t;             -- credit still reserved
    dd: boolean;            -- data-done sent
    be_dd: boolean;         -- data-done seen by the back end
    be_done: boolean;       -- back-end completion received
    cqe: boolean;           -- completion posted
  end;

  slot_rec: record
    cmd: cmd_t;
    page: page_t;
    beat: beat_t;
    good: boolean;          -- model only: entry holds data of a clean attempt
  end;

  read_rec: record
    cmd: cmd_t;
    page: page_t;
    drop: boolean;          -- beats of this read are dropped on return
  end;

var
  cs: array [cmd_t] of cmd_rec;
  stage: array [slot_t] of slot_rec;
  wr: ptr_t;
  bd: ptr_t;
  rd: ptr_t;
  reads: array [ridx_t] of read_rec;
  nreads: 0..NREAD;
  head_beat: beat_t;
  cur: 0..NCMD;             -- command in the stream, NCMD when none
  faults: 0..FAULTS;
  consumed: total_t;        -- credit consumed
  reserved: total_t;        -- credit reserved
  limit: total_t;           -- be_credit_limit as the block sees it
  authorized: total_t;      -- what the back end has authorized
  reported: total_t;        -- blocks the back end has been told about
  qstop: boolean;           -- CC.EN cleared
  qdesc: boolean;           -- quiesce descriptor sent
  qdone: boolean;           -- quiesce completion received

function dist(a: ptr_t; b: ptr_t): ptr_t;
begin
  return (a + PMOD - b) % PMOD;
end;

function beats_out(): 0..DEPTH;
begin
  return nreads * PAGE - head_beat;
end;

-- A command stops: uncommitted data is discarded and reads in flight are dropped
procedure stop_stream(c: cmd_t);
begin
  if cur = c then
    for p: ptr_t do
      if dist(p, bd) < dist(wr, bd) then
        stage[p % DEPTH].good := false;
      endif;
    endfor;
    wr := bd;
    for i: ridx_t do
      if i < nreads then reads[i].drop := true; endif;
    endfor;
  endif;
  cs[c].next_page := NPAGE;
  cs[c].stopped := true;
  cs[c].stop_drained := cs[c].drained;
end;

-- Admit a command: its descriptor goes to the back end
ruleset c: cmd_t do
  rule "admit"
    !qstop & cs[c].st = IDLE & (c = 0 | cs[c - 1].st != IDLE)
  ==>
  begin
    cs[c].st := ADMITTED;
  end;
endruleset;

-- Enter the stream when the whole command is covered by credit
ruleset c: cmd_t do
  rule "enter"
    !qstop & cs[c].st = ADMITTED & !cs[c].stopped &
    (c = 0 | cs[c - 1].st != ADMITTED) &
    (cur = NCMD | cs[cur].committed = NPAGE | cs[cur].stopped) &
    nreads = 0 & limit >= consumed + reserved + NBLK
  ==>
  begin
    cs[c].st := ACTIVE;
    cs[c].rsv := NBLK;
    reserved := reserved + NBLK;
    cur := c;
  end;
endruleset;

-- Issue a page read with room for all its beats
rule "issue"
  !qstop & cur != NCMD & cs[cur].st = ACTIVE & cs[cur].next_page < NPAGE &
  nreads < NREAD & dist(wr, rd) + beats_out() + PAGE <= DEPTH
==>
begin
  reads[nreads].cmd := cur;
  reads[nreads].page := cs[cur].next_page;
  reads[nreads].drop := false;
  nreads := nreads + 1;
  cs[cur].next_page := cs[cur].next_page + 1;
end;

-- The host returns the next beat of the oldest read, clean or failed
ruleset bad: boolean do
  rule "host beat"
    nreads > 0 & (!bad | faults < FAULTS)
  ==>
  var c: cmd_t; p: page_t;
  begin
    c := reads[0].cmd;
    p := reads[0].page;
    if bad then faults := faults + 1; endif;
    if reads[0].drop | qstop then
      -- dropped by count
    elsif bad then
      -- rollback to the boundary and refetch once
      assert cur = c "failed beat for a command not in the stream";
      for q: ptr_t do
        if dist(q, bd) < dist(wr, bd) then
          stage[q % DEPTH].good := false;
        endif;
      endfor;
      wr := bd;
      for i: ridx_t do
        if i < nreads then reads[i].drop := true; endif;
      endfor;
      if cs[c].attempt = 1 then
        stop_stream(c);
      else
        cs[c].attempt := cs[c].attempt + 1;
        cs[c].next_page := cs[c].committed;
      endif;
    else
      assert cur = c "beat for a command not in the stream";
      assert p = cs[c].committed + dist(wr, bd) / PAGE "beat out of page order";
      assert dist(wr, rd) < DEPTH "write into a full segment";
      stage[wr % DEPTH].cmd := c;
      stage[wr % DEPTH].page := p;
      stage[wr % DEPTH].beat := head_beat;
      stage[wr % DEPTH].good := true;
      wr := (wr + 1) % PMOD;
      if head_beat = PAGE - 1 then
        bd := wr;
        cs[c].committed := cs[c].committed + 1;
        cs[c].attempt := 0;
      endif;
    endif;

    -- advance to the next beat or read
    if head_beat = PAGE - 1 then
      head_beat := 0;
      for i: ridx_t do
        if i + 1 < nreads then reads[i] := reads[i + 1]; endif;
      endfor;
      undefine reads[nreads - 1];
      nreads := nreads - 1;
    else
      head_beat := head_beat + 1;
    endif;
  end;
endruleset;

-- Drain one committed block, or skip it for a stopped command
rule "drain"
  rd != bd & !qstop
==>
var c: cmd_t;
begin
  c := stage[rd % DEPTH].cmd;
  assert stage[rd % DEPTH].good "failed data reached the drain";
  if cs[c].stopped then
    -- read-side skip
  else
    assert cs[c].drained = stage[rd % DEPTH].page * PAGE + stage[rd % DEPTH].beat
      "block drained out of order or twice";
    assert cs[c].rsv > 0 "block drained without a reservation";
    cs[c].drained := cs[c].drained + 1;
    cs[c].bpend := cs[c].bpend + 1;
    cs[c].rsv := cs[c].rsv - 1;
    reserved := reserved - 1;
    consumed := consumed + 1;
  endif;
  rd := (rd + 1) % PMOD;
end;

-- DRAM write response
ruleset c: cmd_t do
  rule "dram response"
    cs[c].bpend > 0
  ==>
  begin
    cs[c].bpend := cs[c].bpend - 1;
  end;
endruleset;

-- Data-done once the command's data has drained or been skipped and every response is back
ruleset c: cmd_t do
  rule "data done"
    !qstop & !cs[c].dd & cs[c].bpend = 0 &
    ((cs[c].st = ACTIVE & cs[c].drained = NBLK) |
     (cs[c].st = ACTIVE & cs[c].stopped & (cur != c | nreads = 0) &
      !exists p: ptr_t do dist(p, rd) < dist(wr, rd) & stage[p % DEPTH].cmd = c endexists) |
     (cs[c].st = ADMITTED & cs[c].stopped))
  ==>
  begin
    assert !cs[c].dd "second data-done";
    cs[c].dd := true;
    reserved := reserved - cs[c].rsv;
    cs[c].rsv := 0;
    cs[c].be_dd := true;
    reported := reported + cs[c].drained;
    if cur = c & cs[c].committed != NPAGE then
      cur := NCMD;
    endif;
  end;
endruleset;

-- Abort, SQ deletion or a back-end abort stops a command
ruleset c: cmd_t do
  rule "stop"
    !qstop & (cs[c].st = ADMITTED | cs[c].st = ACTIVE) & !cs[c].stopped & !cs[c].dd
  ==>
  begin
    stop_stream(c);
  end;
endruleset;

-- The back end completes a Write after its data-done
ruleset c: cmd_t do
  rule "back-end completion"
    !qdesc & cs[c].st != IDLE & cs[c].be_dd & !cs[c].be_done
  ==>
  begin
    cs[c].be_done := true;
  end;
endruleset;

-- Post the CQE once both events have arrived
ruleset c: cmd_t do
  rule "completion"
    !qstop & cs[c].be_done & cs[c].dd & cs[c].st != ENDED
  ==>
  begin
    assert !cs[c].cqe "second completion";
    assert cs[c].bpend = 0 "tag freed with DRAM writes outstanding";
    cs[c].cqe := true;
    cs[c].st := ENDED;
    if cur = c then cur := NCMD; endif;
  end;
endruleset;

-- The back end opens more credit; the port may skip or repeat values
rule "authorize"
  authorized < reported + WINDOW & authorized < NCMD * NBLK
==>
begin
  authorized := authorized + 1;
end;

rule "limit update"
  limit != authorized
==>
begin
  limit := authorized;
end;

-- CC.EN cleared
rule "clear enable"
  !qstop
==>
begin
  qstop := true;
  for c: cmd_t do
    if cs[c].st = ACTIVE then stop_stream(c); endif;
  endfor;
  rd := bd;
end;

rule "quiesce descriptor"
  qstop & !qdesc & nreads = 0 & forall c: cmd_t do cs[c].bpend = 0 endforall
==>
begin
  qdesc := true;
  reported := consumed;
end;

rule "quiesce completion"
  qdesc & !qdone
==>
begin
  qdone := true;
  reserved := 0;
  for c: cmd_t do
    cs[c].rsv := 0;
  endfor;
end;

rule "finished"
  (qdone | forall c: cmd_t do cs[c].st = ENDED endforall) &
  limit = authorized & nreads = 0
==>
begin
end;

startstate
begin
  for c: cmd_t do
    cs[c].st := IDLE;
    cs[c].next_page := 0;
    cs[c].committed := 0;
    cs[c].attempt := 0;
    cs[c].stopped := false;
    cs[c].stop_drained := 0;
    cs[c].drained := 0;
    cs[c].bpend := 0;
    cs[c].rsv := 0;
    cs[c].dd := false;
    cs[c].be_dd := false;
    cs[c].be_done := false;
    cs[c].cqe := false;
  endfor;
  for s: slot_t do
    stage[s].cmd := 0;
    stage[s].page := 0;
    stage[s].beat := 0;
    stage[s].good := false;
  endfor;
  undefine reads;
  wr := 0; bd := 0; rd := 0;
  nreads := 0; head_beat := 0;
  cur := NCMD; faults := 0;
  consumed := 0; reserved := 0;
  limit := WINDOW; authorized := WINDOW; reported := 0;
  qstop := false; qdesc := false; qdone := false;
end;

invariant "no credit used beyond authorization"
  consumed <= authorized;

invariant "credit counts only drained blocks"
  consumed = (cs[0].drained + cs[1].drained);

invariant "reservation covers the rest of each command"
  qdone | reserved = cs[0].rsv + cs[1].rsv;

invariant "every committed block drained before data-done"
  forall c: cmd_t do
    !(cs[c].dd & !cs[c].stopped) | cs[c].drained = NBLK
  endforall;

invariant "nothing of a stopped command drains after the stop"
  forall c: cmd_t do !cs[c].stopped | cs[c].drained = cs[c].stop_drained endforall;

invariant "completion only after data-done"
  forall c: cmd_t do !cs[c].cqe | cs[c].dd endforall;
