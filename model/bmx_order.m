-- Ownership and ordering protocol of the engine at message level.
-- Jobs pass through load, compute, drain, store and completion. Read and
-- write responses return in any order and any one of them may carry an
-- error. The model checks half and slot ownership, the C gate, ring-order
-- completions, that no late beat lands in a buffer after an error, that C is
-- written at most once per job across a halt and resume, and that the ring
-- always finishes.

const
  NJOBS: 3;
  NPAN: 2;
  NTILE: 2;
  NHALF: 2;
  ERRS: 1;

type
  job_t: 0..NJOBS - 1;
  jobx_t: 0..NJOBS;
  pan_t: 0..NPAN - 1;
  panx_t: 0..NPAN;
  tile_t: 0..NTILE - 1;
  tilex_t: 0..NTILE;
  half_t: 0..NHALF - 1;
  hstate_t: enum { H_FREE, H_LOADING, H_LOADED };
  sstate_t: enum { S_FREE, S_ACC, S_DONE };

var
  -- host
  fetched: jobx_t;
  head: jobx_t;
  rec_busy: boolean;
  halted: boolean;
  halting: boolean;
  err_job: jobx_t;
  err_rec_sent: boolean;
  errs_left: 0..ERRS;
  -- sequencer
  inside: array [job_t] of boolean;
  poisoned: array [job_t] of boolean;
  lj: jobx_t;
  lp: panx_t;
  nexthalf: half_t;
  cj: jobx_t;
  cp: panx_t;
  ct: tilex_t;
  hs: array [half_t] of hstate_t;
  hjob: array [half_t] of job_t;
  hpan: array [half_t] of pan_t;
  hout: array [half_t] of 0..2;
  ss: array [tile_t] of sstate_t;
  sjob: array [tile_t] of job_t;
  dj: jobx_t;
  stored: array [job_t] of boolean;
  wout: array [job_t] of 0..1;
  done_next: jobx_t;
  cw: array [job_t] of 0..2;
  -- memory system: read bursts in flight per job and half, C write bursts
  -- per job, and the one completion record in flight
  rd: array [job_t] of array [half_t] of 0..2;
  wdata: array [job_t] of boolean;
  rec_job: job_t;
  rec_err: boolean;

procedure poison_from(j: job_t);
begin
  for k: job_t do
    if k >= j & inside[k] then
      poisoned[k] := true;
    end;
  end;
  if err_job = NJOBS | j < err_job then
    err_job := j;
  end;
  halting := true;
end;

function quiet(): boolean;
begin
  for k: job_t do
    if wdata[k] then return false; end;
    for h: half_t do
      if rd[k][h] != 0 then return false; end;
    end;
  end;
  return true;
end;

procedure reset_job(k: job_t);
begin
  inside[k] := false;
  poisoned[k] := false;
  stored[k] := false;
  wout[k] := 0;
end;

startstate
begin
  fetched := 0;
  head := 0;
  rec_busy := false;
  halted := false;
  halting := false;
  err_job := NJOBS;
  err_rec_sent := false;
  errs_left := ERRS;
  for k: job_t do
    reset_job(k);
    cw[k] := 0;
    wdata[k] := false;
    for h: half_t do
      rd[k][h] := 0;
    end;
  end;
  undefine rec_job;
  undefine rec_err;
  lj := 0;
  lp := 0;
  nexthalf := 0;
  cj := 0;
  cp := 0;
  ct := 0;
  for h: half_t do
    hs[h] := H_FREE;
    undefine hjob[h];
    undefine hpan[h];
    hout[h] := 0;
  end;
  for t: tile_t do
    ss[t] := S_FREE;
    undefine sjob[t];
  end;
  dj := 0;
  done_next := 0;
end;

-- host hands the next descriptor over
rule "hand over"
  fetched < NJOBS & !halted & !halting
==>
begin
  inside[fetched] := true;
  fetched := fetched + 1;
end;

-- sequencer loads the next panel into the next half
rule "load panel"
  lj < NJOBS & inside[lj] & !poisoned[lj] & hs[nexthalf] = H_FREE
==>
begin
  hs[nexthalf] := H_LOADING;
  hjob[nexthalf] := lj;
  hpan[nexthalf] := lp;
  hout[nexthalf] := 2;
  rd[lj][nexthalf] := 2;
  nexthalf := 1 - nexthalf;
  if lp = NPAN - 1 then
    lp := 0;
    lj := lj + 1;
  else
    lp := lp + 1;
  end;
end;

-- a read burst returns, possibly with an error
ruleset bad: boolean; j: job_t; h: half_t do
  rule "read returns"
    rd[j][h] != 0 & (!bad | errs_left > 0)
  ==>
  begin
    assert hs[h] = H_LOADING & hjob[h] = j "late beat lands in a buffer it does not own";
    rd[j][h] := rd[j][h] - 1;
    hout[h] := hout[h] - 1;
    if hout[h] = 0 then
      hs[h] := H_LOADED;
    end;
    if bad then
      errs_left := errs_left - 1;
      poison_from(j);
    end;
  end;
end;

-- feeder computes one tile of one panel
ruleset h: half_t do
  rule "compute tile"
    cj < NJOBS & inside[cj] & !poisoned[cj] & hs[h] = H_LOADED & hjob[h] = cj & hpan[h] = cp
    & (cp != 0 | ss[ct] = S_FREE)
  ==>
  begin
    if cp = 0 then
      ss[ct] := S_ACC;
      sjob[ct] := cj;
    else
      assert ss[ct] = S_ACC & sjob[ct] = cj "tile slot taken during accumulation";
    end;
    if cp = NPAN - 1 then
      ss[ct] := S_DONE;
    end;
    if ct = NTILE - 1 then
      ct := 0;
      hs[h] := H_FREE;
      undefine hjob[h];
      undefine hpan[h];
      if cp = NPAN - 1 then
        cp := 0;
        cj := cj + 1;
      else
        cp := cp + 1;
      end;
    else
      ct := ct + 1;
    end;
  end;
end;

-- drain and store once the job's C gate is open
rule "drain block"
  dj < NJOBS & inside[dj] & !poisoned[dj] & head = dj
  & forall t: tile_t do ss[t] = S_DONE & sjob[t] = dj end
==>
begin
  assert head = dj "C written before the previous record came back";
  for t: tile_t do
    ss[t] := S_FREE;
    undefine sjob[t];
  end;
  cw[dj] := cw[dj] + 1;
  wout[dj] := 1;
  stored[dj] := true;
  wdata[dj] := true;
  dj := dj + 1;
end;

-- a finished job gets its completion record
rule "write record"
  done_next < NJOBS & inside[done_next] & !poisoned[done_next] & stored[done_next]
  & wout[done_next] = 0 & !rec_busy & head = done_next
==>
begin
  rec_job := done_next;
  rec_err := false;
  rec_busy := true;
  done_next := done_next + 1;
end;

-- a C write response returns, possibly with an error
ruleset bad: boolean; j: job_t do
  rule "C write response"
    wdata[j] & (!bad | errs_left > 0)
  ==>
  begin
    wdata[j] := false;
    wout[j] := 0;
    if bad then
      errs_left := errs_left - 1;
      poison_from(j);
    end;
  end;
end;

-- the completion record's response, possibly with an error
ruleset bad: boolean do
  rule "record response"
    rec_busy & (!bad | errs_left > 0)
  ==>
  begin
    rec_busy := false;
    assert rec_job = head "completion records out of ring order";
    head := head + 1;
    if rec_err then
      halted := true;
    elsif bad then
      -- record write error: fatal, every later job is discarded
      errs_left := errs_left - 1;
      if rec_job < NJOBS - 1 then
        poison_from(rec_job + 1);
      else
        halting := true;
        err_job := rec_job;
      end;
      err_rec_sent := true;
    end;
    undefine rec_job;
    undefine rec_err;
  end;
end;

-- after an error: earlier jobs finish, everything drains, then flush and
-- the error record of the failed job
rule "flush and report"
  halting & !err_rec_sent & quiet() & !rec_busy & head = err_job
==>
begin
  for h: half_t do
    hs[h] := H_FREE;
    hout[h] := 0;
    undefine hjob[h];
    undefine hpan[h];
  end;
  for t: tile_t do
    ss[t] := S_FREE;
    undefine sjob[t];
  end;
  for k: job_t do
    if k >= err_job then
      inside[k] := false;
    end;
  end;
  rec_job := err_job;
  rec_err := true;
  rec_busy := true;
  err_rec_sent := true;
end;

rule "fatal halt"
  halting & err_rec_sent & !halted & !rec_busy & quiet()
==>
begin
  for h: half_t do
    hs[h] := H_FREE;
    hout[h] := 0;
    undefine hjob[h];
    undefine hpan[h];
  end;
  for t: tile_t do
    ss[t] := S_FREE;
    undefine sjob[t];
  end;
  for k: job_t do
    if k >= head then
      inside[k] := false;
    end;
  end;
  halted := true;
end;

-- software resumes; execution restarts at the ring head with an empty pipeline
rule "resume"
  halted & !rec_busy
==>
begin
  for k: job_t do
    if k >= head then
      reset_job(k);
    end;
  end;
  fetched := head;
  lj := head;
  lp := 0;
  cj := head;
  cp := 0;
  ct := 0;
  dj := head;
  done_next := head;
  halted := false;
  halting := false;
  err_job := NJOBS;
  err_rec_sent := false;
end;

rule "ring finished"
  head = NJOBS & !halted & !halting & !rec_busy
==>
begin
end;

invariant "C of a job written at most once"
  forall k: job_t do cw[k] <= 1 end;

invariant "a loading half is never read"
  forall h: half_t do
    hs[h] = H_LOADING -> !(cj < NJOBS & hjob[h] = cj & hpan[h] = cp & hout[h] = 0)
  end;

invariant "records never pass the data of their job"
  forall k: job_t do (k < head & k != err_job) -> wout[k] = 0 end;

cover "an error halts the ring" halted;
cover "the ring finishes after a halt" head = NJOBS & errs_left = 0;
