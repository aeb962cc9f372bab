-- Append and read ordering of the attention engine at message level.
-- Jobs in ring order share one page of two 16-position blocks. The walker
-- issues one in-order read stream, read bursts return in any order, writes
-- and completion records share one AXI write ID and respond in order, and any
-- read or write response may carry an error. Each block stands for the one
-- position of it that a job may append, and its version is the ring position
-- of its last writer. The model checks that every read returns the value the
-- ring order defines, the write gate, ring-order records after their writes,
-- that no job writes after an earlier job's error, and that every state can
-- still finish.
--
-- What the model leaves out:
-- Resume after a halt, descriptor checks, Q and block-table reads, the KV
-- ring slots, Q and accumulator buffers, and bursts of several beats. At most
-- three reads are in flight and one error is injected per run. Every job
-- reads from position 0 of the page, and the first job has no fence. A
-- block's K and V rows are one location, the append sources of a job are one
-- read, each appended block is one write, and O with its statistics is one
-- write. A fenced job's reads stand for reads of what earlier jobs wrote as
-- O. Pages of other sequences carry no data hazard and are not modelled. The
-- write buffer has no capacity limit.
--
-- Decisions the plan left open:
-- A job's write gate opens on the OKAY response of the previous job's
-- record, not when that record is issued, so that a record error can never
-- follow a later job's write. The append source read comes first in its
-- job's part of the stream and waits for the same gate. The earlier appends
-- that hold a KV read are every append that the earlier descriptors ask for,
-- issued or not. A poisoned job's remaining reads are skipped, its buffered
-- write data is dropped at the head of the write buffer, and an error on one
-- of its bursts changes nothing, because every later job is poisoned with
-- it. An append with an error response may have left memory unchanged. The
-- error record names the earliest failed job.
--
-- Each ordering rule below can be turned off from run.sh (-D NAME=false) to
-- see what it prevents. With the write gate off or opened early its own
-- invariant is dropped too, so that the run shows a consequence and not the
-- missing gate itself.

const
  NJOBS: 3;
  NBLK: 2;
  ERRS: 1;
  RDMAX: 3;
  WRITE_GATE: true;
  -- opens the gate when the previous record is issued, not when it is back
  GATE_AT_ISSUE: false;
  SOURCE_GATE: true;
  APPEND_HOLD: true;
  EARLIER_APPEND_HOLD: true;
  FENCE: true;
  LAST_V_FIRST: true;
  -- 0 explores every job shape, 1 is review case A2 (a job of two blocks,
  -- then a rolled-back job that appends inside its only block)
  SCENARIO: 0;

  NSHAPE: 12;
  -- start codes for three jobs
  NCODE: NSHAPE / 2 * NSHAPE * NSHAPE;
  SLEN: NJOBS * (1 + 2 * NBLK);
  QLEN: NJOBS * (NBLK + 1) + 2;

type
  job_t: 0..NJOBS - 1;
  jobx_t: 0..NJOBS;
  blk_t: 0..NBLK - 1;
  nblk_t: 1..NBLK;
  ver_t: 0..NJOBS;
  pos_t: 0..SLEN - 1;
  posx_t: 0..SLEN;
  qpos_t: 0..QLEN - 1;
  qcnt_t: 0..QLEN;
  rkind_t: enum { R_APP, R_K, R_V };
  wkind_t: enum { W_APP, W_O, W_REC, W_ERR };

  read_r: record
    job: job_t;
    kind: rkind_t;
    blk: blk_t;
  end;

  write_r: record
    job: job_t;
    kind: wkind_t;
    blk: blk_t;
    landed: boolean;
  end;

var
  -- job fields, fixed at the start
  nblk: array [job_t] of nblk_t;
  app: array [job_t] of array [blk_t] of boolean;
  fence: array [job_t] of boolean;
  -- walker read stream
  stream: array [pos_t] of read_r;
  slen: posx_t;
  cursor: posx_t;
  inflight: array [pos_t] of boolean;
  -- host and sequencer
  fetched: jobx_t;
  head: jobx_t;
  rec_busy: boolean;
  poisoned: array [job_t] of boolean;
  halting: boolean;
  fatal: boolean;
  err_job: jobx_t;
  halted: boolean;
  errs_left: 0..ERRS;
  oprod: jobx_t;
  app_resp: array [job_t] of 0..NBLK;
  wresp: array [job_t] of 0..NBLK + 1;
  -- write buffer, then writes on the AXI write ID in issue order
  wb: array [qpos_t] of write_r;
  wbn: qcnt_t;
  wq: array [qpos_t] of write_r;
  wqn: qcnt_t;
  -- memory and checks
  ver: array [blk_t] of ver_t;
  olanded: array [job_t] of boolean;
  failed: array [job_t] of boolean;
  wrote: array [job_t] of boolean;

function napp(j: job_t): 0..NBLK;
var n: 0..NBLK;
begin
  n := 0;
  for b: blk_t do
    if app[j][b] then n := n + 1; end;
  end;
  return n;
end;

function holds(j: job_t; b: blk_t): boolean;
begin
  return app[j][b] & b < nblk[j];
end;

function appends_done(j: job_t): boolean;
begin
  return app_resp[j] = napp(j);
end;

-- a job's writes may start once the previous job's record is back without error
function gate_open(j: job_t): boolean;
begin
  return head = j | (GATE_AT_ISSUE & rec_busy & head + 1 = j);
end;

-- the version a read of block b by job j must return
function expected(j: job_t; b: blk_t): ver_t;
var v: ver_t;
begin
  v := 0;
  for i: job_t do
    if i <= j & app[i][b] then v := i + 1; end;
  end;
  return v;
end;

function reads_done(j: job_t): boolean;
begin
  for p: pos_t do
    if p < slen then
      if stream[p].job = j & (p >= cursor | inflight[p]) then return false; end;
    end;
  end;
  return true;
end;

function reads_out(): posx_t;
var n: posx_t;
begin
  n := 0;
  for p: pos_t do
    if inflight[p] then n := n + 1; end;
  end;
  return n;
end;

function quiet(): boolean;
begin
  for p: pos_t do
    if inflight[p] then return false; end;
  end;
  return wbn = 0 & wqn = 0;
end;

function finished(): boolean;
begin
  return quiet() & (head = NJOBS | halted);
end;

procedure poison_from(j: job_t);
begin
  for k: job_t do
    if k >= j & k < fetched then
      poisoned[k] := true;
    end;
  end;
  failed[j] := true;
  if err_job = NJOBS | j < err_job then
    err_job := j;
  end;
  halting := true;
end;

procedure push_read(j: job_t; k: rkind_t; b: blk_t);
begin
  stream[slen].job := j;
  stream[slen].kind := k;
  if k != R_APP then
    stream[slen].blk := b;
  end;
  slen := slen + 1;
end;

procedure push_write(j: job_t; k: wkind_t; b: blk_t);
begin
  assert wbn < QLEN "write buffer model too small";
  wb[wbn].job := j;
  wb[wbn].kind := k;
  if k = W_APP then
    wb[wbn].blk := b;
  end;
  wb[wbn].landed := k != W_APP;
  wbn := wbn + 1;
end;

procedure pop_write();
begin
  for q: qpos_t do
    if q + 1 < wbn then
      wb[q] := wb[q + 1];
    end;
  end;
  wbn := wbn - 1;
  undefine wb[wbn];
end;

procedure issue_write(e: write_r);
begin
  assert wqn < QLEN "write ID queue model too small";
  wq[wqn] := e;
  wqn := wqn + 1;
end;

-- job shapes, all with S = 0: blocks read, appended blocks and fence
procedure set_shape(j: job_t; s: 0..NSHAPE - 1);
begin
  fence[j] := s >= NSHAPE / 2;
  for b: blk_t do
    app[j][b] := false;
  end;
  switch s % (NSHAPE / 2)
  case 0:
    nblk[j] := 1;
  case 1:
    nblk[j] := 2;
  case 2:
    -- L = Lseq inside block 0, appending its last position
    nblk[j] := 1;
    app[j][0] := true;
  case 3:
    -- the slice ends in block 0, the appended position lies past it
    nblk[j] := 1;
    app[j][1] := true;
  case 4:
    nblk[j] := 2;
    app[j][1] := true;
  case 5:
    -- T = 2 across the block boundary
    nblk[j] := 2;
    app[j][0] := true;
    app[j][1] := true;
  end;
end;

procedure build_stream();
var g: 0..NJOBS * NBLK;
var pj: job_t;
var pb: blk_t;
begin
  slen := 0;
  for p: pos_t do
    undefine stream[p];
  end;
  if LAST_V_FIRST then
    -- K one block ahead of V inside each job only
    for j: job_t do
      if napp(j) > 0 then push_read(j, R_APP, 0); end;
      push_read(j, R_K, 0);
      for b: blk_t do
        if b > 0 & b < nblk[j] then
          push_read(j, R_K, b);
          push_read(j, R_V, b - 1);
        end;
      end;
      push_read(j, R_V, nblk[j] - 1);
    end;
  else
    -- K one block ahead of V across job boundaries
    g := 0;
    for j: job_t do
      for b: blk_t do
        if b < nblk[j] then
          if b = 0 & napp(j) > 0 then push_read(j, R_APP, 0); end;
          push_read(j, R_K, b);
          if g > 0 then push_read(pj, R_V, pb); end;
          pj := j;
          pb := b;
          g := g + 1;
        end;
      end;
    end;
    push_read(pj, R_V, pb);
  end;
end;

-- the first job has no earlier job to fence against
ruleset c: 0..NCODE - 1 do
  startstate
  var code: 0..NCODE - 1;
  begin
    if SCENARIO = 1 then
      code := 1 + 2 * (NSHAPE / 2);
    else
      code := c;
    end;
    set_shape(0, code % (NSHAPE / 2));
    code := code / (NSHAPE / 2);
    for j: job_t do
      if j > 0 then
        set_shape(j, code % NSHAPE);
        code := code / NSHAPE;
      end;
    end;
    build_stream();
    cursor := 0;
    for p: pos_t do
      inflight[p] := false;
    end;
    fetched := 0;
    head := 0;
    rec_busy := false;
    halting := false;
    fatal := false;
    err_job := NJOBS;
    halted := false;
    errs_left := ERRS;
    oprod := 0;
    for j: job_t do
      poisoned[j] := false;
      app_resp[j] := 0;
      wresp[j] := 0;
      olanded[j] := false;
      failed[j] := false;
      wrote[j] := false;
    end;
    for q: qpos_t do
      undefine wb[q];
      undefine wq[q];
    end;
    wbn := 0;
    wqn := 0;
    for b: blk_t do
      ver[b] := 0;
    end;
  end;
end;

-- host hands the next descriptor over
rule "hand over"
  fetched < NJOBS & !halting
==>
begin
  fetched := fetched + 1;
end;

-- walker issues the read at the head of its stream
rule "issue read"
  cursor < slen & stream[cursor].job < fetched & !poisoned[stream[cursor].job]
  & reads_out() < RDMAX
  & (!FENCE | !fence[stream[cursor].job] | head = stream[cursor].job)
  & (stream[cursor].kind = R_APP
     -> (!SOURCE_GATE | gate_open(stream[cursor].job)))
  & (stream[cursor].kind != R_APP
     -> ((!APPEND_HOLD | !holds(stream[cursor].job, stream[cursor].blk)
          | appends_done(stream[cursor].job))
         & (!EARLIER_APPEND_HOLD
            | forall i: job_t do i < stream[cursor].job -> appends_done(i) end)))
==>
var r: read_r;
begin
  r := stream[cursor];
  if r.kind != R_APP then
    assert ver[r.blk] = expected(r.job, r.blk) "KV read issued before its value is in memory";
  end;
  if fence[r.job] then
    assert forall i: job_t do i < r.job -> olanded[i] end "fenced read issued before earlier O landed";
  end;
  inflight[cursor] := true;
  cursor := cursor + 1;
end;

-- the walker skips the remaining reads of a poisoned job
rule "skip poisoned read"
  cursor < slen & poisoned[stream[cursor].job]
==>
begin
  cursor := cursor + 1;
end;

-- a read burst returns its last beat, possibly with an error
ruleset p: pos_t; bad: boolean do
  rule "read returns"
    p < slen & inflight[p] & (!bad | errs_left > 0)
  ==>
  var r: read_r;
  begin
    r := stream[p];
    inflight[p] := false;
    if bad then
      errs_left := errs_left - 1;
      if !poisoned[r.job] then
        poison_from(r.job);
      end;
    elsif !poisoned[r.job] then
      if r.kind = R_APP then
        for b: blk_t do
          if app[r.job][b] then push_write(r.job, W_APP, b); end;
        end;
      else
        assert ver[r.blk] = expected(r.job, r.blk) "KV read returned a value of the wrong version";
      end;
    end;
  end;
end;

-- output unit hands O and statistics to the write buffer, in job order
rule "produce O"
  oprod < NJOBS & oprod < fetched & !poisoned[oprod] & reads_done(oprod)
==>
begin
  push_write(oprod, W_O, 0);
  oprod := oprod + 1;
end;

rule "skip poisoned O"
  oprod < NJOBS & poisoned[oprod]
==>
begin
  oprod := oprod + 1;
end;

-- write buffer issues its head burst once the job's gate is open, and drops
-- the data of a poisoned job
rule "issue write"
  wbn > 0 & !poisoned[wb[0].job]
  & (!WRITE_GATE | gate_open(wb[0].job))
==>
var e: write_r;
begin
  e := wb[0];
  assert forall i: job_t do i < e.job -> !failed[i] end "write issued after an earlier job's error";
  wrote[e.job] := true;
  issue_write(e);
  pop_write();
end;

rule "drop poisoned write"
  wbn > 0 & poisoned[wb[0].job]
==>
begin
  pop_write();
end;

-- an append reaches memory at some point before its response
ruleset q: qpos_t do
  rule "append lands"
    q < wqn & !wq[q].landed
  ==>
  begin
    wq[q].landed := true;
    assert ver[wq[q].blk] <= wq[q].job + 1 "append lands over a later job's append";
    ver[wq[q].blk] := wq[q].job + 1;
  end;
end;

-- one write ID, so responses return in issue order. An append that gets an
-- error response may have left memory unchanged.
ruleset bad: boolean do
  rule "write response"
    wqn > 0 & (wq[0].landed | bad) & (!bad | errs_left > 0)
  ==>
  var e: write_r;
  begin
    e := wq[0];
    for q: qpos_t do
      if q + 1 < wqn then
        wq[q] := wq[q + 1];
      end;
    end;
    wqn := wqn - 1;
    undefine wq[wqn];
    if bad then
      errs_left := errs_left - 1;
    end;

    switch e.kind
    case W_APP:
      app_resp[e.job] := app_resp[e.job] + 1;
      wresp[e.job] := wresp[e.job] + 1;
      if bad & !poisoned[e.job] then poison_from(e.job); end;
    case W_O:
      -- only fenced reads look at O, for which its response is the latest
      -- point that it can land
      olanded[e.job] := true;
      wresp[e.job] := wresp[e.job] + 1;
      if bad & !poisoned[e.job] then poison_from(e.job); end;
    case W_REC:
      rec_busy := false;
      assert e.job = head "completion records out of ring order";
      if bad then
        -- record write error: fatal, no error record
        failed[e.job] := true;
        fatal := true;
        halting := true;
        for k: job_t do
          if k > e.job & k < fetched then poisoned[k] := true; end;
        end;
      else
        head := head + 1;
      end;
    case W_ERR:
      -- the halt is final here, resume is not modelled
    end;
  end;
end;

-- a completed job gets its record, in ring order, after its last write response
rule "issue record"
  head < fetched & !poisoned[head] & !rec_busy & !fatal & oprod > head
  & wresp[head] = napp(head) + 1
==>
var e: write_r;
begin
  assert reads_done(head) "record before the job's reads finished";
  e.job := head;
  e.kind := W_REC;
  e.landed := true;
  issue_write(e);
  rec_busy := true;
end;

-- after an error: earlier jobs complete, everything in flight finishes, then
-- the halt is set and the error record of the failed job is written
rule "halt and report"
  halting & !fatal & !halted & head = err_job & !rec_busy & quiet()
==>
var e: write_r;
begin
  halted := true;
  e.job := err_job;
  e.kind := W_ERR;
  e.landed := true;
  issue_write(e);
end;

rule "fatal halt"
  halting & fatal & !halted & !rec_busy & quiet()
==>
begin
  halted := true;
end;

rule "ring finished"
  finished()
==>
begin
end;

liveness "the ring can always finish"
  finished();

invariant "no write before the gate opens"
  !WRITE_GATE | GATE_AT_ISSUE | forall j: job_t do wrote[j] -> head >= j end;

invariant "nothing written by a job after an earlier job's error"
  forall j: job_t do
    wrote[j] -> forall i: job_t do i < j -> !failed[i] end
  end;

invariant "appended positions of later jobs unchanged after an error"
  forall b: blk_t do
    forall i: job_t do (failed[i] & ver[b] != 0) -> ver[b] <= i + 1 end
  end;

invariant "records only after every write of their job"
  forall j: job_t do j < head -> wresp[j] = napp(j) + 1 end;

cover "a read sees the old value that the next job appends over"
  exists p: pos_t do
    p < slen & inflight[p] & stream[p].kind != R_APP & stream[p].job + 1 < NJOBS
    & app[stream[p].job + 1][stream[p].blk] & stream[p].job + 1 < fetched
    & !app[stream[p].job][stream[p].blk]
  end;
cover "an append source read waits for the write gate"
  cursor < slen & stream[cursor].kind = R_APP & stream[cursor].job > head
  & stream[cursor].job < fetched;
cover "a block read waits for its own job's append"
  cursor < slen & stream[cursor].kind != R_APP & stream[cursor].job < fetched
  & holds(stream[cursor].job, stream[cursor].blk) & !appends_done(stream[cursor].job);
cover "a KV read waits for an earlier job's append"
  cursor < slen & stream[cursor].kind != R_APP & stream[cursor].job > 0
  & !appends_done(stream[cursor].job - 1) & stream[cursor].job < fetched;
cover "a fenced job waits"
  cursor < slen & fence[stream[cursor].job] & stream[cursor].job > head
  & stream[cursor].job < fetched;
cover "an error halts the ring" halted & !fatal;
cover "a record error is fatal" halted & fatal;
cover "a poisoned job's read returns after the poison"
  exists p: pos_t do p < slen & inflight[p] & poisoned[stream[p].job] end;
cover "a later job is poisoned while an earlier job still writes"
  head < NJOBS & wresp[head] < napp(head) + 1 & head < fetched & !poisoned[head]
  & exists j: job_t do poisoned[j] & j > head end;
