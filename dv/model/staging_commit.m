-- Staging segment with the two-cycle page commit

const
  DEPTH: 4;         -- staging entries in the segment
  PAGE: 2;          -- beats per host page, a beat being one 64-byte block
  NPAGE: 3;         -- pages in the command
  NBEAT: 6;         -- NPAGE * PAGE
  SECTOR: 3;        -- beats per sector, so pages 0 and 1 end inside a sector
  NSECT: 2;         -- NBEAT / SECTOR
  SPLIT: 0;         -- sector whose tuple crosses a host boundary and arrives in two beats
  MBLOCKS: 1;       -- 64-byte metadata blocks, the tuples of both sectors in one
  FLIGHT: 6;        -- data and metadata beats outstanding, for the stream's eight reads
  FAULTS: 2;        -- poisoned beats and failed checks the host may cause
  PMOD: 8;          -- pointer modulus, 2 * DEPTH

type
  ptr_t: 0..PMOD-1;
  dist_t: 0..PMOD-1;
  seq_t: 0..NBEAT;
  slot_t: 0..DEPTH-1;
  sect_t: 0..NSECT-1;
  epoch_t: 0..FAULTS;
  own_t: enum { FREE, WRITTEN, COMMITTED };
  tuple_state_t: enum { ABSENT, PARTIAL, HELD, STORED };
  entry_t: record
    own: own_t;     -- free, written and uncommitted, or committed and not drained
    seq: seq_t;     -- beat number of the data held
    good: boolean;  -- arrived clean and not failed by its check
    epoch: epoch_t; -- attempt that wrote it
  end;
  tuple_t: record
    state: tuple_state_t;  -- in the host metadata block (partial or whole) or stored with its sector
    epoch: epoch_t;        -- attempt that read its first part
  end;
  check_t: record
    valid: boolean;
    page_end: boolean;    -- the beat ends its page
    sector_end: boolean;  -- the beat ends its sector
    pos: ptr_t;           -- write pointer after the beat
    seq: seq_t;           -- beat number after the beat
  end;

var
  wr: ptr_t;            -- write pointer
  bd: ptr_t;            -- committed boundary
  rd: ptr_t;            -- read pointer
  iss: ptr_t;           -- end of the space claimed by issued reads
  inflight: 0..FLIGHT;  -- beats requested and not yet arrived, to be taken
  drop: 0..FLIGHT;      -- beats still to arrive and to be dropped
  mgot: 0..2;           -- metadata beats taken of the read now arriving
  wseq: seq_t;          -- beat number of the next beat written
  bseq: seq_t;          -- beat number at the boundary
  fseq: seq_t;          -- beat number of the next beat to request
  nxt: seq_t;           -- next beat number the drain must see
  attempt: 0..2;        -- failures since the boundary last moved
  faults: 0..FAULTS;
  epoch: epoch_t;       -- rollbacks so far
  stopped: boolean;     -- command failed or stopped
  landed: boolean;      -- a page committed in the last cycle
  check1: check_t;      -- clean beat taken one cycle ago
  check2: check_t;      -- clean beat taken two cycles ago, checked now
  mem: array [slot_t] of entry_t;
  tuple: array [sect_t] of tuple_t;
  passed: array [sect_t] of boolean;  -- sector checked in the current attempt or committed
  dcredit: seq_t;       -- data blocks counted as credit
  mcredit: 0..MBLOCKS;  -- metadata blocks counted as credit
  mwritten: boolean;    -- metadata block written to its slot
  done: boolean;        -- data-done sent

function dist(a: ptr_t; b: ptr_t): dist_t;
begin
  return (a + PMOD - b) % PMOD;
end;

function slot(p: ptr_t): slot_t;
begin
  return p % DEPTH;
end;

function parts(s: sect_t): 1..2;
begin
  if s = SPLIT then return 2; endif;
  return 1;
end;

function sector_end(s: sect_t): seq_t;
begin
  return (s + 1) * SECTOR;
end;

-- End a read at the next page end. A refetch from a sector end inside a page reads
-- only the rest of that page.
function read_end(a: seq_t): 0..NBEAT+PAGE;
begin
  return (a / PAGE + 1) * PAGE;
end;

-- Count the tuple beats read ahead of the data from a
function meta_beats(a: seq_t): 0..2;
var n: 0..2;
begin
  n := 0;
  for s: sect_t do
    if sector_end(s) > a & sector_end(s) <= read_end(a) then
      n := n + parts(s);
    endif;
  endfor;
  return n;
end;

function meta_sector(a: seq_t): sect_t;
begin
  for s: sect_t do
    if sector_end(s) > a & sector_end(s) <= read_end(a) then
      return s;
    endif;
  endfor;
  error "metadata beat of a read that ends no sector";
end;

function block_full(): boolean;
begin
  for s: sect_t do
    if tuple[s].state != STORED then return false; endif;
  endfor;
  return true;
end;

function blocks(): 0..NBEAT+MBLOCKS;
begin
  return dcredit + mcredit;
end;

procedure free_entry(p: ptr_t);
begin
  mem[slot(p)].own := FREE;
  undefine mem[slot(p)].seq;
  undefine mem[slot(p)].good;
  undefine mem[slot(p)].epoch;
end;

procedure clear_check(var c: check_t);
begin
  c.valid := false;
  undefine c.page_end;
  undefine c.sector_end;
  undefine c.pos;
  undefine c.seq;
end;

-- Drop the tuples and check results above the boundary
procedure clear_tuples(b: seq_t);
begin
  for s: sect_t do
    if sector_end(s) > b then
      tuple[s].state := ABSENT;
      undefine tuple[s].epoch;
      passed[s] := false;
    endif;
  endfor;
end;

-- Count one data block as credit when it is written to DRAM
procedure credit_data(p: ptr_t);
begin
  assert mem[slot(p)].own = COMMITTED "credit for data not committed";
  assert mem[slot(p)].seq = dcredit "data block credited out of order or twice";
  dcredit := dcredit + 1;
end;

-- One clock cycle with every combination of the stream's events
ruleset arrive: 0..2; check_fail: boolean; drain: boolean; issue: boolean; stop: boolean;
        meta_write: boolean do
  rule "cycle"
    -- arrive: 0 none, 1 clean beat, 2 poisoned beat
    !done &
    (arrive = 0 | inflight + drop > 0) &
    (arrive != 2 | faults < FAULTS) &
    (!check_fail | (check2.valid & check2.sector_end & faults < FAULTS &
                    !(arrive = 2 & faults + 1 = FAULTS))) &
    (!drain | dist(bd, rd) > 0) &
    (!issue | (!stopped & fseq < NBEAT &
                dist(iss, rd) + read_end(fseq) - fseq <= DEPTH &
                inflight + drop + read_end(fseq) - fseq + meta_beats(fseq) <= FLIGHT)) &
    (!stop | !stopped) &
    (!meta_write | (block_full() & !mwritten & !stopped))
  ==>
  var
    wr_n: ptr_t; bd_n: ptr_t; rd_n: ptr_t; iss_n: ptr_t;
    inflight_n: 0..FLIGHT; drop_n: 0..FLIGHT;
    wseq_n: seq_t; bseq_n: seq_t; fseq_n: seq_t;
    live: boolean; poisoned: boolean; failure: boolean; commit: boolean; write: boolean;
    meta: boolean;
    taken: check_t;
    p: ptr_t;
    s: sect_t;
    nb: seq_t;
  begin
    wr_n := wr; bd_n := bd; rd_n := rd; iss_n := iss;
    inflight_n := inflight; drop_n := drop;
    wseq_n := wseq; bseq_n := bseq; fseq_n := fseq;
    clear_check(taken);

    -- Take the next beat, dropped beats first
    live := false;
    poisoned := false;
    meta := false;
    if arrive != 0 then
      if arrive = 2 then faults := faults + 1; endif;
      if drop > 0 then
        drop_n := drop - 1;
      else
        assert inflight > 0 "beat with no read outstanding";
        inflight_n := inflight - 1;
        live := true;
        poisoned := (arrive = 2);
        meta := (wseq % PAGE = 0 | wseq = bseq) & mgot < meta_beats(wseq);
      endif;
    endif;

    -- Check the sector that ended two cycles ago
    if check2.valid & check2.sector_end then
      s := check2.seq / SECTOR - 1;
      assert tuple[s].state = HELD "sector checked without its whole tuple";
      if check_fail then
        faults := faults + 1;
        p := (check2.pos + PMOD - 1) % PMOD;
        assert mem[slot(p)].own = WRITTEN "checked beat not in staging";
        mem[slot(p)].good := false;
      else
        passed[s] := true;
      endif;
    endif;

    -- Cancel a commit that meets a failure in the same cycle
    failure := poisoned | check_fail;
    commit := check2.valid & check2.page_end & !failure;
    write := live & !meta & !failure;
    cover check2.valid & check2.page_end & poisoned "poisoned beat at a commit";
    cover check2.valid & check2.page_end & check_fail "failed check at a commit";
    cover check1.valid & check1.page_end & poisoned "poisoned beat one cycle before a commit";
    cover landed & poisoned "poisoned beat one cycle after a commit";
    cover meta & poisoned & mgot = 1 "poisoned second part of a split tuple";
    cover failure & bseq_n % PAGE != 0 "rollback to a sector end inside a page";
    landed := commit;

    -- Commit up to the last checked sector end in the page
    if commit then
      nb := (check2.seq / SECTOR) * SECTOR;
      cover nb < check2.seq & nb > bseq "page committed up to a sector end inside it";
      cover nb = bseq "page that ends inside a sector left uncommitted";
      if nb > bseq then
        p := bd;
        while p != (bd + nb - bseq) % PMOD do
          assert mem[slot(p)].own = WRITTEN "commit of an entry not written";
          assert mem[slot(p)].good "failed beat committed";
          assert mem[slot(p)].epoch = epoch "beat of a discarded page committed";
          p := (p + 1) % PMOD;
        endwhile;
        p := bd;
        while p != (bd + nb - bseq) % PMOD do
          assert passed[mem[slot(p)].seq / SECTOR] "beat committed before its sector's check";
          mem[slot(p)].own := COMMITTED;
          p := (p + 1) % PMOD;
        endwhile;
        for t: sect_t do
          if sector_end(t) > bseq & sector_end(t) <= nb then
            assert tuple[t].state = HELD "sector committed without its tuple";
            assert tuple[t].epoch = epoch "tuple of a discarded page committed";
            tuple[t].state := STORED;
          endif;
        endfor;
        bd_n := (bd + nb - bseq) % PMOD;
        bseq_n := nb;
        attempt := 0;
      endif;
    endif;

    -- Store a clean metadata beat in the host metadata block
    if live & meta & !failure then
      s := meta_sector(wseq);
      if mgot = 0 then
        assert tuple[s].state = ABSENT "tuple read over one in use";
        tuple[s].epoch := epoch;
      else
        assert tuple[s].state = PARTIAL "second part of a tuple without its first";
      endif;
      if mgot + 1 = parts(s) then
        tuple[s].state := HELD;
      else
        tuple[s].state := PARTIAL;
      endif;
      mgot := mgot + 1;
    endif;

    -- Write a clean beat, whose page may commit two cycles later
    if write then
      assert dist(wr, rd) < DEPTH "write into a full segment";
      assert mem[slot(wr)].own = FREE "write over an entry in use";
      mem[slot(wr)].own := WRITTEN;
      mem[slot(wr)].seq := wseq;
      mem[slot(wr)].good := true;
      mem[slot(wr)].epoch := epoch;
      mgot := 0;
      wr_n := (wr + 1) % PMOD;
      wseq_n := wseq + 1;
      taken.valid := true;
      taken.page_end := (wseq_n % PAGE = 0);
      taken.sector_end := (wseq_n % SECTOR = 0);
      taken.pos := wr_n;
      taken.seq := wseq_n;
    endif;
    check2 := check1;
    check1 := taken;

    -- Roll back to the boundary and drop the rest in flight
    if failure then
      p := bd_n;
      while p != wr_n do
        free_entry(p);
        p := (p + 1) % PMOD;
      endwhile;
      clear_tuples(bseq_n);
      wr_n := bd_n;
      wseq_n := bseq_n;
      drop_n := drop_n + inflight_n;
      inflight_n := 0;
      mgot := 0;
      iss_n := bd_n;
      fseq_n := bseq_n;
      clear_check(check1);
      clear_check(check2);
      epoch := epoch + 1;
      if attempt = 1 then
        stopped := true;
      else
        attempt := attempt + 1;
      endif;
    endif;

    -- Drain one committed beat to DRAM
    if drain then
      assert mem[slot(rd)].own = COMMITTED "drain of an uncommitted entry";
      assert mem[slot(rd)].good "failed beat drained";
      assert mem[slot(rd)].seq = nxt "beat drained out of order or twice";
      credit_data(rd);
      free_entry(rd);
      nxt := nxt + 1;
      rd_n := (rd + 1) % PMOD;
    endif;

    -- Write the metadata block once every tuple in it is stored
    cover meta_write & nxt < NBEAT "metadata block written ahead of the last data";
    if meta_write then
      assert mcredit < MBLOCKS "metadata block credited twice";
      mcredit := mcredit + 1;
      mwritten := true;
    endif;

    -- Stop, skipping committed data and discarding the rest
    cover stop & (tuple[SPLIT].state = PARTIAL) "stop with half a tuple held";
    cover stop & mwritten & nxt < NBEAT "stop after the metadata block was written";
    if stop then
      stopped := true;
    endif;
    if stopped then
      p := rd_n;
      while p != wr_n do
        free_entry(p);
        p := (p + 1) % PMOD;
      endwhile;
      clear_tuples(bseq_n);
      drop_n := drop_n + inflight_n;
      inflight_n := 0;
      mgot := 0;
      wr_n := bd_n;
      iss_n := bd_n;
      wseq_n := bseq_n;
      fseq_n := bseq_n;
      nxt := bseq_n;
      rd_n := bd_n;
      clear_check(check1);
      clear_check(check2);
    endif;

    -- Issue one read up to the next page end, metadata included, with room for its data
    if issue & !stopped then
      iss_n := (iss_n + read_end(fseq_n) - fseq_n) % PMOD;
      inflight_n := inflight_n + read_end(fseq_n) - fseq_n + meta_beats(fseq_n);
      fseq_n := read_end(fseq_n);
    endif;

    wr := wr_n; bd := bd_n; rd := rd_n; iss := iss_n;
    inflight := inflight_n; drop := drop_n;
    wseq := wseq_n; bseq := bseq_n; fseq := fseq_n;
  end;
endruleset;

-- Send data-done once every DRAM write of the command is done
rule "data-done"
  !done & (stopped | nxt = NBEAT) & (stopped | mwritten) &
  inflight = 0 & drop = 0 & !check1.valid & !check2.valid
==>
begin
  assert stopped | blocks() = NBEAT + MBLOCKS "committed block of a finished command not credited";
  done := true;
end;

rule "finished"
  done
==>
begin
end;

startstate
begin
  wr := 0; bd := 0; rd := 0; iss := 0;
  inflight := 0; drop := 0; mgot := 0;
  wseq := 0; bseq := 0; fseq := 0; nxt := 0;
  attempt := 0; faults := 0; epoch := 0;
  stopped := false;
  landed := false;
  clear_check(check1);
  clear_check(check2);
  for i: slot_t do
    mem[i].own := FREE;
    undefine mem[i].seq;
    undefine mem[i].good;
    undefine mem[i].epoch;
  endfor;
  for s: sect_t do
    tuple[s].state := ABSENT;
    undefine tuple[s].epoch;
    passed[s] := false;
  endfor;
  dcredit := 0; mcredit := 0;
  mwritten := false;
  done := false;
end;

invariant "pointer order"
  dist(bd, rd) <= dist(wr, rd) & dist(wr, rd) <= dist(iss, rd) & dist(iss, rd) <= DEPTH;

invariant "room covers every data beat in flight"
  dist(iss, wr) <= inflight;

invariant "entries owned by the drain, the stream or no one"
  forall i: 0..DEPTH-1 do
    (i < dist(bd, rd) -> mem[slot((rd + i) % PMOD)].own = COMMITTED) &
    ((i >= dist(bd, rd) & i < dist(wr, rd)) -> mem[slot((rd + i) % PMOD)].own = WRITTEN) &
    (i >= dist(wr, rd) -> mem[slot((rd + i) % PMOD)].own = FREE)
  endforall;

invariant "checked beats lie between the boundary and the write pointer"
  (!check1.valid | (dist(check1.pos, bd) > 0 & dist(check1.pos, bd) <= dist(wr, bd))) &
  (!check2.valid | (dist(check2.pos, bd) > 0 & dist(check2.pos, bd) <= dist(wr, bd)));

invariant "nothing of a discarded page kept or credited"
  dcredit <= bseq & (mwritten -> block_full()) &
  forall i: slot_t do
    mem[i].own = WRITTEN -> mem[i].epoch = epoch
  endforall;

invariant "credit counts each drained block once and in order"
  dcredit <= nxt & (stopped | dcredit = nxt) & (mcredit = 1) = mwritten;

invariant "beats committed only after their sector's check"
  bseq % SECTOR = 0 &
  forall s: sect_t do
    (sector_end(s) <= bseq -> passed[s]) &
    (passed[s] -> tuple[s].state = HELD | tuple[s].state = STORED)
  endforall;

invariant "metadata stored with its sector or not at all"
  forall s: sect_t do
    ((tuple[s].state = STORED) = (sector_end(s) <= bseq)) &
    (tuple[s].state = HELD | tuple[s].state = PARTIAL -> tuple[s].epoch = epoch)
  endforall;

invariant "every committed beat drained once"
  !(inflight = 0 & drop = 0 & !stopped & fseq = NBEAT & wr = bd & rd = bd) | nxt = NBEAT;
