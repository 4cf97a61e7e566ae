-- One clock of bt_harq per rule "clock". One HARQ slot, two memory cells, a
-- one-beat landing buffer and one-beat blocks and bursts. The slot starts HELD with a two-block record whose soft
-- buffers (transport block P) are complete, so the first job can combine.

const
  NJOB: 2;
  NBUF: 3;
  NCELL: 2;
  LAND: 1;
  GMAX: 7;
  RQ_DEPTH: 3;
  BQ_DEPTH: 4;
  MAXFAULT: 1;

type
  job_t: 0..NJOB-1;
  jobx_t: 0..NJOB;
  blk_t: 0..2*NJOB-1;
  blkx_t: 0..2*NJOB;
  buf_t: 0..NBUF-1;
  bufx_t: 0..NBUF;
  cell_t: 0..NCELL-1;
  r_t: 0..1;
  cnt_t: 0..2;
  gen_t: 0..GMAX;
  layout_t: enum { L1S, L2S };
  sstate_t: enum { S_EMPTY, S_HELD, S_DONE, S_INVALID };
  jstate_t: enum { J_IDLE, J_RUN, J_END };
  phase_t: enum { P_NONE, P_STG, P_RSQ, P_RDQ, P_RD, P_CBQ, P_DEC, P_PEND, P_WB, P_WBB,
                  P_RETQ, P_FIN };
  pend_t: enum { K_WRITE, K_CANCEL, K_DROP };
  ret_t: enum { R_SET, R_CLR, R_INV, R_NOP };
  op_t: enum { OP_DECIDE, OP_CLEAR, OP_RETIRE, OP_INVAL, OP_JOBEND };
  rs_t: enum { RS_IDLE, RS_WAIT, RS_PASS };
  wbkind_t: enum { W_NONE, W_OK, W_CANCEL };

  job_r: record
    st: jstate_t;
    nd: boolean;
    lay: layout_t;
    tb: jobx_t;
    ndisp: cnt_t;
    gen: gen_t;
    genok: boolean;
    restarted: boolean;
    pass: boolean;
    aborted: boolean;
    abort_pend: boolean;
  end;

  blk_r: record
    ph: phase_t;
    buf: buf_t;
    comb: boolean;
    iss: cnt_t;
    got: cnt_t;
    used: cnt_t;
    rderr: boolean;
    inv_req: boolean;
    pend: pend_t;
    wn: cnt_t;
    acks: cnt_t;
    werr: boolean;
    rd_v: boolean;
    wr_v: boolean;
  end;

  cell_r: record
    pre: boolean;
    wid: blk_t;
    ok: boolean;
    busy: boolean;
  end;

  last_r: record
    kind: wbkind_t;
    tb: jobx_t;
    lay: layout_t;
  end;

  retq_r: record
    blk: blk_t;
    kind: ret_t;
  end;

  bq_r: record
    blk: blk_t;
    last: boolean;
  end;

var
  -- slot table: info flops, bitmap RAM, S1 register, read data and forwarding
  gen: gen_t;
  st: sstate_t;
  rv: boolean;
  rl: layout_t;
  bm_ram: array [r_t] of boolean;
  s1_v: boolean;
  s1_op: op_t;
  s1_blk: blk_t;
  s1_job: job_t;
  s1_kind: ret_t;
  rdata: array [r_t] of boolean;
  fwd_v: boolean;
  fwd_bm: array [r_t] of boolean;
  clr_v: boolean;
  je_v: boolean;
  je_job: job_t;

  -- read stage
  rs_st: rs_t;
  rs_comb: boolean;
  res_v_r: boolean;
  res_comb_r: boolean;

  -- hazard table rows, written at allocation and cleared column by column
  rd_by_wr: array [blk_t] of array [blk_t] of boolean;
  wr_by_rd: array [blk_t] of array [blk_t] of boolean;
  wr_by_wr: array [blk_t] of array [blk_t] of boolean;

  -- landing credits and the credit returned one cycle after the combine read
  credits: 0..LAND;
  cred_ret: boolean;

  -- write-back engine, B tracker and retire queue
  eng_v: boolean;
  eng_blk: blk_t;
  bq: array [0..BQ_DEPTH-1] of bq_r;
  bq_n: 0..BQ_DEPTH;
  rq: array [0..RQ_DEPTH-1] of retq_r;
  rq_n: 0..RQ_DEPTH;

  jobs: array [job_t] of job_r;
  blks: array [blk_t] of blk_r;
  buf_used: array [buf_t] of boolean;
  next_nd: boolean;
  next_lay: layout_t;
  attr_v: boolean;
  faults: 0..MAXFAULT;
  rerr_next: boolean;
  abort_in: jobx_t;

  -- ghost state
  mem: array [cell_t] of cell_r;
  sw_tb: jobx_t;
  last: array [r_t] of last_r;
  dist: array [job_t] of boolean;
  owes: array [job_t] of boolean;

-- geometry

function jof(b: blk_t): job_t;
begin
  return b / 2;
end;

function rof(b: blk_t): r_t;
begin
  return b % 2;
end;

function nbeats(l: layout_t): cnt_t;
begin
  return 1;
end;

function nblocks(l: layout_t): cnt_t;
begin
  if l = L2S then return 2; else return 1; endif;
end;

function cellk(b: blk_t; k: cnt_t): cell_t;
begin
  if jobs[jof(b)].lay = L2S then return rof(b); else return k; endif;
end;

function in_region(b: blk_t; x: cell_t): boolean;
begin
  return exists k: cnt_t do k < nbeats(jobs[jof(b)].lay) & cellk(b, k) = x endexists;
end;

function overlap(a: blk_t; b: blk_t): boolean;
begin
  return exists x: cell_t do in_region(a, x) & in_region(b, x) endexists;
end;

function beats(b: blk_t): cnt_t;
begin
  return nbeats(jobs[jof(b)].lay);
end;

-- hazard table queries

function rd_blocked(b: blk_t): boolean;
begin
  return exists c: blk_t do rd_by_wr[b][c] endexists;
end;

function wr_blocked(b: blk_t): boolean;
begin
  return exists c: blk_t do wr_by_rd[b][c] | wr_by_wr[b][c] endexists;
end;

function disturbed(j: job_t): boolean;
begin
  return exists i: job_t do i <= j & dist[i] & jobs[i].tb = jobs[j].tb endexists;
end;

-- pipeline positions

function passed_rs(b: blk_t): boolean;
begin
  return blks[b].ph != P_NONE & blks[b].ph != P_STG & blks[b].ph != P_RSQ;
end;

function pre_combine(b: blk_t): boolean;
begin
  return blks[b].ph = P_STG | blks[b].ph = P_RSQ | blks[b].ph = P_RDQ |
         blks[b].ph = P_RD | blks[b].ph = P_CBQ;
end;

-- later blocks of a new-data or restarted job pass the read stage at once
function needs_decide(b: blk_t): boolean;
begin
  return rof(b) = 0 | (!jobs[jof(b)].nd & !jobs[jof(b)].restarted);
end;

function can_decide(b: blk_t): boolean;
begin
  return jobs[jof(b)].nd | !rd_blocked(b);
end;

function rs_head(): blkx_t;
begin
  for b: blk_t do
    if blks[b].ph = P_RSQ then return b; endif;
  endfor;
  return 2*NJOB;
end;

function abort_fire(j: job_t): boolean;
begin
  return jobs[j].abort_pend & jobs[j].st = J_RUN &
    forall r: r_t do
      blks[2*j+r].ph != P_STG & blks[2*j+r].ph != P_RSQ &
      blks[2*j+r].ph != P_WB & blks[2*j+r].ph != P_WBB
    endforall;
end;

function inval_pending(): boolean;
begin
  return (exists b: blk_t do blks[b].inv_req endexists) |
         (exists j: job_t do abort_fire(j) endexists);
end;

function jobend_ready(j: job_t): boolean;
begin
  return jobs[j].st = J_RUN & !je_v &
    (forall i: job_t do i < j -> jobs[i].st = J_END endforall) &
    (jobs[j].aborted | jobs[j].ndisp = nblocks(jobs[j].lay)) &
    forall r: r_t do
      r < jobs[j].ndisp -> (!pre_combine(2*j+r) & blks[2*j+r].ph != P_DEC)
    endforall;
end;

function next_block(): blkx_t;
begin
  for j: job_t do
    if jobs[j].st = J_RUN & !jobs[j].aborted & jobs[j].ndisp < nblocks(jobs[j].lay) then
      return 2*j + jobs[j].ndisp;
    endif;
    if jobs[j].st = J_IDLE then
      if attr_v then return 2*j; else return 2*NJOB; endif;
    endif;
  endfor;
  return 2*NJOB;
end;

function free_buf(): bufx_t;
begin
  for k: buf_t do
    if !buf_used[k] then return k; endif;
  endfor;
  return NBUF;
end;

function quiescent(): boolean;
begin
  return (forall j: job_t do jobs[j].st = J_END & !jobs[j].abort_pend endforall) &
         (forall b: blk_t do blks[b].ph = P_NONE | blks[b].ph = P_FIN endforall) &
         !s1_v & !clr_v & !je_v & rq_n = 0 & bq_n = 0 & !eng_v;
end;

liveness "every job and entry retires"
  quiescent();

-- slot updates

procedure make_invalid();
begin
  st := S_INVALID;
  rv := false;
  undefine rl;
end;

procedure tidy_block(b: blk_t);
begin
  undefine blks[b].comb;
  undefine blks[b].iss;
  undefine blks[b].got;
  undefine blks[b].used;
  undefine blks[b].rderr;
  undefine blks[b].pend;
  undefine blks[b].wn;
  undefine blks[b].acks;
  undefine blks[b].werr;
  undefine blks[b].buf;
end;

-- data seen by a combining block
procedure check_read(b: blk_t; x: cell_t);
begin
  assert !mem[x].busy "read of a region with a write burst in flight";
  if mem[x].pre then
    assert jobs[jof(b)].tb = NJOB & jobs[jof(b)].lay = L2S & cellk(b, 0) = x
      "combines the initial soft buffer into another block";
  else
    assert mem[x].ok "combines a half-written or failed write-back";
    assert jobs[jof(mem[x].wid)].tb = jobs[jof(b)].tb "combines another transport block";
    assert rof(mem[x].wid) = rof(b) & jobs[jof(mem[x].wid)].lay = jobs[jof(b)].lay
      "combines another block or layout";
  endif;
end;

startstate
begin
  gen := 1;
  st := S_HELD;
  rv := true;
  rl := L2S;
  for r: r_t do
    bm_ram[r] := true;
    last[r].kind := W_OK;
    last[r].tb := NJOB;
    last[r].lay := L2S;
    undefine rdata[r];
    undefine fwd_bm[r];
  endfor;
  s1_v := false;
  undefine s1_op;
  undefine s1_blk;
  undefine s1_job;
  undefine s1_kind;
  fwd_v := false;
  clr_v := false;
  je_v := false;
  undefine je_job;
  rs_st := RS_IDLE;
  undefine rs_comb;
  res_v_r := false;
  undefine res_comb_r;
  for b: blk_t do
    for c: blk_t do
      rd_by_wr[b][c] := false;
      wr_by_rd[b][c] := false;
      wr_by_wr[b][c] := false;
    endfor;
    undefine blks[b];
    blks[b].ph := P_NONE;
    blks[b].inv_req := false;
    blks[b].rd_v := false;
    blks[b].wr_v := false;
  endfor;
  credits := LAND;
  cred_ret := false;
  eng_v := false;
  undefine eng_blk;
  undefine bq;
  bq_n := 0;
  undefine rq;
  rq_n := 0;
  for j: job_t do
    undefine jobs[j];
    jobs[j].st := J_IDLE;
    jobs[j].abort_pend := false;
    dist[j] := false;
    owes[j] := false;
  endfor;
  for k: buf_t do buf_used[k] := false; endfor;
  attr_v := false;
  undefine next_nd;
  undefine next_lay;
  faults := MAXFAULT;
  rerr_next := false;
  abort_in := NJOB;
  for x: cell_t do
    mem[x].pre := true;
    undefine mem[x].wid;
    mem[x].ok := true;
    mem[x].busy := false;
  endfor;
  sw_tb := NJOB;
end;

-- inputs that are chosen ahead of a clock edge

ruleset nd: boolean; l: layout_t do
  rule "job attributes"
    !attr_v & exists j: job_t do jobs[j].st = J_IDLE endexists
  ==>
  begin
    attr_v := true;
    next_nd := nd;
    next_lay := l;
  endrule;
endruleset;

rule "next R beat errs"
  faults > 0 & !rerr_next
==>
begin
  faults := faults - 1;
  rerr_next := true;
endrule;

ruleset j: job_t do
  rule "abort"
    faults > 0 & jobs[j].st = J_RUN & !jobs[j].aborted & abort_in = NJOB
  ==>
  begin
    faults := faults - 1;
    abort_in := j;
  endrule;
endruleset;

rule "slot clear"
  faults > 0 & !clr_v
==>
begin
  faults := faults - 1;
  clr_v := true;
endrule;

-- the clock

-- R data and B responses return one cycle after their request, a job ends as soon
-- as it can and a block is dispatched as soon as a buffer is free. Decode times,
-- the arrival of sums and the moment a new job arrives vary.
ruleset cd: bufx_t; pass: boolean; sv: boolean do
  rule "clock"
    (cd = NBUF -> !pass) &
    (!sv -> exists c: blk_t do pre_combine(c) endexists) &
    (cd != NBUF -> exists c: blk_t do blks[c].ph = P_DEC & blks[c].buf = cd endexists)
  ==>
  var
    grant: boolean;
    g_op: op_t;
    g_kind: ret_t;
    eng_old: boolean;
    je_cand: jobx_t;
    ram_old: array [r_t] of boolean;
    g_blk: blk_t;
    g_job: job_t;
    head: blkx_t;
    b: blkx_t;
    x: cell_t;
    k: bufx_t;
    bm_in: array [r_t] of boolean;
    bm_new: array [r_t] of boolean;
    res_v: boolean;
    res_comb: boolean;
    free_wr: array [blk_t] of boolean;
    free_rd: array [blk_t] of boolean;
    rel: bufx_t;
    push_v: boolean;
    push_blk: blk_t;
    push_kind: ret_t;
    expect: boolean;
    old_blks: array [blk_t] of blk_r;
    inv_job: jobx_t;
    stg: blkx_t;
  begin
    old_blks := blks;
    eng_old := eng_v;
    ram_old := bm_ram;
    je_cand := NJOB;
    for j: job_t do
      if je_cand = NJOB & jobend_ready(j) then je_cand := j; endif;
    endfor;
    for c: blk_t do free_wr[c] := false; free_rd[c] := false; endfor;
    rel := NBUF;
    res_v := false;
    undefine res_comb;
    push_v := false;
    undefine push_blk;
    undefine push_kind;

    -- abort input
    if abort_in != NJOB then
      jobs[abort_in].aborted := true;
      jobs[abort_in].abort_pend := true;
      dist[abort_in] := true;
      owes[abort_in] := true;
      for r: r_t do
        alias blk: blks[2*abort_in+r] do
          if blk.ph = P_PEND & blk.pend != K_DROP then blk.pend := K_DROP; endif;
        endalias;
      endfor;
      abort_in := NJOB;
    endif;

    -- slot table S1
    if s1_v then
      for r: r_t do
        if fwd_v then bm_in[r] := fwd_bm[r]; else bm_in[r] := rdata[r]; endif;
        bm_new[r] := bm_in[r];
      endfor;
      switch s1_op
      case OP_DECIDE:
        alias job: jobs[jof(s1_blk)] do
          if rof(s1_blk) = 0 then
            expect := rv & st != S_INVALID;
            if expect then expect := rl = job.lay; endif;
            if job.nd | !expect then
              assert gen < GMAX "generation overflow";
              gen := gen + 1;
              for r: r_t do bm_new[r] := false; endfor;
              rv := true;
              rl := job.lay;
              job.restarted := !job.nd;
            else
              job.restarted := false;
            endif;
            st := S_HELD;
            job.gen := gen;
            job.genok := true;
          endif;
          res_comb := !job.nd & !job.restarted & job.gen = gen & st != S_INVALID &
                      bm_new[rof(s1_blk)];
          res_v := true;

          if !job.nd & !job.restarted & !disturbed(jof(s1_blk)) then
            expect := last[rof(s1_blk)].kind = W_OK;
            if expect then
              expect := last[rof(s1_blk)].tb = job.tb & last[rof(s1_blk)].lay = job.lay;
            endif;
            assert res_comb = expect "combining block misses or takes a write-back";
          endif;
          cover "reader combines a write-back retired in the cycle before" res_comb & fwd_v;
        endalias;
      case OP_CLEAR:
        assert gen < GMAX "generation overflow";
        gen := gen + 1;
        make_invalid();
        st := S_EMPTY;
        for r: r_t do bm_new[r] := false; endfor;
        for i: job_t do
          if jobs[i].st = J_END | (jobs[i].st = J_RUN & jobs[i].genok) then dist[i] := true; endif;
        endfor;
      case OP_RETIRE:
        alias job: jobs[jof(s1_blk)] do
          if job.gen = gen then
            switch s1_kind
            case R_SET:
              if st != S_INVALID then bm_new[rof(s1_blk)] := true; endif;
            case R_CLR:
              bm_new[rof(s1_blk)] := false;
            case R_INV:
              make_invalid();
              for r: r_t do bm_new[r] := false; endfor;
            else
            endswitch;
          endif;
          free_wr[s1_blk] := true;
          rel := blks[s1_blk].buf;
          assert blks[s1_blk].ph = P_RETQ "retire of a block not in the retire queue";
        endalias;
      case OP_INVAL:
        if jobs[s1_job].genok & jobs[s1_job].gen = gen then
          make_invalid();
          for r: r_t do bm_new[r] := false; endfor;
        endif;
      case OP_JOBEND:
        alias job: jobs[s1_job] do
          if job.genok & job.gen = gen & st != S_INVALID then
            if job.pass & !job.aborted then st := S_DONE; else st := S_HELD; endif;
          endif;
          if job.abort_pend then
            cover "abort takes effect at the job end" true;
            if job.genok & job.gen = gen then
              make_invalid();
              for r: r_t do bm_new[r] := false; endfor;
            endif;
            job.abort_pend := false;
          endif;
        endalias;
      endswitch;
    endif;

    -- slot table arbiter: job end, retire, invalidation, decision, clear
    grant := false;
    undefine g_op;
    undefine g_blk;
    undefine g_job;
    undefine g_kind;
    head := rs_head();
    inv_job := NJOB;
    if je_v then
      grant := true;
      g_op := OP_JOBEND;
      g_job := je_job;
    elsif rq_n > 0 then
      grant := true;
      g_op := OP_RETIRE;
      g_blk := rq[0].blk;
      g_kind := rq[0].kind;
    elsif inval_pending() then
      grant := true;
      g_op := OP_INVAL;
      for c: blk_t do
        if blks[c].inv_req & inv_job = NJOB then inv_job := jof(c); g_blk := c; endif;
      endfor;
      if inv_job != NJOB then
        blks[g_blk].inv_req := false;
      else
        for j: job_t do
          if abort_fire(j) & inv_job = NJOB then inv_job := j; endif;
        endfor;
        jobs[inv_job].abort_pend := false;
      endif;
      undefine g_blk;
      g_job := inv_job;
    elsif head != 2*NJOB & rs_st = RS_IDLE & needs_decide(head) & can_decide(head) then
      grant := true;
      g_op := OP_DECIDE;
      g_blk := head;
      cover "decision right after a retire" fwd_v;
    elsif clr_v then
      grant := true;
      g_op := OP_CLEAR;
    endif;
    if head != 2*NJOB & rs_st = RS_IDLE & needs_decide(head) & can_decide(head) then
      cover "clear and decision in one cycle" clr_v;
      cover "retire and decision in one cycle" rq_n > 0;
    endif;

    -- read stage
    if rs_st = RS_WAIT & res_v_r then
      rs_st := RS_PASS;
      rs_comb := res_comb_r;
    elsif rs_st = RS_PASS then
      alias blk: blks[head] do
        blk.comb := rs_comb;
        if blk.comb then
          blk.ph := P_RDQ;
          blk.iss := 0;
          blk.got := 0;
          blk.rderr := false;
        else
          blk.ph := P_CBQ;
          if blk.rd_v then free_rd[head] := true; endif;
        endif;
        blk.used := 0;
      endalias;
      rs_st := RS_IDLE;
      undefine rs_comb;
    elsif head != 2*NJOB & rs_st = RS_IDLE & !needs_decide(head) then
      blks[head].comb := false;
      blks[head].ph := P_CBQ;
      blks[head].used := 0;
      if blks[head].rd_v then free_rd[head] := true; endif;
    elsif grant & g_op = OP_DECIDE then
      rs_st := RS_WAIT;
    endif;
    if head != 2*NJOB & rs_st = RS_IDLE & needs_decide(head) & !can_decide(head) then
      cover "R1 combining block held behind an older blocked reader"
        exists c: blk_t do
          c > head & old_blks[c].ph = P_RSQ & !jobs[jof(c)].nd & !rd_blocked(c)
        endexists;
    endif;
    res_v_r := res_v;
    if res_v then res_comb_r := res_comb; else undefine res_comb_r; endif;

    -- read issue, in dispatch order, one beat per burst
    b := 2*NJOB;
    for c: blk_t do
      if b = 2*NJOB & old_blks[c].ph = P_RDQ & old_blks[c].iss < beats(c) then b := c; endif;
    endfor;
    if b != 2*NJOB & credits > 0 then
      x := cellk(b, blks[b].iss);
      assert !mem[x].busy "read issued into a region with a write burst in flight";
      blks[b].iss := blks[b].iss + 1;
      credits := credits - 1;
      if blks[b].iss = beats(b) then blks[b].ph := P_RD; endif;
    endif;

    -- R channel, in order
    b := 2*NJOB;
    for c: blk_t do
      if b = 2*NJOB & (old_blks[c].ph = P_RDQ | old_blks[c].ph = P_RD) &
         old_blks[c].got < old_blks[c].iss then
        b := c;
      endif;
    endfor;
    if b != 2*NJOB then
      x := cellk(b, blks[b].got);
      if rerr_next then
        rerr_next := false;
        blks[b].rderr := true;
        dist[jof(b)] := true;
        owes[jof(b)] := true;
      else
        check_read(b, x);
      endif;
      blks[b].got := blks[b].got + 1;
      if blks[b].got = beats(b) then
        free_rd[b] := true;
      endif;
    endif;

    -- combine, in dispatch order, when the sums are there
    b := 2*NJOB;
    for c: blk_t do
      if b = 2*NJOB & pre_combine(c) then b := c; endif;
    endfor;
    if cred_ret then credits := credits + 1; endif;
    cred_ret := false;
    if sv & b != 2*NJOB &
       (old_blks[b].ph = P_RDQ | old_blks[b].ph = P_RD | old_blks[b].ph = P_CBQ) then
      if !old_blks[b].comb | old_blks[b].got > old_blks[b].used then
        if old_blks[b].comb then cred_ret := true; endif;
        blks[b].used := blks[b].used + 1;
        if blks[b].used = beats(b) then
          if blks[b].comb then
            if blks[b].rderr then blks[b].inv_req := true; endif;
          endif;
          blks[b].ph := P_DEC;
          undefine blks[b].iss;
          undefine blks[b].got;
          undefine blks[b].used;
        endif;
      endif;
    endif;

    -- decoder done and write-back request
    if cd != NBUF then
      b := 2*NJOB;
      for c: blk_t do
        if old_blks[c].ph = P_DEC & old_blks[c].buf = cd then b := c; endif;
      endfor;
      if b != 2*NJOB then
        blks[b].ph := P_PEND;
        if jobs[jof(b)].aborted then
          blks[b].pend := K_DROP;
        else
          if !pass then jobs[jof(b)].pass := false; endif;
          if jobs[jof(b)].lay != L2S & pass then
            blks[b].pend := K_CANCEL;
          else
            blks[b].pend := K_WRITE;
            cover "write-back requested while an older one of its region decodes"
              exists e: blk_t do e < b & old_blks[e].ph = P_DEC & overlap(e, b) endexists;
          endif;
        endif;
      endif;
    endif;

    -- B channel, in order; the last response of a write-back retires it
    if bq_n > 0 then
      b := bq[0].blk;
      x := cellk(b, blks[b].acks);
      assert mem[x].busy & mem[x].wid = b "B response for another burst";
      mem[x].busy := false;
      blks[b].acks := blks[b].acks + 1;
      if bq[0].last then
        assert blks[b].acks = beats(b) "write-back retired before its last response";
        push_v := true;
        push_blk := b;
        if blks[b].werr then push_kind := R_INV; else push_kind := R_SET; endif;
        if !blks[b].werr then
          for y: cell_t do
            if in_region(b, y) then
              assert !mem[y].pre & mem[y].wid = b "region overwritten before its write-back retired";
              mem[y].ok := true;
            endif;
          endfor;
          last[rof(b)].kind := W_OK;
          last[rof(b)].tb := jobs[jof(b)].tb;
          last[rof(b)].lay := jobs[jof(b)].lay;
        else
          last[rof(b)].kind := W_NONE;
          undefine last[rof(b)].tb;
          undefine last[rof(b)].lay;
        endif;
        blks[b].ph := P_RETQ;
      endif;
      for i: 0..BQ_DEPTH-2 do
        if i + 1 < bq_n then bq[i] := bq[i+1]; endif;
      endfor;
      bq_n := bq_n - 1;
      undefine bq[bq_n];
    endif;

    -- write-back engine, one beat a cycle
    if eng_v & bq_n < BQ_DEPTH then
      b := eng_blk;
      x := cellk(b, blks[b].wn);
      assert !mem[x].busy "two write bursts to one cell in flight";
      assert mem[x].pre | mem[x].wid <= b "write-backs of one region out of dispatch order";
      assert forall c: blk_t do
        (blks[c].ph = P_RDQ | blks[c].ph = P_RD) -> !in_region(c, x)
      endforall "write burst into a region being read";
      mem[x].pre := false;
      mem[x].wid := b;
      mem[x].ok := false;
      mem[x].busy := true;
      blks[b].wn := blks[b].wn + 1;
      bq[bq_n].blk := b;
      bq[bq_n].last := blks[b].wn = beats(b);
      bq_n := bq_n + 1;
      if blks[b].wn = beats(b) then
        blks[b].ph := P_WBB;
        eng_v := false;
        undefine eng_blk;
      endif;
    endif;

    -- pending write-backs: start one write, or retire one cancel or drop
    if !eng_old then
      for c: blk_t do
        if !eng_v & old_blks[c].ph = P_PEND & blks[c].pend = K_WRITE & !wr_blocked(c) then
          eng_v := true;
          eng_blk := c;
          blks[c].ph := P_WB;
          blks[c].wn := 0;
          blks[c].acks := 0;
          blks[c].werr := false;
        endif;
      endfor;
    endif;
    if !push_v then
      for c: blk_t do
        if !push_v & old_blks[c].ph = P_PEND & blks[c].ph = P_PEND &
           (blks[c].pend = K_DROP | (blks[c].pend = K_CANCEL & !wr_blocked(c))) then
          push_v := true;
          push_blk := c;
          if blks[c].pend = K_DROP then push_kind := R_NOP; else push_kind := R_CLR; endif;
          blks[c].ph := P_RETQ;
          if blks[c].pend = K_CANCEL then
            last[rof(c)].kind := W_CANCEL;
            undefine last[rof(c)].tb;
            undefine last[rof(c)].lay;
          endif;
        endif;
      endfor;
    endif;

    -- retire queue
    if grant & g_op = OP_RETIRE then
      for i: 0..RQ_DEPTH-2 do
        if i + 1 < rq_n then rq[i] := rq[i+1]; endif;
      endfor;
      rq_n := rq_n - 1;
      undefine rq[rq_n];
    endif;
    if push_v then
      assert rq_n < RQ_DEPTH "retire queue overflow";
      rq[rq_n].blk := push_blk;
      rq[rq_n].kind := push_kind;
      rq_n := rq_n + 1;
    endif;

    -- job end from the output unit
    if grant & g_op = OP_JOBEND then je_v := false; undefine je_job; endif;
    if je_cand != NJOB & !je_v then
      je_v := true;
      je_job := je_cand;
      jobs[je_cand].st := J_END;
    endif;
    if grant & g_op = OP_CLEAR then clr_v := false; endif;

    -- allocation of the block in the dispatch register
    stg := 2*NJOB;
    for c: blk_t do
      if old_blks[c].ph = P_STG then stg := c; endif;
    endfor;
    if stg != 2*NJOB then
      alias blk: blks[stg] do
        blk.rd_v := !jobs[jof(stg)].nd;
        blk.wr_v := true;
        for c: blk_t do
          if c != stg & old_blks[c].ph != P_NONE & overlap(stg, c) then
            rd_by_wr[stg][c] := blk.rd_v & blks[c].wr_v & !free_wr[c];
            wr_by_rd[stg][c] := blks[c].rd_v & !free_rd[c];
            wr_by_wr[stg][c] := blks[c].wr_v & !free_wr[c];
          endif;
        endfor;
        wr_by_rd[stg][stg] := blk.rd_v;
        blk.ph := P_RSQ;
      endalias;
      cover "allocation beside a retire of an overlapping entry"
        exists c: blk_t do c != stg & free_wr[c] & overlap(stg, c) endexists;
    endif;

    -- dispatch
    b := next_block();
    k := free_buf();
    if b != 2*NJOB & k != NBUF then
      if rof(b) = 0 then
        alias job: jobs[jof(b)] do
          job.st := J_RUN;
          job.nd := next_nd;
          job.lay := next_lay;
          if next_nd then
            job.tb := jof(b);
            sw_tb := jof(b);
          else
            job.tb := sw_tb;
          endif;
          job.ndisp := 1;
          job.genok := false;
          undefine job.gen;
          job.restarted := false;
          job.pass := true;
          job.aborted := false;
        endalias;
        attr_v := false;
        undefine next_nd;
        undefine next_lay;
      else
        jobs[jof(b)].ndisp := 2;
      endif;
      blks[b].ph := P_STG;
      blks[b].buf := k;
      buf_used[k] := true;
    endif;

    -- clocked effects: slot table, frees (the new row is already masked), release
    -- a read and a write of one RAM address in a cycle return the old data
    if s1_v then
      for r: r_t do
        bm_ram[r] := bm_new[r];
        fwd_bm[r] := bm_new[r];
      endfor;
      fwd_v := true;
    else
      fwd_v := false;
      for r: r_t do undefine fwd_bm[r]; endfor;
    endif;
    if grant then
      for r: r_t do rdata[r] := ram_old[r]; endfor;
    else
      for r: r_t do undefine rdata[r]; endfor;
    endif;
    s1_v := grant;
    undefine s1_op;
    undefine s1_blk;
    undefine s1_job;
    undefine s1_kind;
    if grant then
      s1_op := g_op;
      if g_op = OP_DECIDE | g_op = OP_RETIRE then
        s1_blk := g_blk;
      endif;
      if g_op = OP_INVAL | g_op = OP_JOBEND then s1_job := g_job; endif;
      if g_op = OP_RETIRE then s1_kind := g_kind; endif;
    endif;
    for c: blk_t do
      if free_wr[c] then
        blks[c].wr_v := false;
        blks[c].ph := P_FIN;
        tidy_block(c);
        for e: blk_t do
          if e != stg then
            rd_by_wr[e][c] := false;
            wr_by_wr[e][c] := false;
          endif;
        endfor;
      endif;
      if free_rd[c] then
        blks[c].rd_v := false;
        for e: blk_t do
          if e != stg then wr_by_rd[e][c] := false; endif;
        endfor;
      endif;
    endfor;
    if rel != NBUF then buf_used[rel] := false; endif;

    if quiescent() then
      assert credits = LAND & !cred_ret "landing credits lost";
      assert forall c: blk_t do !blks[c].rd_v & !blks[c].wr_v endforall "hazard entry never retired";
      assert forall k2: buf_t do !buf_used[k2] endforall "buffer never released";
      assert forall j: job_t do
        owes[j] -> (jobs[j].genok -> (jobs[j].gen != gen | st = S_INVALID))
      endforall "error or abort left the slot valid at the job's generation";
    endif;
  endrule;
endruleset;
