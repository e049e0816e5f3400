-- Staging segment pointers, cycle by cycle

const
  DEPTH: 4;         -- staging entries in the segment
  PAGE: 2;          -- beats per page
  NPAGE: 3;         -- pages in the command
  NBEAT: 6;         -- NPAGE * PAGE
  FAULTS: 2;        -- bad beats the host may return
  PMOD: 8;          -- pointer modulus, 2 * DEPTH

type
  ptr_t: 0..PMOD-1;
  dist_t: 0..PMOD-1;
  seq_t: 0..NBEAT;
  slot_t: 0..DEPTH-1;
  entry_t: record
    seq: seq_t;
    clean: boolean;
  end;

var
  wr: ptr_t;            -- write pointer
  bd: ptr_t;            -- committed boundary
  rd: ptr_t;            -- read pointer
  iss: ptr_t;           -- end of the space claimed by issued reads
  inflight: 0..DEPTH;   -- beats requested and not yet arrived, to be written
  drop: 0..DEPTH;       -- beats still to arrive and to be dropped
  wseq: seq_t;          -- sequence number of the next beat written
  bseq: seq_t;          -- sequence number at the boundary
  fseq: seq_t;          -- sequence number of the next beat to request
  nxt: seq_t;           -- next sequence number the drain must see
  consumed: 0..NBEAT;   -- credit consumed by drained beats
  attempt: 0..2;        -- attempts of the page at the boundary
  faults: 0..FAULTS;
  stopped: boolean;     -- command failed or stopped
  mem: array [slot_t] of entry_t;

function dist(a: ptr_t; b: ptr_t): dist_t;
begin
  return (a + PMOD - b) % PMOD;
end;

function slot(p: ptr_t): slot_t;
begin
  return p % DEPTH;
end;

-- One clock cycle with every combination of the stream's events
ruleset arrive: 0..2; drain: boolean; issue: boolean; stop: boolean do
  rule "cycle"
    -- arrive: 0 none, 1 clean beat, 2 bad beat
    (arrive = 0 | inflight + drop > 0) &
    (arrive != 2 | faults < FAULTS) &
    (!drain | dist(bd, rd) > 0) &
    (!issue | (!stopped & fseq < NBEAT & dist(iss, rd) + PAGE <= DEPTH &
                inflight + drop + PAGE <= DEPTH)) &
    (!stop | !stopped)
  ==>
  var
    wr_n: ptr_t; bd_n: ptr_t; rd_n: ptr_t; iss_n: ptr_t;
    inflight_n: 0..DEPTH; drop_n: 0..DEPTH;
    wseq_n: seq_t; bseq_n: seq_t; fseq_n: seq_t;
    write: boolean; rollback: boolean;
  begin
    wr_n := wr; bd_n := bd; rd_n := rd; iss_n := iss;
    inflight_n := inflight; drop_n := drop;
    wseq_n := wseq; bseq_n := bseq; fseq_n := fseq;
    write := false; rollback := false;

    -- Arrival: dropped beats first, in order
    if arrive != 0 then
      if arrive = 2 then faults := faults + 1; endif;
      if drop > 0 then
        drop_n := drop - 1;
      else
        assert inflight > 0 "beat with no read outstanding";
        inflight_n := inflight - 1;
        if arrive = 2 then
          rollback := true;
        else
          write := true;
        endif;
      endif;
    endif;

    -- Write, and commit at a page end; a bad beat never reaches staging
    if write then
      assert dist(wr, rd) < DEPTH "write into a full segment";
      mem[slot(wr)].seq := wseq;
      mem[slot(wr)].clean := true;
      wr_n := (wr + 1) % PMOD;
      wseq_n := wseq + 1;
      if dist(wr_n, bd) = PAGE then
        bd_n := wr_n;
        bseq_n := wseq_n;
        attempt := 0;
      endif;
    endif;

    -- Rollback: reload the write pointer and drop the rest in flight
    if rollback then
      wr_n := bd;
      wseq_n := bseq;
      drop_n := drop_n + inflight_n;
      inflight_n := 0;
      iss_n := bd;
      fseq_n := bseq;
      if attempt = 1 then
        stopped := true;
      else
        attempt := attempt + 1;
      endif;
    endif;

    -- Drain one committed beat
    if drain then
      assert mem[slot(rd)].clean "failed beat drained";
      assert mem[slot(rd)].seq = nxt "beat drained out of order or twice";
      nxt := nxt + 1;
      consumed := consumed + 1;
      rd_n := (rd + 1) % PMOD;
    endif;

    -- Stop: discard uncommitted data, drop beats in flight, skip committed data
    if stop then
      stopped := true;
    endif;
    if stopped then
      drop_n := drop_n + inflight_n;
      inflight_n := 0;
      wr_n := bd_n;
      iss_n := bd_n;
      wseq_n := bseq_n;
      fseq_n := bseq_n;
      nxt := bseq_n;
      rd_n := bd_n;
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
  (stopped | nxt = NBEAT) & inflight = 0 & drop = 0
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
  for i: slot_t do
    mem[i].seq := 0;
    mem[i].clean := false;
  endfor;
end;

invariant "pointer order"
  dist(bd, rd) <= dist(wr, rd) & dist(wr, rd) <= dist(iss, rd) & dist(iss, rd) <= DEPTH;

invariant "room covers every beat in flight"
  dist(iss, wr) = inflight;

invariant "credit counts only drained beats"
  consumed = nxt | stopped;

invariant "every committed beat drained once"
  !(inflight = 0 & drop = 0 & !stopped & fseq = NBEAT & wr = bd & rd = bd) | nxt = NBEAT;
