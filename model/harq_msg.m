-- Slot 0 has its soft buffers from cell 0 and slot 1 from cell 1, so a two-cell
-- region of slot 0 aliases the region of slot 1.

const
  NJOB: 3;
  NBUF: 3;
  NCELL: 3;
  GMAX: 7;
  MAXFAULT: 1;

type
  job_t: 0..NJOB-1;
  jobx_t: 0..NJOB;
  blk_t: 0..2*NJOB-1;
  slot_t: 0..1;
  cell_t: 0..NCELL-1;
  r_t: 0..1;
  gen_t: 0..GMAX;
  cnt_t: 0..2;
  layout_t: enum { L1S, L1B, L2S };
  sstate_t: enum { S_EMPTY, S_HELD, S_DONE, S_INVALID };
  jstate_t: enum { J_IDLE, J_RUN, J_END, J_LOST };
  bphase_t: enum { B_NONE, B_RS, B_RD, B_CB, B_DEC, B_WBQ, B_WB, B_CANQ, B_FIN };
  wbkind_t: enum { W_NONE, W_OK, W_CANCEL };

  slot_r: record
    gen: gen_t;
    st: sstate_t;
    rv: boolean;
    rl: layout_t;
    bm: array [r_t] of boolean;
  end;

  job_r: record
    st: jstate_t;
    slot: slot_t;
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
    ph: bphase_t;
    comb: boolean;
    beats: cnt_t;
    acks: cnt_t;
    err: boolean;
  end;

  cell_r: record
    written: boolean;
    wslot: slot_t;
    wtb: jobx_t;
    wr: r_t;
    wlay: layout_t;
    wid: blk_t;
    ok: boolean;
    busy: boolean;
  end;

  last_r: record
    kind: wbkind_t;
    tb: jobx_t;
    lay: layout_t;
  end;

var
  slots: array [slot_t] of slot_r;
  jobs: array [job_t] of job_r;
  blks: array [blk_t] of blk_r;
  mem: array [cell_t] of cell_r;
  nfree: 0..NBUF;
  faults: 0..MAXFAULT;
  -- ghost state
  sw_tb: array [slot_t] of jobx_t;
  last: array [slot_t] of array [r_t] of last_r;
  dist: array [job_t] of boolean;
  owes: array [job_t] of boolean;
  was_reset: boolean;
  waiting_reader: array [job_t] of boolean;
  younger_hit: array [job_t] of boolean;

-- geometry

function jof(b: blk_t): job_t;
begin
  return b / 2;
end;

function rof(b: blk_t): r_t;
begin
  return b % 2;
end;

function ncells(l: layout_t): cnt_t;
begin
  if l = L1B then return 2; else return 1; endif;
end;

function nblocks(l: layout_t): cnt_t;
begin
  if l = L2S then return 2; else return 1; endif;
end;

function cellk(b: blk_t; k: cnt_t): cell_t;
var base: 0..NCELL;
begin
  base := jobs[jof(b)].slot;
  if jobs[jof(b)].lay = L2S then base := base + rof(b); endif;
  return base + k;
end;

function in_region(b: blk_t; x: cell_t): boolean;
begin
  return exists k: cnt_t do k < ncells(jobs[jof(b)].lay) & cellk(b, k) = x endexists;
end;

function overlap(a: blk_t; b: blk_t): boolean;
begin
  return exists x: cell_t do in_region(a, x) & in_region(b, x) endexists;
end;

-- hazard table entries

function read_active(b: blk_t): boolean;
begin
  return (blks[b].ph = B_RS & !jobs[jof(b)].nd) | blks[b].ph = B_RD;
end;

function write_active(b: blk_t): boolean;
begin
  return blks[b].ph != B_NONE & blks[b].ph != B_FIN;
end;

function read_blocked(b: blk_t): boolean;
begin
  return exists c: blk_t do c < b & write_active(c) & overlap(c, b) endexists;
end;

function write_blocked(b: blk_t): boolean;
begin
  return exists c: blk_t do
    c < b & (read_active(c) | write_active(c)) & overlap(c, b)
  endexists;
end;

function disturbed(j: job_t): boolean;
begin
  return was_reset |
    exists i: job_t do
      i <= j & dist[i] & jobs[i].slot = jobs[j].slot & jobs[i].tb = jobs[j].tb
    endexists;
end;

-- slot updates

procedure make_invalid(s: slot_t);
begin
  slots[s].st := S_INVALID;
  slots[s].rv := false;
  undefine slots[s].rl;
  for r: r_t do slots[s].bm[r] := false; endfor;
end;

procedure invalid_at_gen(j: job_t);
begin
  if jobs[j].genok & jobs[j].gen = slots[jobs[j].slot].gen then
    make_invalid(jobs[j].slot);
  endif;
end;

procedure decide_first(j: job_t);
var match: boolean;
begin
  alias s: slots[jobs[j].slot]; job: jobs[j] do
    match := s.rv & s.st != S_INVALID;
    if match then match := s.rl = job.lay; endif;
    if job.nd | !match then
      assert s.gen < GMAX "generation overflow";
      s.gen := s.gen + 1;
      for r: r_t do s.bm[r] := false; endfor;
      s.rv := true;
      s.rl := job.lay;
      job.restarted := !job.nd;
    else
      job.restarted := false;
    endif;
    s.st := S_HELD;
    job.gen := s.gen;
    job.genok := true;
  endalias;
end;

procedure tidy_job(j: job_t);
begin
  if (jobs[j].st = J_END | jobs[j].st = J_LOST) & !jobs[j].abort_pend &
     forall r: r_t do blks[2*j+r].ph = B_NONE | blks[2*j+r].ph = B_FIN endforall then
    if !owes[j] then
      undefine jobs[j].gen;
      undefine jobs[j].genok;
    endif;
    undefine jobs[j].ndisp;
    undefine jobs[j].aborted;
    undefine jobs[j].nd;
    undefine jobs[j].pass;
    undefine jobs[j].restarted;
  endif;
end;

procedure release(b: blk_t);
begin
  assert nfree < NBUF "buffer released twice";
  nfree := nfree + 1;
  blks[b].ph := B_FIN;
  undefine blks[b].comb;
  undefine blks[b].beats;
  undefine blks[b].acks;
  undefine blks[b].err;
  tidy_job(jof(b));
end;

function reader_waits(i: job_t): boolean;
begin
  return exists c: blk_t do jof(c) = i & blks[c].ph = B_RS & !jobs[i].nd endexists;
end;

procedure mark_younger_hit(j: job_t);
begin
  for i: job_t do
    if i < j & jobs[i].st = J_RUN & jobs[i].slot = jobs[j].slot & reader_waits(i) then
      younger_hit[i] := true;
    endif;
  endfor;
end;

-- the message handlers below assert the state that expects each message

procedure recv_r_beat(b: blk_t; x: cell_t);
begin
  assert blks[b].ph = B_RD & blks[b].comb "R beat for a block that is not reading";
  assert !mem[x].busy "read of a region with a write burst in flight";
  assert mem[x].written "combines a buffer that was never written";
  if mem[x].wslot = jobs[jof(b)].slot then
    assert mem[x].ok "combines a half-written or failed write-back";
    assert mem[x].wtb = jobs[jof(b)].tb "combines soft bits of another transport block";
    assert mem[x].wr = rof(b) & mem[x].wlay = jobs[jof(b)].lay "combines another block or layout";
  endif;
end;

procedure recv_b(b: blk_t; x: cell_t);
begin
  assert blks[b].ph = B_WB & blks[b].acks < blks[b].beats "B response without a burst";
  assert mem[x].busy & mem[x].wid = b "B response for a burst of another block";
end;

procedure recv_wb_req(b: blk_t);
begin
  assert blks[b].ph = B_DEC "write-back request for a block not decoding";
end;

procedure recv_jobend(j: job_t);
begin
  assert jobs[j].st = J_RUN "job end for a job not running";
  assert forall i: job_t do i < j -> jobs[i].st != J_RUN endforall "job end out of order";
  assert forall r: r_t do
    (r < jobs[j].ndisp) -> (blks[2*j+r].ph != B_RS & blks[2*j+r].ph != B_RD &
                            blks[2*j+r].ph != B_CB & blks[2*j+r].ph != B_DEC)
  endforall "job end before every block reported";
end;

-- normal progress

function head_of(b: blk_t; p: bphase_t): boolean;
begin
  return blks[b].ph = p & forall c: blk_t do c < b -> blks[c].ph != p endforall;
end;

function g_dispatch_first(j: job_t): boolean;
begin
  return jobs[j].st = J_IDLE & nfree > 0 &
    (forall i: job_t do i < j -> jobs[i].st != J_IDLE endforall) &
    (forall i: job_t do
       jobs[i].st = J_RUN -> (jobs[i].aborted | jobs[i].ndisp = nblocks(jobs[i].lay))
     endforall);
end;

function g_dispatch_next(j: job_t): boolean;
begin
  return jobs[j].st = J_RUN & !jobs[j].aborted & nfree > 0 &
    jobs[j].ndisp < nblocks(jobs[j].lay);
end;

function g_read_stage(b: blk_t): boolean;
begin
  return head_of(b, B_RS) & (jobs[jof(b)].nd | !read_blocked(b));
end;

function g_r_beat(b: blk_t): boolean;
begin
  return head_of(b, B_RD);
end;

function g_combine(b: blk_t): boolean;
begin
  return blks[b].ph = B_CB &
    forall c: blk_t do
      c < b -> (blks[c].ph != B_RS & blks[c].ph != B_RD & blks[c].ph != B_CB)
    endforall;
end;

function g_wb_start(b: blk_t): boolean;
begin
  return blks[b].ph = B_WBQ & !write_blocked(b);
end;

function g_cancel(b: blk_t): boolean;
begin
  return blks[b].ph = B_CANQ & !write_blocked(b);
end;

function g_burst(b: blk_t): boolean;
begin
  return blks[b].ph = B_WB & blks[b].beats < ncells(jobs[jof(b)].lay);
end;

function g_bresp(b: blk_t): boolean;
begin
  return blks[b].ph = B_WB & blks[b].acks < blks[b].beats;
end;

function g_jobend(j: job_t): boolean;
begin
  return jobs[j].st = J_RUN &
    (forall i: job_t do i < j -> jobs[i].st != J_RUN endforall) &
    (jobs[j].aborted | jobs[j].ndisp = nblocks(jobs[j].lay)) &
    (forall r: r_t do
       (r < jobs[j].ndisp) -> (blks[2*j+r].ph != B_RS & blks[2*j+r].ph != B_RD &
                               blks[2*j+r].ph != B_CB & blks[2*j+r].ph != B_DEC)
     endforall);
end;

function g_abort_resolve(j: job_t): boolean;
begin
  return jobs[j].abort_pend &
    forall r: r_t do blks[2*j+r].ph != B_RS & blks[2*j+r].ph != B_WB endforall;
end;

function quiescent(): boolean;
begin
  return (forall j: job_t do
            (jobs[j].st = J_END | jobs[j].st = J_LOST) & !jobs[j].abort_pend
          endforall) &
         (forall b: blk_t do blks[b].ph = B_NONE | blks[b].ph = B_FIN endforall);
end;

function progress(): boolean;
begin
  return (exists j: job_t do
            g_dispatch_first(j) | g_dispatch_next(j) | g_jobend(j) | g_abort_resolve(j)
          endexists) |
         (exists b: blk_t do
            g_read_stage(b) | g_r_beat(b) | g_combine(b) | blks[b].ph = B_DEC |
            g_wb_start(b) | g_cancel(b) | g_burst(b) | g_bresp(b)
          endexists);
end;

invariant "no deadlock"
  quiescent() | progress();

-- rules

startstate
begin
  for s: slot_t do
    slots[s].gen := 0;
    make_invalid(s);
    sw_tb[s] := NJOB;
    for r: r_t do
      last[s][r].kind := W_NONE;
      undefine last[s][r].tb;
      undefine last[s][r].lay;
    endfor;
  endfor;
  for j: job_t do
    undefine jobs[j];
    jobs[j].st := J_IDLE;
    jobs[j].abort_pend := false;
    dist[j] := false;
    owes[j] := false;
    waiting_reader[j] := false;
    younger_hit[j] := false;
  endfor;
  for b: blk_t do
    undefine blks[b];
    blks[b].ph := B_NONE;
  endfor;
  for x: cell_t do
    undefine mem[x];
    mem[x].written := false;
    mem[x].busy := false;
  endfor;
  nfree := NBUF;
  faults := MAXFAULT;
  was_reset := false;
end;

ruleset j: job_t; s: slot_t; nd: boolean; l: layout_t do
  rule "dispatch first block"
    g_dispatch_first(j) & (s = 1 -> (l = L1S & nd)) & (j = 0 -> nd)
  ==>
  begin
    alias job: jobs[j] do
      job.st := J_RUN;
      job.slot := s;
      job.nd := nd;
      job.lay := l;
      -- a combining job with no earlier transmission starts its own transport block
      if nd | sw_tb[s] = NJOB then
        job.tb := j;
        sw_tb[s] := j;
      else
        job.tb := sw_tb[s];
      endif;
      job.ndisp := 1;
      job.genok := false;
      undefine job.gen;
      job.restarted := false;
      job.pass := true;
      job.aborted := false;
      job.abort_pend := false;
    endalias;
    for i: job_t do
      if i < j & jobs[i].st = J_RUN & jobs[i].slot = s & reader_waits(i) then
        waiting_reader[i] := true;
      endif;
    endfor;
    blks[2*j].ph := B_RS;
    nfree := nfree - 1;
  endrule;
endruleset;

ruleset j: job_t do
  rule "dispatch next block"
    g_dispatch_next(j)
  ==>
  begin
    blks[2*j+1].ph := B_RS;
    jobs[j].ndisp := 2;
    nfree := nfree - 1;
  endrule;
endruleset;

ruleset b: blk_t do
  rule "read stage"
    g_read_stage(b)
  ==>
  var j: job_t; expect: boolean;
  begin
    j := jof(b);
    alias job: jobs[j]; s: slots[jobs[jof(b)].slot]; blk: blks[b] do
      if rof(b) = 0 then decide_first(j); endif;
      blk.comb := false;
      if !job.nd & !job.restarted & job.gen = s.gen & s.st != S_INVALID then
        blk.comb := s.bm[rof(b)];
      endif;

      -- completeness: a combining block sees the last older write-back of its region
      if !job.nd & !job.restarted & !disturbed(j) then
        expect := last[job.slot][rof(b)].kind = W_OK;
        if expect then
          expect := last[job.slot][rof(b)].tb = job.tb & last[job.slot][rof(b)].lay = job.lay;
        endif;
        assert blk.comb = expect "combining block misses or takes a write-back";
      endif;
      if !job.nd & rof(b) = 0 & !disturbed(j) then
        expect := last[job.slot][0].kind = W_OK;
        if expect then
          expect := last[job.slot][0].tb = job.tb & last[job.slot][0].lay = job.lay;
        endif;
        assert !(expect & job.restarted) "restarted although its soft buffer is complete";
      endif;
      assert !(job.restarted & blk.comb) "restarted block combines";

      cover "R1 combining block held at the read stage by an older write"
        !job.nd & exists c: blk_t do c > b & blks[c].ph = B_RS & !jobs[jof(c)].nd endexists &
        exists c: blk_t do c < b & blks[c].ph = B_FIN & overlap(b, c) endexists;
      cover "J0/J1/J2 reader combines behind a younger new-data job"
        blk.comb & waiting_reader[j] &
        exists i: job_t do i > j & jobs[i].slot = job.slot & jobs[i].nd endexists;
      cover "younger abort while an older reader waits, reader combines"
        blk.comb & younger_hit[j];
      cover "R8 second block of a two-block retransmission combines"
        blk.comb & rof(b) = 1 & job.lay = L2S;
      cover "R3 mismatched retransmission restarts"
        rof(b) = 0 & job.restarted & !disturbed(j) &
        last[job.slot][0].kind = W_OK & last[job.slot][0].lay != job.lay;
      cover "aliased region read"
        blk.comb & exists x: cell_t do
          in_region(b, x) & mem[x].written & mem[x].wslot != job.slot endexists;

      if blk.comb then
        blk.ph := B_RD;
        blk.beats := 0;
      else
        blk.ph := B_CB;
      endif;
    endalias;
  endrule;

  ruleset e: boolean do
    rule "R beat"
      g_r_beat(b) & (e -> faults > 0)
    ==>
    var x: cell_t;
    begin
      x := cellk(b, blks[b].beats);
      if !e then recv_r_beat(b, x); endif;
      if e then
        faults := faults - 1;
        dist[jof(b)] := true;
        owes[jof(b)] := true;
        invalid_at_gen(jof(b));
      endif;
      blks[b].beats := blks[b].beats + 1;
      if blks[b].beats = ncells(jobs[jof(b)].lay) then
        blks[b].ph := B_CB;
        undefine blks[b].beats;
      endif;
    endrule;

    rule "combine"
      g_combine(b) & (e -> faults > 0)
    ==>
    begin
      if e then
        faults := faults - 1;
        dist[jof(b)] := true;
        owes[jof(b)] := true;
        invalid_at_gen(jof(b));
      endif;
      blks[b].ph := B_DEC;
    endrule;

    rule "core done"
      blks[b].ph = B_DEC
    ==>
    begin
      recv_wb_req(b);
      if jobs[jof(b)].aborted then
        release(b);
      else
        if !e then jobs[jof(b)].pass := false; endif;
        if jobs[jof(b)].lay != L2S & e then
          blks[b].ph := B_CANQ;
        else
          blks[b].ph := B_WBQ;
        endif;
      endif;
    endrule;

    rule "B response"
      g_bresp(b) & (e -> faults > 0)
    ==>
    var x: cell_t; j: job_t;
    begin
      j := jof(b);
      x := cellk(b, blks[b].acks);
      recv_b(b, x);
      mem[x].busy := false;
      if e then
        faults := faults - 1;
        dist[j] := true;
        owes[j] := true;
        blks[b].err := true;
      endif;
      blks[b].acks := blks[b].acks + 1;
      if blks[b].acks = ncells(jobs[j].lay) then
        alias s: slots[jobs[j].slot]; lw: last[jobs[j].slot][rof(b)] do
          if jobs[j].gen = s.gen then
            if blks[b].err then
              make_invalid(jobs[j].slot);
            elsif s.st != S_INVALID then
              s.bm[rof(b)] := true;
            endif;
          else
            cover "R2 stale write-back retires after a younger generation" true;
          endif;
          if blks[b].err then
            lw.kind := W_NONE;
            undefine lw.tb;
            undefine lw.lay;
          else
            lw.kind := W_OK;
            lw.tb := jobs[j].tb;
            lw.lay := jobs[j].lay;
            for y: cell_t do
              if in_region(b, y) then
                assert mem[y].wid = b "region overwritten before its write-back retired";
                mem[y].ok := true;
              endif;
            endfor;
          endif;
        endalias;
        release(b);
      endif;
    endrule;
  endruleset;


  rule "write burst"
    g_burst(b) | g_wb_start(b)
  ==>
  var x: cell_t;
  begin
    if blks[b].ph = B_WBQ then
      blks[b].ph := B_WB;
      blks[b].beats := 0;
      blks[b].acks := 0;
      blks[b].err := false;
    endif;
    x := cellk(b, blks[b].beats);
    assert !mem[x].busy "two write bursts to one cell in flight";
    assert !(mem[x].written & mem[x].wid > b) "write-backs of one region out of dispatch order";
    assert forall c: blk_t do blks[c].ph = B_RD -> !in_region(c, x) endforall
      "write burst into a region being read";
    mem[x].written := true;
    mem[x].wslot := jobs[jof(b)].slot;
    mem[x].wtb := jobs[jof(b)].tb;
    mem[x].wr := rof(b);
    mem[x].wlay := jobs[jof(b)].lay;
    mem[x].wid := b;
    mem[x].ok := false;
    mem[x].busy := true;
    blks[b].beats := blks[b].beats + 1;
  endrule;

  rule "cancel"
    g_cancel(b)
  ==>
  var j: job_t;
  begin
    j := jof(b);
    alias s: slots[jobs[j].slot]; lw: last[jobs[j].slot][rof(b)] do
      if jobs[j].gen = s.gen then
        s.bm[rof(b)] := false;
      endif;
      lw.kind := W_CANCEL;
      undefine lw.tb;
      undefine lw.lay;
    endalias;
    release(b);
  endrule;
endruleset;

ruleset j: job_t do
  rule "job end"
    g_jobend(j)
  ==>
  begin
    recv_jobend(j);
    alias job: jobs[j]; s: slots[jobs[j].slot] do
      if job.genok & job.gen = s.gen & s.st != S_INVALID then
        if job.pass & !job.aborted then s.st := S_DONE; else s.st := S_HELD; endif;
      endif;
      -- an abort still waiting for write bursts takes effect here
      if job.abort_pend then
        cover "abort takes effect at the job end" true;
        invalid_at_gen(j);
        job.abort_pend := false;
      endif;
      cover "R4 job end leaves INVALID in place"
        job.genok & job.gen = s.gen & s.st = S_INVALID;
      job.st := J_END;
    endalias;
    tidy_job(j);
  endrule;

  rule "abort"
    jobs[j].st = J_RUN & faults > 0
  ==>
  begin
    faults := faults - 1;
    jobs[j].aborted := true;
    jobs[j].abort_pend := true;
    dist[j] := true;
    owes[j] := true;
    mark_younger_hit(j);
    for r: r_t do
      if blks[2*j+r].ph = B_WBQ | blks[2*j+r].ph = B_CANQ then release(2*j+r); endif;
    endfor;
  endrule;

  rule "abort takes effect"
    g_abort_resolve(j)
  ==>
  begin
    invalid_at_gen(j);
    jobs[j].abort_pend := false;
    tidy_job(j);
  endrule;
endruleset;

ruleset s: slot_t do
  rule "slot clear"
    faults > 0
  ==>
  begin
    faults := faults - 1;
    assert slots[s].gen < GMAX "generation overflow";
    slots[s].gen := slots[s].gen + 1;
    make_invalid(s);
    slots[s].st := S_EMPTY;
    for i: job_t do
      if jobs[i].st = J_END | jobs[i].st = J_LOST then
        if jobs[i].slot = s then dist[i] := true; endif;
      elsif jobs[i].st = J_RUN then
        if jobs[i].slot = s & jobs[i].genok then dist[i] := true; endif;
      endif;
    endfor;
    cover "slot clear while a job waits for its generation"
      exists i: job_t do jobs[i].st = J_RUN & jobs[i].slot = s & !jobs[i].genok endexists;
  endrule;
endruleset;

rule "reset"
  faults > 0
==>
begin
  faults := faults - 1;
  was_reset := true;
  for j: job_t do
    owes[j] := false;
    if jobs[j].st = J_RUN then
      jobs[j].st := J_LOST;
      undefine jobs[j].pass;
      undefine jobs[j].restarted;
    endif;
    jobs[j].abort_pend := false;
  endfor;
  for b: blk_t do
    if blks[b].ph != B_NONE then
      undefine blks[b];
      blks[b].ph := B_FIN;
    endif;
  endfor;
  for x: cell_t do
    if mem[x].busy then
      mem[x].busy := false;
      mem[x].ok := false;
    endif;
  endfor;
  for s: slot_t do
    slots[s].gen := 0;
    make_invalid(s);
  endfor;
  nfree := NBUF;
  for j: job_t do tidy_job(j); endfor;
endrule;

rule "quiescent"
  quiescent()
==>
begin
  assert nfree = NBUF "buffer not released";
  assert forall x: cell_t do !mem[x].busy endforall "write burst never answered";
  assert forall j: job_t do
    (owes[j] & jobs[j].st = J_END) ->
      (jobs[j].genok -> (jobs[j].gen != slots[jobs[j].slot].gen |
                         slots[jobs[j].slot].st = S_INVALID))
  endforall "error or abort left the slot valid at the job's generation";
endrule;
