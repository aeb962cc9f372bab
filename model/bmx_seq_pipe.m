-- Sequencer ownership pipeline, one clock cycle per firing of the clock rule.
-- The job tags, half, slot and drain tables, the load and compute walkers and
-- the error and abort sequence follow the sequencer's own registers. The units
-- around it (address generator, AXI, scratchpad, row accumulators, epilogue,
-- host) are reduced to their handshakes and completions, chosen freely every
-- cycle by the parameters of two rules.
--
-- What the model leaves out:
-- Two tags instead of four and two jobs. Each job is one block of one tile
-- with two K panels of A and B, and the second job has C input and no fence,
-- so its drain and store wait at the C gate for the first job's record. Jobs
-- of several tiles, rows or blocks and the fence are not exercised (the
-- functions below still describe them). No MXFP4 scale kinds and no edge
-- tiles. Each load kind is one read burst.
-- Progress is checked as a liveness property: from every state the ring can
-- still reach the point where every job has its record and the engine is
-- quiet, where it restarts.
-- At most one load-side completion (rdone, ld_issued or the two together for
-- one kind), one half_free and one drain-side completion (dr_done, st_done or
-- a write response) happen in a cycle. One error flag marks every error
-- response of that cycle, and one error is injected per run. A write error
-- poisons its job in the cycle that the job's pending writes fall, whereas the
-- AXI master pulses the error as the count falls and the poison follows a
-- cycle later. Error codes and responses, descriptors, addresses and the
-- MXFP4 path are not modelled.
-- The shape pipeline is a three-stage valid chain. The host hands jobs over
-- in ring order, halts after an error done until its record comes back, and
-- restarts at the ring head after an abort once the sequencer is idle.
-- A store completes only after the drain of its row has been sent, and the
-- scratchpad reads of every accepted command are over once the flush starts.

const
  NTAGS: 2;
  NJOBS: 2;
  NPAN: 2;
  NSLOT: 2;
  NHALF: 2;
  QUIET: 4;
  ERRS: 1;
  DEPTH: 4;

type
  tag_t: 0..NTAGS - 1;
  tagn_t: 0..NTAGS;
  seq_t: 0..NJOBS - 1;
  seqx_t: 0..NJOBS;
  pan_t: 0..NPAN - 1;
  half_t: 0..NHALF - 1;
  slot_t: 0..NSLOT - 1;
  kind_t: 0..1;
  blk_t: 0..1;
  row_t: 0..1;
  cnt_t: 0..3;
  qptr_t: 0..DEPTH - 1;
  qcnt_t: 0..DEPTH;
  mode_t: enum { RUN, DRAIN, FLUSH, REPORT };
  hstate_t: enum { H_FREE, H_LOADING, H_LOADED, H_COMPUTING };
  sstate_t: enum { S_FREE, S_ACC, S_DONE, S_DRAINING };

  tag_r: record
    valid: boolean;
    ready: boolean;
    walked: boolean;
    poison: boolean;
    stores: cnt_t;
    stores_end: boolean;
    finished: boolean;
    seq: seq_t;
    -- checks
    comp: array [blk_t] of array [pan_t] of array [slot_t] of boolean;
    drained: array [row_t] of boolean;
  end;

  half_r: record
    state: hstate_t;
    job: tag_t;
    blk: blk_t;
    k: pan_t;
    issued: array [kind_t] of boolean;
    rdone: array [kind_t] of 0..1;
  end;

  walk_r: record
    valid: boolean;
    job: tag_t;
    blk: blk_t;
    k: pan_t;
  end;

  ld_r: record
    valid: boolean;
    kind: kind_t;
    half: half_t;
    job: tag_t;
  end;

  cmp_r: record
    valid: boolean;
    job: tag_t;
    half: half_t;
    slot: slot_t;
    release: boolean;
    row_end: boolean;
    row_slot0: slot_t;
    row_bn: 1..2;
    job_end: boolean;
    row: row_t;
  end;

  row_r: record
    job: tag_t;
    slot0: slot_t;
    bn: 1..2;
    job_end: boolean;
    row: row_t;
  end;

  mask_r: record
    slot0: slot_t;
    bn: 1..2;
  end;

  sys_r: record
    -- jobs
    tag: array [tag_t] of tag_r;
    shape: array [0..2] of walk_r;
    head: tag_t;
    tail: tag_t;
    count: tagn_t;
    records: cnt_t;
    fail_valid: boolean;
    fail_job: tag_t;
    fail_seq: seq_t;
    abort_reg: boolean;
    mode: mode_t;
    quiet: 0..QUIET;
    done_valid: boolean;
    done_err: boolean;
    done_seq: seq_t;
    -- halves and loader
    half: array [half_t] of half_r;
    fill: half_t;
    pos: walk_r;
    stage: walk_r;
    ld: ld_r;
    -- compute walker and slots
    ptr: half_t;
    started: boolean;
    ti: 0..1;
    tj: 0..1;
    slot: slot_t;
    row_slot0: slot_t;
    cmp: cmp_r;
    slots: array [slot_t] of sstate_t;
    -- drain
    pend: array [qptr_t] of row_r;
    pend_n: qcnt_t;
    committed: boolean;
    dr_sent: boolean;
    st_sent: boolean;
    busy: array [qptr_t] of mask_r;
    busy_n: qcnt_t;
    -- units around the sequencer
    iss_pend: array [half_t] of array [kind_t] of boolean;
    rd_pend: array [half_t] of array [kind_t] of boolean;
    rel_pend: array [half_t] of boolean;
    reading: array [half_t] of cnt_t;
    st_fly: array [tag_t] of cnt_t;
    wr_out: array [tag_t] of cnt_t;
    slot_live: array [slot_t] of boolean;
    slot_job: array [slot_t] of tag_t;
    slot_pan: array [slot_t] of 0..NPAN;
    slot_drn: array [slot_t] of boolean;
    -- host
    fed: seqx_t;
    ndone: seqx_t;
    host_halt: boolean;
    rq: array [0..1] of boolean;
    rq_n: 0..2;
    recs_back: seqx_t;
    errs: 0..ERRS;
    -- drain-side and host inputs of the next clock
    latched: boolean;
    in_de: 0..9;
    in_hp: 0..5;
  end;

var
  s: sys_r;

-- job shapes by ring position: one block of one tile each
function job_bm(q: seq_t): 1..2;
begin
  return 1;
end;

function job_bn(q: seq_t): 1..2;
begin
  if q = 2 then return 2; else return 1; end;
end;

function job_blocks(q: seq_t): 1..2;
begin
  return 1;
end;

function age(t: tag_t; h: tag_t): tag_t;
begin
  return (t + NTAGS - h) % NTAGS;
end;

function half_loaded(h: half_t): boolean;
begin
  if s.half[h].state != H_LOADING then return false; end;
  for k: kind_t do
    if !s.half[h].issued[k] | s.half[h].rdone[k] != 1 then return false; end;
  end;
  return true;
end;

procedure clear_tag(var n: sys_r; t: tag_t);
begin
  n.tag[t].valid := false;
  n.tag[t].ready := false;
  n.tag[t].walked := false;
  n.tag[t].poison := false;
  n.tag[t].stores := 0;
  n.tag[t].stores_end := false;
  n.tag[t].finished := false;
  undefine n.tag[t].seq;
  for b: blk_t do
    for p: pan_t do
      for sl: slot_t do
        n.tag[t].comp[b][p][sl] := false;
      end;
    end;
  end;
  for r: row_t do
    n.tag[t].drained[r] := false;
  end;
end;

procedure clear_walk(var w: walk_r);
begin
  w.valid := false;
  undefine w.job;
  undefine w.blk;
  undefine w.k;
end;

procedure clear_half(var n: sys_r; h: half_t);
begin
  n.half[h].state := H_FREE;
  undefine n.half[h].job;
  undefine n.half[h].blk;
  undefine n.half[h].k;
  for k: kind_t do
    n.half[h].issued[k] := false;
    n.half[h].rdone[k] := 0;
  end;
end;

procedure clear_cmp(var n: sys_r);
begin
  n.cmp.valid := false;
  undefine n.cmp.job;
  undefine n.cmp.half;
  undefine n.cmp.slot;
  undefine n.cmp.release;
  undefine n.cmp.row_end;
  undefine n.cmp.row_slot0;
  undefine n.cmp.row_bn;
  undefine n.cmp.job_end;
  undefine n.cmp.row;
end;

procedure restart();
begin
  for t: tag_t do
    clear_tag(s, t);
    s.st_fly[t] := 0;
    s.wr_out[t] := 0;
  end;
  for i: 0..2 do
    clear_walk(s.shape[i]);
  end;
  s.head := 0;
  s.tail := 0;
  s.count := 0;
  s.records := 0;
  s.fail_valid := false;
  undefine s.fail_job;
  undefine s.fail_seq;
  s.abort_reg := false;
  s.mode := RUN;
  s.quiet := 0;
  s.done_valid := false;
  undefine s.done_err;
  undefine s.done_seq;
  for h: half_t do
    clear_half(s, h);
    s.rel_pend[h] := false;
    s.reading[h] := 0;
    for k: kind_t do
      s.iss_pend[h][k] := false;
      s.rd_pend[h][k] := false;
    end;
  end;
  s.fill := 0;
  clear_walk(s.pos);
  s.pos.job := 0;
  clear_walk(s.stage);
  s.ld.valid := false;
  undefine s.ld.kind;
  undefine s.ld.half;
  undefine s.ld.job;
  s.ptr := 0;
  s.started := false;
  s.ti := 0;
  s.tj := 0;
  s.slot := 0;
  s.row_slot0 := 0;
  clear_cmp(s);
  for sl: slot_t do
    s.slots[sl] := S_FREE;
    s.slot_live[sl] := false;
    undefine s.slot_job[sl];
    s.slot_pan[sl] := 0;
    s.slot_drn[sl] := false;
  end;
  s.pend_n := 0;
  s.busy_n := 0;
  s.committed := false;
  s.dr_sent := false;
  s.st_sent := false;
  s.fed := 0;
  s.ndone := 0;
  s.host_halt := false;
  s.rq_n := 0;
  s.recs_back := 0;
  s.errs := ERRS;
  s.latched := false;
  undefine s.in_de;
  undefine s.in_hp;
end;

startstate
begin
  restart();
end;

-- rdy: ld, cmp, dr and st ready bits. le: load-side completion for half
-- (le-1)%4/2 and kind (le-1)%2 (1-4 rdone, 5-8 rdone with an error, 9-12
-- ld_issued, 13-16 both). de: 1 dr_done, 2-3 st_done for a tag, 4-5 a write
-- response for a tag, 6-7 the same with an error, 8-9 half_free for a half.
-- hp: 1 done_ready, 2 record OKAY, 3 record error, 4 done_ready and record
-- OKAY, 5 the next job offered.
-- The inputs of one cycle are chosen by two rules, because one rule over all
-- four parameters would test 16,320 guards in every state. The first latches
-- de and hp, and the clock rule picks rdy and le and consumes the latch. A
-- choice that means nothing in the state is not enabled.
ruleset de: 0..9; hp: 0..5 do
rule "drain and host inputs"
  !s.latched
  & (de != 1 | s.busy_n > 0)
  & (de < 2 | de > 3 | s.st_fly[de - 2] > 0)
  & (de < 4 | de > 7 | s.wr_out[de % 2] > 0)
  & (de < 6 | de > 7 | s.errs > 0)
  & (de < 8 | s.rel_pend[de - 8])
  & ((hp != 1 & hp != 4) | s.done_valid)
  & (hp < 2 | hp > 4 | s.rq_n > 0)
  & (hp != 3 | s.errs > 0)
  & (hp != 5 | (s.fed < NJOBS & !s.host_halt))
==>
begin
  s.latched := true;
  s.in_de := de;
  s.in_hp := hp;
end;
end;

ruleset rdy: 0..15; le: 0..16 do
rule "clock"
  s.latched
  & (rdy % 2 = 0 | s.ld.valid)
  & (rdy / 2 % 2 = 0 | s.cmp.valid)
  & (rdy < 4 | s.pend_n > 0)
  & (le = 0 | (le > 8 & le <= 12) | s.rd_pend[(le - 1) % 4 / 2][(le - 1) % 2])
  & (le <= 8 | s.iss_pend[(le - 1) % 4 / 2][(le - 1) % 2])
  & (le <= 4 | le > 8 | s.errs > 0)
==>
var
  de: 0..9;
  hp: 0..5;
  n: sys_r;
  ld_ready, cmp_ready, dr_ready, st_ready, done_ready: boolean;
  rd_valid, iss_valid: boolean;
  ev_half: half_t;
  ev_kind: kind_t;
  rec_ok, abort, er, jv: boolean;
  hf: 0..2;
  running, flushing: boolean;
  accept: boolean;
  done_fire, done_good: boolean;
  rdone_error, wdone_error, pick_write, error_older: boolean;
  error_job: tag_t;
  wd_tag: tag_t;
  walk_ready, cur_valid: boolean;
  cur: walk_r;
  last_kind, cmd_fire, cmd_free, start, stage_load: boolean;
  ld_loaded: array [half_t] of boolean;
  vh: half_t;
  vjob: tag_t;
  vq: seq_t;
  bm, bn: 1..2;
  half_ready, slot_ready, build: boolean;
  last_col, last_row, release, first, last: boolean;
  row_valid: boolean;
  head_open, head_go, head_drop, dr_fire, st_fire, head_done, pop: boolean;
  hd: row_r;
  all_poisoned, outputs_quiet, units_idle, shape_busy: boolean;
  abort_next, fail_next: boolean;
  fail_job_next: tag_t;
  q: seq_t;
begin
  n := s;

  -- inputs
  de := s.in_de;
  hp := s.in_hp;
  ld_ready := (rdy / 1) % 2 = 1;
  cmp_ready := (rdy / 2) % 2 = 1;
  dr_ready := (rdy / 4) % 2 = 1;
  st_ready := (rdy / 8) % 2 = 1;
  done_ready := hp = 1 | hp = 4;
  rec_ok := (hp = 2 | hp = 4) & s.rq[0];
  abort := hp = 3;
  rd_valid := le != 0 & (le <= 8 | le > 12);
  iss_valid := le > 8;
  er := (le > 4 & le <= 8) | (de >= 6 & de <= 7) | hp = 3;
  jv := hp = 5;
  hf := 0;
  if de >= 8 then hf := de - 7; end;
  ev_half := 0;
  ev_kind := 0;
  if le != 0 then
    ev_half := ((le - 1) % 4) / 2;
    ev_kind := (le - 1) % 2;
  end;
  wd_tag := 0;
  if de >= 4 & de <= 7 then wd_tag := de % 2; end;

  running := s.mode = RUN;
  flushing := s.mode = FLUSH;

  -- intake
  accept := jv & running & s.count < NTAGS;
  done_fire := s.done_valid & done_ready;
  done_good := done_fire & s.mode != REPORT;

  -- errors
  rdone_error := le > 4 & le <= 8 & s.tag[s.half[ev_half].job].valid;
  wdone_error := de >= 6 & de <= 7 & s.tag[wd_tag].valid;
  pick_write := wdone_error & (!rdone_error | age(wd_tag, s.head) < age(s.half[ev_half].job, s.head));
  error_job := 0;
  if pick_write then
    error_job := wd_tag;
  elsif rdone_error then
    error_job := s.half[ev_half].job;
  end;
  error_older := (rdone_error | wdone_error) & (running | s.mode = DRAIN)
                 & (!s.fail_valid | age(error_job, s.head) < age(s.fail_job, s.head));

  -- loader
  walk_ready := !s.pos.valid & s.tag[s.pos.job].valid & s.tag[s.pos.job].ready & !s.tag[s.pos.job].walked;
  cur_valid := s.pos.valid | walk_ready;
  if s.pos.valid then
    cur := s.pos;
  else
    cur.valid := walk_ready;
    cur.job := s.pos.job;
    cur.blk := 0;
    cur.k := 0;
  end;
  last_kind := s.ld.valid & s.ld.kind = 1;
  cmd_fire := s.ld.valid & ld_ready;
  cmd_free := !s.ld.valid | (ld_ready & last_kind);
  start := s.stage.valid & s.half[s.fill].state = H_FREE & !s.tag[s.stage.job].poison
           & cmd_free & !flushing;
  stage_load := cur_valid & (!s.stage.valid | start);
  for h: half_t do
    ld_loaded[h] := half_loaded(h);
  end;

  -- compute walker
  vh := s.ptr;
  half_ready := false;
  build := false;
  if s.half[vh].state != H_FREE & s.tag[s.half[vh].job].valid then
    vjob := s.half[vh].job;
    vq := s.tag[vjob].seq;
    bm := job_bm(vq);
    bn := job_bn(vq);
    first := s.half[vh].k = 0;
    last := s.half[vh].k = NPAN - 1;
    last_col := s.tj + 1 = bn;
    last_row := s.ti + 1 = bm;
    release := last_col & last_row;
    if s.started then
      half_ready := s.half[vh].state = H_COMPUTING;
    else
      half_ready := s.half[vh].state = H_LOADED | ld_loaded[vh];
    end;
    slot_ready := !first | s.slots[s.slot] = S_FREE;
    build := half_ready & slot_ready & !s.tag[vjob].poison & (!s.cmp.valid | cmp_ready) & !flushing;
  end;
  row_valid := s.cmp.valid & cmp_ready & s.cmp.row_end;

  -- drain head
  head_go := false;
  head_drop := false;
  if s.pend_n > 0 then
    hd := s.pend[0];
    head_open := s.records = 0 & s.head = hd.job & !s.tag[hd.job].poison;
    head_go := s.committed | head_open;
    head_drop := !s.committed & s.tag[hd.job].poison;
  end;
  dr_fire := head_go & !s.dr_sent & dr_ready;
  st_fire := head_go & !s.st_sent & st_ready;
  head_done := head_go & (s.dr_sent | dr_fire) & (s.st_sent | st_fire);
  pop := head_done | head_drop;

  -- quiet
  shape_busy := s.shape[0].valid | s.shape[1].valid | s.shape[2].valid;
  outputs_quiet := !s.ld.valid & !s.cmp.valid & !(head_go & !s.dr_sent) & !(head_go & !s.st_sent)
                   & !s.done_valid;
  units_idle := true;
  for h: half_t do
    if s.rel_pend[h] then units_idle := false; end;
    for k: kind_t do
      if s.iss_pend[h][k] | s.rd_pend[h][k] then units_idle := false; end;
    end;
  end;
  if s.busy_n > 0 then units_idle := false; end;
  for t: tag_t do
    if s.st_fly[t] > 0 | s.wr_out[t] > 0 then units_idle := false; end;
  end;
  all_poisoned := true;
  for t: tag_t do
    if s.tag[t].valid & !s.tag[t].poison then all_poisoned := false; end;
  end;

  -- next state

  -- tags
  if walk_ready then
    n.tag[s.pos.job].walked := true;
  end;
  if accept then
    clear_tag(n, s.tail);
    n.tag[s.tail].valid := true;
    n.tag[s.tail].seq := s.fed;
    n.tail := (s.tail + 1) % NTAGS;
  end;
  n.shape[0].valid := accept;
  if accept then n.shape[0].job := s.tail; else undefine n.shape[0].job; end;
  n.shape[1] := s.shape[0];
  n.shape[2] := s.shape[1];
  if s.shape[2].valid then
    n.tag[s.shape[2].job].ready := true;
  end;
  if done_good then
    assert !s.done_err "good done carries an error";
    n.tag[s.head].valid := false;
    n.tag[s.head].ready := false;
    n.head := (s.head + 1) % NTAGS;
  end;
  n.count := s.count + (accept ? 1 : 0) - (done_good ? 1 : 0);

  -- stores
  for t: tag_t do
    n.tag[t].stores := s.tag[t].stores + ((st_fire & hd.job = t) ? 1 : 0) - ((de >= 2 & de <= 3 & de - 2 = t) ? 1 : 0);
    if st_fire & hd.job = t & hd.job_end then
      n.tag[t].stores_end := true;
    end;
    n.tag[t].finished := s.tag[t].valid & n.tag[t].stores_end & n.tag[t].stores = 0;
    if (done_good & s.head = t) then
      n.tag[t].stores := 0;
      n.tag[t].stores_end := false;
      n.tag[t].finished := false;
    end;
  end;

  -- records owed by the host
  if done_good & !(rec_ok & s.records != 0) then
    n.records := s.records + 1;
  elsif !done_good & rec_ok & s.records != 0 then
    n.records := s.records - 1;
  end;
  if flushing & s.abort_reg then
    n.records := 0;
  end;

  -- failed job and poison
  fail_next := s.fail_valid;
  fail_job_next := 0;
  if s.fail_valid then fail_job_next := s.fail_job; end;
  abort_next := s.abort_reg | abort;
  if error_older then
    fail_next := true;
    fail_job_next := error_job;
    n.fail_seq := s.tag[error_job].seq;
  end;
  if (flushing & s.abort_reg) | (done_fire & s.mode = REPORT) then
    fail_next := false;
  end;
  if flushing then
    abort_next := abort;
  end;
  n.fail_valid := fail_next;
  if fail_next then n.fail_job := fail_job_next; end;
  n.abort_reg := abort_next;
  for t: tag_t do
    n.tag[t].poison := s.tag[t].valid & !flushing
                       & (abort_next | (fail_next & age(t, s.head) >= age(fail_job_next, s.head)));
  end;

  -- mode
  n.quiet := 0;
  switch s.mode
  case RUN:
    if s.fail_valid | s.abort_reg then n.mode := DRAIN; end;
  case DRAIN:
    if all_poisoned & !shape_busy & outputs_quiet & units_idle then
      n.quiet := (s.quiet = QUIET) ? s.quiet : s.quiet + 1;
    end;
    if s.quiet = QUIET then n.mode := FLUSH; end;
  case FLUSH:
    n.mode := (s.abort_reg | abort) ? RUN : REPORT;
  case REPORT:
    if done_fire then n.mode := RUN; end;
  end;
  if abort & s.mode != FLUSH then
    n.mode := DRAIN;
    n.quiet := 0;
  end;

  -- done
  if done_fire then
    n.done_valid := false;
  elsif !s.done_valid & s.tag[s.head].valid & s.tag[s.head].finished & !s.tag[s.head].poison
        & s.wr_out[s.head] = 0 & (running | s.mode = DRAIN) then
    n.done_valid := true;
    n.done_err := false;
    n.done_seq := s.tag[s.head].seq;
  end;
  if flushing & !s.abort_reg then
    n.done_valid := true;
    n.done_err := true;
    n.done_seq := s.fail_seq;
  end;
  if abort | s.abort_reg then
    n.done_valid := false;
  end;

  -- walker position
  n.pos.valid := cur_valid;
  if stage_load then
    q := s.tag[cur.job].seq;
    if cur.k != NPAN - 1 then
      n.pos.k := cur.k + 1;
      n.pos.blk := cur.blk;
    elsif cur.blk + 1 < job_blocks(q) then
      n.pos.k := 0;
      n.pos.blk := cur.blk + 1;
    else
      n.pos.valid := false;
      n.pos.job := (s.pos.job + 1) % NTAGS;
    end;
  elsif walk_ready then
    n.pos.blk := 0;
    n.pos.k := 0;
  end;

  -- staged panel
  if stage_load then
    n.stage := cur;
    n.stage.valid := true;
  elsif start then
    clear_walk(n.stage);
  end;

  -- half table and load accounting
  if start then
    assert s.reading[s.fill] = 0 & !s.rel_pend[s.fill] "half loaded while a compute command still reads it";
    assert !s.rd_pend[s.fill][0] & !s.rd_pend[s.fill][1] "half restarted with reads in flight";
    n.fill := 1 - s.fill;
    n.half[s.fill].state := H_LOADING;
    n.half[s.fill].job := s.stage.job;
    n.half[s.fill].blk := s.stage.blk;
    n.half[s.fill].k := s.stage.k;
    for k: kind_t do
      n.half[s.fill].issued[k] := false;
      n.half[s.fill].rdone[k] := 0;
    end;
  end;
  if iss_valid then
    n.half[ev_half].issued[ev_kind] := true;
  end;
  if rd_valid then
    assert s.reading[ev_half] = 0 "read data lands in a half under compute";
    assert s.half[ev_half].rdone[ev_kind] = 0 "second completion for one burst";
    n.half[ev_half].rdone[ev_kind] := 1;
  end;
  for h: half_t do
    switch s.half[h].state
    case H_LOADING:
      if ld_loaded[h] then
        n.half[h].state := (build & !s.started & vh = h) ? H_COMPUTING : H_LOADED;
      end;
    case H_LOADED:
      if build & !s.started & vh = h then n.half[h].state := H_COMPUTING; end;
    case H_COMPUTING:
      if hf != 0 & hf - 1 = h then clear_half(n, h); end;
    end;
  end;

  -- load command register
  if start then
    n.ld.valid := true;
    n.ld.kind := 0;
    n.ld.half := s.fill;
    n.ld.job := s.stage.job;
  elsif cmd_fire then
    if last_kind | s.tag[s.ld.job].poison then
      n.ld.valid := false;
      undefine n.ld.kind;
      undefine n.ld.half;
      undefine n.ld.job;
    else
      n.ld.kind := 1;
    end;
  end;

  -- compute walker, slots and command register
  if build then
    if first then
      assert !s.slot_live[s.slot] "first group issued on a slot that is not free";
    else
      assert s.slot_live[s.slot] & s.slot_job[s.slot] = vjob "slot changed owner during accumulation";
    end;
    assert !s.slot_drn[s.slot] "draining slot built";
    assert !s.rd_pend[vh][0] & !s.rd_pend[vh][1] & !s.iss_pend[vh][0] & !s.iss_pend[vh][1]
           & s.half[vh].rdone[0] = 1 & s.half[vh].rdone[1] = 1 "half read before it is loaded";
    assert !s.tag[vjob].comp[s.half[vh].blk][s.half[vh].k][s.slot] "panel computed twice for a tile";
    n.tag[vjob].comp[s.half[vh].blk][s.half[vh].k][s.slot] := true;
    n.reading[vh] := s.reading[vh] + 1;
    n.slot_live[s.slot] := true;
    n.slot_job[s.slot] := vjob;
    n.slot_pan[s.slot] := (first ? 0 : s.slot_pan[s.slot]) + 1;

    n.slots[s.slot] := last ? S_DONE : S_ACC;
    if release then
      n.ptr := 1 - s.ptr;
      n.started := false;
      n.ti := 0;
      n.tj := 0;
      n.slot := 0;
      n.row_slot0 := 0;
    else
      n.started := true;
      n.slot := s.slot + 1;
      if last_col then
        n.ti := s.ti + 1;
        n.tj := 0;
        n.row_slot0 := s.slot + 1;
      else
        n.tj := s.tj + 1;
      end;
    end;
    n.cmp.valid := true;
    n.cmp.job := vjob;
    n.cmp.half := vh;
    n.cmp.slot := s.slot;
    n.cmp.release := release;
    n.cmp.row_end := last & last_col;
    n.cmp.row_slot0 := s.row_slot0;
    n.cmp.row_bn := bn;
    n.cmp.job_end := s.half[vh].blk + 1 = job_blocks(vq) & last_row;
    n.cmp.row := s.half[vh].blk * bm + s.ti;
  elsif cmp_ready then
    clear_cmp(n);
  end;
  if n.cmp.valid & !n.cmp.row_end then
    undefine n.cmp.row_slot0;
    undefine n.cmp.row_bn;
    undefine n.cmp.job_end;
    undefine n.cmp.row;
  end;

  -- slot release from the drain, applied after the build
  if dr_fire then
    for sl: slot_t do
      if sl >= hd.slot0 & sl < hd.slot0 + hd.bn then
        n.slots[sl] := S_DRAINING;
      end;
    end;
  end;
  if de = 1 then
    for sl: slot_t do
      if sl >= s.busy[0].slot0 & sl < s.busy[0].slot0 + s.busy[0].bn then
        n.slots[sl] := S_FREE;
        assert s.slot_drn[sl] "slot freed without a drain";
        n.slot_live[sl] := false;
        undefine n.slot_job[sl];
        n.slot_pan[sl] := 0;
        n.slot_drn[sl] := false;
      end;
    end;
  end;

  -- pending rows
  if pop then
    for i: 0..DEPTH - 2 do
      n.pend[i] := s.pend[i + 1];
    end;
    undefine n.pend[DEPTH - 1];
    n.pend_n := s.pend_n - 1;
    n.committed := false;
    n.dr_sent := false;
    n.st_sent := false;
  else
    n.committed := s.committed | head_go;
    n.dr_sent := s.dr_sent | dr_fire;
    n.st_sent := s.st_sent | st_fire;
  end;
  if row_valid then
    assert n.pend_n < DEPTH "pending queue overflow";
    n.pend[n.pend_n].job := s.cmp.job;
    n.pend[n.pend_n].slot0 := s.cmp.row_slot0;
    n.pend[n.pend_n].bn := s.cmp.row_bn;
    n.pend[n.pend_n].job_end := s.cmp.job_end;
    n.pend[n.pend_n].row := s.cmp.row;
    n.pend_n := n.pend_n + 1;
  end;

  -- drain and store checks
  if dr_fire then
    assert !s.tag[hd.job].drained[hd.row] "block row drained twice";
    n.tag[hd.job].drained[hd.row] := true;
    for sl: slot_t do
      if sl >= hd.slot0 & sl < hd.slot0 + hd.bn then
        assert s.slot_live[sl] & s.slot_job[sl] = hd.job & s.slot_pan[sl] = NPAN & !s.slot_drn[sl]
               "slot drained before every panel is accumulated";
        n.slot_drn[sl] := true;
      end;
    end;
    assert s.busy_n < DEPTH "busy queue overflow";
    n.busy[s.busy_n].slot0 := hd.slot0;
    n.busy[s.busy_n].bn := hd.bn;
    n.busy_n := s.busy_n + 1;
  end;
  if st_fire then
    assert s.recs_back >= s.tag[hd.job].seq "stores start before the previous record came back";
    n.wr_out[hd.job] := s.wr_out[hd.job] + 1;
  end;
  -- a store completes only after the drain of its row has been sent
  if head_done then
    n.st_fly[hd.job] := s.st_fly[hd.job] + 1;
  end;


  -- loads: address generator and reads
  if cmd_fire then
    n.iss_pend[s.ld.half][s.ld.kind] := true;
    n.rd_pend[s.ld.half][s.ld.kind] := true;
  end;
  if iss_valid then n.iss_pend[ev_half][ev_kind] := false; end;
  if rd_valid then n.rd_pend[ev_half][ev_kind] := false; end;

  -- scratchpad reads end with half_free
  if s.cmp.valid & cmp_ready & s.cmp.release then
    n.rel_pend[s.cmp.half] := true;
  end;
  if hf != 0 then
    n.rel_pend[hf - 1] := false;
    n.reading[hf - 1] := 0;
  end;

  -- drains
  if de = 1 then
    for i: 0..DEPTH - 2 do
      n.busy[i] := n.busy[i + 1];
    end;
    undefine n.busy[n.busy_n - 1];
    n.busy_n := n.busy_n - 1;
  end;

  -- stores and write responses
  if de = 2 | de = 3 then
    n.st_fly[de - 2] := n.st_fly[de - 2] - 1;
  end;
  if de >= 4 & de <= 7 then
    n.wr_out[wd_tag] := n.wr_out[wd_tag] - 1;
  end;
  if er then
    n.errs := s.errs - 1;
  end;

  -- host

  if accept | (jv & !running) then
    n.fed := s.fed + 1;
  end;
  if done_fire then
    assert s.done_seq = s.ndone "done out of ring order";
    if !s.done_err then
      for b: blk_t do
        for pn: pan_t do
          for sl: slot_t do
            if b < job_blocks(s.done_seq) & sl < job_bm(s.done_seq) * job_bn(s.done_seq) then
              assert s.tag[s.head].comp[b][pn][sl] "done before every panel of every tile";
            end;
          end;
        end;
      end;
      for r: row_t do
        if r < job_blocks(s.done_seq) * job_bm(s.done_seq) then
          assert s.tag[s.head].drained[r] "done before every block row is drained";
        end;
      end;
    end;
    n.ndone := s.ndone + 1;
    n.rq[s.rq_n] := !s.done_err;
    n.rq_n := s.rq_n + 1;
    if s.done_err then
      n.host_halt := true;
    end;
  end;
  if hp >= 2 & hp <= 4 then
    -- the oldest record write returns
    if hp = 3 then
      n.host_halt := true;
    else
      n.recs_back := s.recs_back + 1;
      if !s.rq[0] & n.host_halt then
        n.fed := n.ndone;
      end;
      if !s.rq[0] then n.host_halt := false; end;
    end;
    if n.rq_n = 2 then
      n.rq[0] := n.rq[1];
    else
      undefine n.rq[0];
    end;
    undefine n.rq[1];
    n.rq_n := n.rq_n - 1;
  end;
  -- after an abort the host restarts at the ring head once the engine is idle
  if s.host_halt & s.rq_n = 0 & running & s.count = 0 & !shape_busy & !s.abort_reg & units_idle
     & !s.ld.valid & !s.cmp.valid & s.pend_n = 0 & !s.done_valid & !s.fail_valid then
    n.host_halt := false;
    n.fed := s.ndone;
    if s.recs_back < s.ndone then n.recs_back := s.ndone; end;
  end;

  -- flush

  if flushing then
    for t: tag_t do
      clear_tag(n, t);
    end;
    n.head := 0;
    n.tail := 0;
    n.count := 0;
    n.pos.job := 0;
    clear_walk(n.pos);
    n.pos.job := 0;
    clear_walk(n.stage);
    n.ld.valid := false;
    undefine n.ld.kind;
    undefine n.ld.half;
    undefine n.ld.job;
    -- spad_idle covers commands without a release, so their reads are over
    for h: half_t do
      clear_half(n, h);
      n.reading[h] := 0;
    end;
    n.fill := 0;
    n.ptr := 0;
    n.started := false;
    n.ti := 0;
    n.tj := 0;
    n.slot := 0;
    n.row_slot0 := 0;
    clear_cmp(n);
    for sl: slot_t do
      n.slots[sl] := S_FREE;
      n.slot_live[sl] := false;
      undefine n.slot_job[sl];
      n.slot_pan[sl] := 0;
      n.slot_drn[sl] := false;
    end;
    for i: qptr_t do
      undefine n.pend[i];
      undefine n.busy[i];
    end;
    n.pend_n := 0;
    n.busy_n := 0;
    n.committed := false;
    n.dr_sent := false;
    n.st_sent := false;
  end;

  -- idle fields
  if !n.fail_valid then
    undefine n.fail_job;
    undefine n.fail_seq;
  end;
  if !n.done_valid then
    undefine n.done_err;
    undefine n.done_seq;
  end;
  if !n.pos.valid then
    undefine n.pos.blk;
    undefine n.pos.k;
  end;
  if !n.stage.valid then clear_walk(n.stage); end;
  for t: tag_t do
    if !n.tag[t].valid then
      clear_tag(n, t);
    end;
  end;
  if n.pend_n = 0 then
    n.committed := false;
  end;
  n.latched := false;
  undefine n.in_de;
  undefine n.in_hp;

  s := n;
end;
end;

-- the ring restarts once every job has its record and the engine is quiet
function ring_finished(): boolean;
begin
  return !s.latched & s.ndone = NJOBS & s.rq_n = 0 & !s.host_halt & s.mode = RUN & s.count = 0
  & !s.done_valid & !s.fail_valid & !s.abort_reg & !s.ld.valid & !s.cmp.valid & s.pend_n = 0 & s.busy_n = 0
  & !s.shape[0].valid & !s.shape[1].valid & !s.shape[2].valid
  & forall h: half_t do
      s.half[h].state = H_FREE & !s.rel_pend[h]
      & forall k: kind_t do !s.iss_pend[h][k] & !s.rd_pend[h][k] end
    end
  & forall t: tag_t do s.st_fly[t] = 0 & s.wr_out[t] = 0 end;
end;

rule "ring restarts"
  ring_finished()
==>
begin
  restart();
end;

-- a stuck or livelocked pipeline can never finish the ring
liveness "the ring can always finish"
  ring_finished();

invariant "records owed never exceed one"
  s.records <= 1;

invariant "a computing half is never loading"
  forall h: half_t do
    s.half[h].state = H_LOADING -> s.reading[h] = 0
  end;

invariant "a draining slot is never accumulating"
  forall sl: slot_t do
    s.slot_drn[sl] -> s.slots[sl] = S_DRAINING
  end;

cover "an error is reported" s.mode = REPORT;
cover "an abort flushes" s.mode = FLUSH & s.abort_reg;
cover "both halves loading" s.half[0].state = H_LOADING & s.half[1].state = H_LOADING;
cover "a first panel waits for its slot" s.half[s.ptr].state = H_LOADED & !s.started & s.slots[0] = S_DRAINING;
cover "a C gate waits" s.pend_n > 0 & s.tag[s.pend[0].job].seq = 1 & s.records != 0;
cover "the ring restarts" s.ndone = NJOBS & s.rq_n = 0;
