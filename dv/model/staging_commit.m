-- Staging segment with the two-cycle page commit

const
  DEPTH: 4;         -- staging entries in the segment
  PAGE: 2;          -- beats per page
  NPAGE: 3;         -- pages in the command
  NBEAT: 6;         -- NPAGE * PAGE
  FAULTS: 2;        -- poisoned beats and failed checks the host may cause
  PMOD: 8;          -- pointer modulus, 2 * DEPTH

type
  ptr_t: 0..PMOD-1;
  dist_t: 0..PMOD-1;
  seq_t: 0..NBEAT;
  slot_t: 0..DEPTH-1;
  own_t: enum { FREE, WRITTEN, COMMITTED };
  entry_t: record
    own: own_t;     -- free, written and uncommitted, or committed and not drained
    seq: seq_t;     -- beat number of the data held
    good: boolean;  -- arrived clean and not failed by its check
  end;
  check_t: record
    valid: boolean;
    page_end: boolean;  -- the beat ends its page
    pos: ptr_t;         -- write pointer after the beat
    seq: seq_t;         -- beat number after the beat
  end;

var
  wr: ptr_t;            -- write pointer
  bd: ptr_t;            -- committed boundary
  rd: ptr_t;            -- read pointer
  iss: ptr_t;           -- end of the space claimed by issued reads
  inflight: 0..DEPTH;   -- beats requested and not yet arrived, to be written
  drop: 0..DEPTH;       -- beats still to arrive and to be dropped
  wseq: seq_t;          -- beat number of the next beat written
  bseq: seq_t;          -- beat number at the boundary
  fseq: seq_t;          -- beat number of the next beat to request
  nxt: seq_t;           -- next beat number the drain must see
  consumed: 0..NBEAT;   -- credit consumed by drained beats
  attempt: 0..2;        -- failures since the last commit
  faults: 0..FAULTS;
  stopped: boolean;     -- command failed or stopped
  landed: boolean;      -- a page committed in the last cycle
  check1: check_t;      -- clean beat taken one cycle ago
  check2: check_t;      -- clean beat taken two cycles ago, checked now
  mem: array [slot_t] of entry_t;

function dist(a: ptr_t; b: ptr_t): dist_t;
begin
  return (a + PMOD - b) % PMOD;
end;

function slot(p: ptr_t): slot_t;
begin
  return p % DEPTH;
end;

procedure free_entry(p: ptr_t);
begin
  mem[slot(p)].own := FREE;
  undefine mem[slot(p)].seq;
  undefine mem[slot(p)].good;
end;

procedure clear_check(var c: check_t);
begin
  c.valid := false;
  undefine c.page_end;
  undefine c.pos;
  undefine c.seq;
end;

-- One clock cycle with every combination of the stream's events
ruleset arrive: 0..2; check_fail: boolean; drain: boolean; issue: boolean; stop: boolean do
  rule "cycle"
    -- arrive: 0 none, 1 clean beat, 2 poisoned beat
    (arrive = 0 | inflight + drop > 0) &
    (arrive != 2 | faults < FAULTS) &
    (!check_fail | (check2.valid & faults < FAULTS & !(arrive = 2 & faults + 1 = FAULTS))) &
    (!drain | dist(bd, rd) > 0) &
    (!issue | (!stopped & fseq < NBEAT & dist(iss, rd) + PAGE <= DEPTH &
                inflight + drop + PAGE <= DEPTH)) &
    (!stop | !stopped)
  ==>
  var
    wr_n: ptr_t; bd_n: ptr_t; rd_n: ptr_t; iss_n: ptr_t;
    inflight_n: 0..DEPTH; drop_n: 0..DEPTH;
    wseq_n: seq_t; bseq_n: seq_t; fseq_n: seq_t;
    live: boolean; poisoned: boolean; failure: boolean; commit: boolean; write: boolean;
    taken: check_t;
    p: ptr_t;
  begin
    wr_n := wr; bd_n := bd; rd_n := rd; iss_n := iss;
    inflight_n := inflight; drop_n := drop;
    wseq_n := wseq; bseq_n := bseq; fseq_n := fseq;
    clear_check(taken);

    -- Arrival: dropped beats first, in order
    live := false;
    poisoned := false;
    if arrive != 0 then
      if arrive = 2 then faults := faults + 1; endif;
      if drop > 0 then
        drop_n := drop - 1;
      else
        assert inflight > 0 "beat with no read outstanding";
        inflight_n := inflight - 1;
        live := true;
        poisoned := (arrive = 2);
      endif;
    endif;

    -- The check of the beat taken two cycles ago fails it
    if check_fail then
      faults := faults + 1;
      p := (check2.pos + PMOD - 1) % PMOD;
      assert mem[slot(p)].own = WRITTEN "checked beat not in staging";
      mem[slot(p)].good := false;
    endif;

    -- A failure in the cycle of a page commit cancels that commit
    failure := poisoned | check_fail;
    commit := check2.valid & check2.page_end & !failure;
    write := live & !failure;
    cover check2.valid & check2.page_end & poisoned "poisoned beat at a commit";
    cover check2.valid & check2.page_end & check_fail "failed check at a commit";
    cover check1.valid & check1.page_end & poisoned "poisoned beat one cycle before a commit";
    cover landed & poisoned "poisoned beat one cycle after a commit";
    landed := commit;

    -- Commit the page that the checked beat ends
    if commit then
      p := bd;
      while p != check2.pos do
        assert mem[slot(p)].own = WRITTEN "commit of an entry not written";
        assert mem[slot(p)].good "failed beat committed";
        mem[slot(p)].own := COMMITTED;
        p := (p + 1) % PMOD;
      endwhile;
      bd_n := check2.pos;
      bseq_n := check2.seq;
      attempt := 0;
    endif;

    -- Write a clean beat; its page may commit two cycles later
    if write then
      assert dist(wr, rd) < DEPTH "write into a full segment";
      assert mem[slot(wr)].own = FREE "write over an entry in use";
      mem[slot(wr)].own := WRITTEN;
      mem[slot(wr)].seq := wseq;
      mem[slot(wr)].good := true;
      wr_n := (wr + 1) % PMOD;
      wseq_n := wseq + 1;
      taken.valid := true;
      taken.page_end := (wseq_n % PAGE = 0);
      taken.pos := wr_n;
      taken.seq := wseq_n;
    endif;
    check2 := check1;
    check1 := taken;

    -- Failure: reload the write pointer from the boundary and drop the rest in flight
    if failure then
      p := bd_n;
      while p != wr_n do
        free_entry(p);
        p := (p + 1) % PMOD;
      endwhile;
      wr_n := bd_n;
      wseq_n := bseq_n;
      drop_n := drop_n + inflight_n;
      inflight_n := 0;
      iss_n := bd_n;
      fseq_n := bseq_n;
      clear_check(check1);
      clear_check(check2);
      if attempt = 1 then
        stopped := true;
      else
        attempt := attempt + 1;
      endif;
    endif;

    -- Drain one committed beat
    if drain then
      assert mem[slot(rd)].own = COMMITTED "drain of an uncommitted entry";
      assert mem[slot(rd)].good "failed beat drained";
      assert mem[slot(rd)].seq = nxt "beat drained out of order or twice";
      free_entry(rd);
      nxt := nxt + 1;
      consumed := consumed + 1;
      rd_n := (rd + 1) % PMOD;
    endif;

    -- Stop: discard uncommitted data, drop beats in flight, skip committed data
    if stop then
      stopped := true;
    endif;
    if stopped then
      p := rd_n;
      while p != wr_n do
        free_entry(p);
        p := (p + 1) % PMOD;
      endwhile;
      drop_n := drop_n + inflight_n;
      inflight_n := 0;
      wr_n := bd_n;
      iss_n := bd_n;
      wseq_n := bseq_n;
      fseq_n := bseq_n;
      nxt := bseq_n;
      rd_n := bd_n;
      clear_check(check1);
      clear_check(check2);
    endif;

    -- Issue one page read with room for every entry it can fill
    if issue & !stopped then
      iss_n := (iss_n + PAGE) % PMOD;
      inflight_n := inflight_n + PAGE;
      fseq_n := fseq_n + PAGE;
    endif;

    wr := wr_n; bd := bd_n; rd := rd_n; iss := iss_n;
    inflight := inflight_n; drop := drop_n;
    wseq := wseq_n; bseq := bseq_n; fseq := fseq_n;
  end;
endruleset;

rule "finished"
  (stopped | nxt = NBEAT) & inflight = 0 & drop = 0 & !check1.valid & !check2.valid
==>
begin
end;

startstate
begin
  wr := 0; bd := 0; rd := 0; iss := 0;
  inflight := 0; drop := 0;
  wseq := 0; bseq := 0; fseq := 0; nxt := 0;
  consumed := 0; attempt := 0; faults := 0;
  stopped := false;
  landed := false;
  clear_check(check1);
  clear_check(check2);
  for i: slot_t do
    mem[i].own := FREE;
    undefine mem[i].seq;
    undefine mem[i].good;
  endfor;
end;

invariant "pointer order"
  dist(bd, rd) <= dist(wr, rd) & dist(wr, rd) <= dist(iss, rd) & dist(iss, rd) <= DEPTH;

invariant "room covers every beat in flight"
  dist(iss, wr) = inflight;

invariant "entries owned by the drain, the stream or no one"
  forall i: 0..DEPTH-1 do
    (i < dist(bd, rd) -> mem[slot((rd + i) % PMOD)].own = COMMITTED) &
    ((i >= dist(bd, rd) & i < dist(wr, rd)) -> mem[slot((rd + i) % PMOD)].own = WRITTEN) &
    (i >= dist(wr, rd) -> mem[slot((rd + i) % PMOD)].own = FREE)
  endforall;

invariant "checked beats lie between the boundary and the write pointer"
  (!check1.valid | (dist(check1.pos, bd) > 0 & dist(check1.pos, bd) <= dist(wr, bd))) &
  (!check2.valid | (dist(check2.pos, bd) > 0 & dist(check2.pos, bd) <= dist(wr, bd)));

invariant "credit counts only drained beats"
  consumed = nxt | stopped;

invariant "every committed beat drained once"
  !(inflight = 0 & drop = 0 & !stopped & fseq = NBEAT & wr = bd & rd = bd) | nxt = NBEAT;
