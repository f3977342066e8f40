-- Playout writer and reader pipelines cycle by cycle on the banked RAM

const
  P      : 12;   -- positions modulo P
  HALF   : 6;
  D      : 3;    -- window, slots of half a word, ring of two words
  NBF    : 2;    -- basic frames per packet
  GRID   : 1;
  FOREIGN: 12;   -- value of the half word after the ring end
  JUNK   : 13;   -- value of a half word never written
  QMAX   : 2;    -- reader read queue
  FMAX   : 2;    -- writer write queue
  NCAND  : 2;    -- packets offered around the window

type
  pos_t  : 0..P-1;
  val_t  : 0..JUNK;
  slot_t : 0..D-1;
  lap_t  : 0..3;
  word_t : 0..1;
  half_t : 0..1;
  hw_t   : 0..3;
  word_v : array [half_t] of val_t;
  dst_t  : enum { D_IDLE, D_SNAP, D_DEC, D_VRD, D_WAIT };
  sst_t  : enum { S_IDLE, S_HEAD, S_STREAM, S_END };
  job_t  : record
             e   : pos_t;
             s   : slot_t;
             hit : boolean;
           end;
  wr_t   : record
             w    : word_t;
             v    : word_v;
             done : boolean;   -- written ahead of the oldest entry
             tag  : 0..1;      -- run that pushed it
           end;
  pk_t   : record
             q    : pos_t;
             s0   : slot_t;
             l0   : lap_t;
             last : 0..1;      -- last run index
           end;

var
  -- MEMORIES
  ram     : array [word_t] of word_v;
  vld     : array [slot_t] of boolean;
  vlap    : array [slot_t] of lap_t;
  held    : array [slot_t] of boolean; -- ghost: accepted and not yet taken
  hlap    : array [slot_t] of lap_t;

  -- READER
  f       : pos_t;
  sf      : slot_t;
  lf      : lap_t;
  r0_v    : boolean;                   -- accepted, updates f
  r0_e    : pos_t;
  r1_v    : boolean;                   -- validity read
  r1_j    : job_t;
  r1_l    : lap_t;
  r2_v    : boolean;                   -- validity result, invalidate
  r2_j    : job_t;
  r2_l    : lap_t;
  rq      : array [0..QMAX-1] of job_t;
  rq_n    : 0..QMAX;
  nx      : pos_t;                     -- next position the scatter asks for

  -- WRITER DECISION
  dst     : dst_t;
  dp      : pk_t;
  dwf     : pos_t;                     -- snapshot of the reader
  dwsf    : slot_t;
  dwlf    : lap_t;

  -- WRITER STREAM
  sst     : sst_t;
  sp      : pk_t;
  srun    : 0..1;
  shw0    : hw_t;                      -- half words of the run
  shw1    : hw_t;
  spos    : pos_t;                     -- position of the run's first slot
  slap    : lap_t;
  shead   : word_v;                    -- old words for the partial edges
  stail   : word_v;
  sneed_h : boolean;                   -- head edge still to fetch
  sneed_t : boolean;                   -- tail edge still to fetch
  sk      : 0..2;                      -- words pushed in the run
  scom    : 0..2;                      -- words of the run written in order
  stag    : 0..1;
  sinc    : boolean;                   -- the run has been taken by close

  -- WRITER CLOSE
  cbusy   : boolean;
  cp      : pk_t;
  chw0    : hw_t;
  chw1    : hw_t;
  clap    : lap_t;
  ccom    : 0..2;
  cvs     : hw_t;                      -- next slot to set valid
  ctag    : 0..1;

  -- WRITE QUEUE
  fifo    : array [0..FMAX-1] of wr_t;
  fifo_n  : 0..FMAX;
  starve  : array [word_t] of 0..2;

-- FUNCTIONS
function sub(a : pos_t; b : pos_t) : pos_t;
begin
  return (a + P - b) % P;
end;

function sdiff(a : pos_t; b : pos_t) : -HALF..HALF;
var d : pos_t;
begin
  d := sub(a, b);
  if d > HALF then return d - P; else return d; endif;
end;

function word_of(hw : hw_t) : word_t;
begin
  return hw / 2;
end;

function inflight() : 0..4;
var n : 0..4;
begin
  n := rq_n;
  if r0_v then n := n + 1; endif;
  if r1_v then n := n + 1; endif;
  if r2_v then n := n + 1; endif;
  return n;
end;

-- A slot holds data the reader still has to play
function owed(s : slot_t) : boolean;
begin
  if vld[s] & ((vlap[s] = lf & s > sf) | (vlap[s] = (lf + 1) % 4 & s <= sf)) then
    return true;
  endif;
  if r1_v & r1_j.s = s & vld[s] & vlap[s] = r1_l then return true; endif;
  if r2_v & r2_j.s = s & r2_j.hit then return true; endif;
  for k : 0..QMAX-1 do
    if k < rq_n & rq[k].s = s & rq[k].hit then return true; endif;
  endfor;
  return false;
end;

-- First slot of x among the slots that accepted packet y sets valid
function covers(y : pk_t; s : slot_t; l : lap_t) : boolean;
begin
  if l = y.l0 & s >= y.s0 & s - y.s0 < NBF then return true; endif;
  if l = (y.l0 + 1) % 4 & s + D - y.s0 < NBF then return true; endif;
  return false;
end;

-- The merged word k of the current run
function merged(k : 0..1) : word_v;
var
  w  : word_t;
  v  : word_v;
  hw : 0..3;
begin
  w := word_of(shw0) + k;
  for h : half_t do
    hw := 2 * w + h;
    if hw >= shw0 & hw <= shw1 then
      v[h] := (spos + hw - shw0) % P;
    elsif w = word_of(shw0) & shw0 % 2 = 1 then
      v[h] := shead[h];
    else
      v[h] := stail[h];
    endif;
  endfor;
  return v;
end;

procedure start_run(r : 0..1);
begin
  srun := r;
  if r = 0 then
    shw0 := sp.s0;
    if sp.s0 + NBF - 1 >= D then shw1 := D - 1; else shw1 := sp.s0 + NBF - 1; endif;
    spos := sp.q;
    slap := sp.l0;
  else
    shw0 := 0;
    shw1 := sp.s0 + NBF - 1 - D;
    spos := (sp.q + D - sp.s0) % P;
    slap := (sp.l0 + 1) % 4;
  endif;
  sneed_h := shw0 % 2 = 1;
  sneed_t := shw1 % 2 = 0 & !(shw0 % 2 = 1 & word_of(shw0) = word_of(shw1));
  undefine shead;
  undefine stail;
  sk := 0;
  scom := 0;
  stag := (stag + 1) % 2;
  sinc := false;
  if sneed_h | sneed_t then sst := S_HEAD; else sst := S_STREAM; endif;
end;

procedure stream_done();
begin
  sst := S_IDLE;
  undefine sp; undefine srun; undefine shw0; undefine shw1; undefine spos;
  undefine slap; undefine shead; undefine stail;
  sneed_h := false; sneed_t := false;
  sk := 0; scom := 0; sinc := false;
end;

procedure decision_done();
begin
  dst := D_IDLE;
  undefine dp; undefine dwf; undefine dwsf; undefine dwlf;
end;

procedure close_done();
begin
  cbusy := false;
  undefine cp; undefine chw0; undefine chw1; undefine clap; undefine cvs;
  ccom := 0;
end;

-- ONE CLOCK CYCLE
-- req: the scatter asks for the next position
-- oth: another flow's read takes the issue slot on bank oth - 1
-- pk:  the staging buffer offers candidate packet pk - 1
ruleset req : boolean; oth : 0..2; pk : 0..NCAND do
rule "clock"
  (req -> inflight() < QMAX) &
  -- a packet is written within 2D basic frames of its snapshot
  (req & sst != S_IDLE -> sub(nx, sp.q) <= D) &
  (req & cbusy -> sub(nx, cp.q) <= D) &
  (req & (dst = D_VRD | dst = D_WAIT) -> sub(nx, dwf) <= 2 * D) &
  (pk > 0 -> dst = D_IDLE)
==>
var
  s  : slot_t; l : lap_t;
  rd_bank   : 0..2;     -- bank of the reader issue, 0 none
  rd_issue  : boolean;
  busy      : array [word_t] of boolean;  -- bank taken by the writer
  wr_w      : array [0..1] of boolean;    -- queue candidate written
  want      : 0..2;
  ok        : boolean;
  vrd_rd    : boolean;  -- reader reads validity this cycle
  vwr_rd    : boolean;  -- reader writes validity this cycle
  hit       : boolean;
  g         : pos_t;
  d         : -HALF..HALF;
  j         : job_t;
  ew        : word_t;
  fw        : boolean;
  fv        : word_v;
  npop      : 0..2;
  old_ram   : array [word_t] of word_v;
  old_vld   : array [slot_t] of boolean;
  old_vlap  : array [slot_t] of lap_t;
  old_owed  : array [slot_t] of boolean;
  hw        : 0..3;
  cw        : wr_t;
  s_was     : sst_t;
  edge_head : boolean;
begin
  old_ram := ram;
  old_vld := vld;
  old_vlap := vlap;
  for k : slot_t do old_owed[k] := owed(k); endfor;
  s_was := sst;

  -- READER ISSUE CANDIDATE
  rd_bank := 0;
  rd_issue := false;
  if rq_n > 0 & rq[0].hit then
    rd_bank := word_of(rq[0].s) + 1;
    rd_issue := true;
  elsif oth > 0 then
    rd_bank := oth;
  endif;

  -- WRITER BANK REQUESTS: queue writes first, then the edge read
  for b : word_t do busy[b] := false; endfor;
  for c : 0..1 do wr_w[c] := false; endfor;
  for c : 0..1 do
    if c < fifo_n & !fifo[c].done & (c = 0 | fifo[1].w != fifo[0].w) then
      want := fifo[c].w + 1;
      ok := false;
      if want != rd_bank then
        ok := true;
      elsif starve[fifo[c].w] = 2 then
        -- bounded stall: the writer takes the bank and the reader waits
        ok := true;
        rd_bank := 0;
        rd_issue := false;
      else
        starve[fifo[c].w] := starve[fifo[c].w] + 1;
      endif;
      if ok then
        starve[fifo[c].w] := 0;
        busy[fifo[c].w] := true;
        wr_w[c] := true;
      endif;
    endif;
  endfor;

  -- EDGE READ: forwarded from the youngest queue entry, else from the RAM
  if s_was = S_HEAD & (sneed_h | sneed_t) then
    edge_head := sneed_h;
    if edge_head then ew := word_of(shw0); else ew := word_of(shw1); endif;
    fw := false;
    for k : 0..FMAX-1 do
      if k < fifo_n & fifo[k].w = ew then
        fw := true;
        fv := fifo[k].v;
      endif;
    endfor;
    ok := false;
    if fw then
      ok := true;
    elsif !busy[ew] then
      if ew + 1 != rd_bank then
        ok := true;
        starve[ew] := 0;
      elsif starve[ew] = 2 then
        ok := true;
        starve[ew] := 0;
        rd_bank := 0;
        rd_issue := false;
      else
        starve[ew] := starve[ew] + 1;
      endif;
      fv := old_ram[ew];
    endif;
    if ok then
      if edge_head then
        shead := fv;
        if word_of(shw0) = word_of(shw1) then stail := fv; endif;
        sneed_h := false;
      else
        stail := fv;
        sneed_t := false;
      endif;
    endif;
  endif;

  -- READER ISSUE AND MISS
  if rq_n > 0 & (rd_issue | !rq[0].hit) then
    j := rq[0];
    if j.hit then
      assert old_ram[word_of(j.s)][j.s % 2] = j.e "stale or misplaced data played";
    endif;
    for k : 0..QMAX-2 do rq[k] := rq[k + 1]; endfor;
    undefine rq[QMAX - 1];
    rq_n := rq_n - 1;
  endif;

  -- QUEUE WRITES
  for c : 0..1 do
    if wr_w[c] then
      cw := fifo[c];
      for h : half_t do
        hw := 2 * cw.w + h;
        if hw < D then
          if old_owed[hw] then
            assert cw.v[h] = old_ram[cw.w][h] "write changed a valid slot";
          endif;
        else
          assert cw.v[h] = FOREIGN "write outside the ring";
        endif;
      endfor;
      ram[cw.w] := cw.v;
      fifo[c].done := true;
    endif;
  endfor;

  -- IN-ORDER RETIRE, committed words per run
  npop := 0;
  while fifo_n > 0 & fifo[0].done & npop < 2 do
    if cbusy & fifo[0].tag = ctag then
      ccom := ccom + 1;
    else
      scom := scom + 1;
    endif;
    for k : 0..FMAX-2 do fifo[k] := fifo[k + 1]; endfor;
    undefine fifo[FMAX - 1];
    fifo_n := fifo_n - 1;
    npop := npop + 1;
  endwhile;

  -- VALIDITY PORTS
  vrd_rd := r1_v;
  vwr_rd := r2_v;

  -- DECISION
  if dst = D_IDLE & pk > 0 then
    -- first grid position at or after f - 1
    g := (nx + P - 2) % P;
    while (g + P - GRID) % NBF != 0 do g := (g + 1) % P; endwhile;
    dp.q := (g + (pk - 1) * NBF) % P;
    dst := D_SNAP;
  elsif dst = D_SNAP then
    dwf := f;
    dwsf := sf;
    dwlf := lf;
    dst := D_DEC;
  elsif dst = D_DEC then
    d := sdiff(dp.q, dwf);
    if d < 1 | d > D - NBF then
      -- late or early, counted once
      decision_done();
    else
      if dwsf + d >= D then
        dp.s0 := dwsf + d - D;
        dp.l0 := (dwlf + 1) % 4;
      else
        dp.s0 := dwsf + d;
        dp.l0 := dwlf;
      endif;
      if dp.s0 + NBF > D then dp.last := 1; else dp.last := 0; endif;
      dst := D_VRD;
    endif;
  elsif dst = D_VRD then
    if !vrd_rd then
      hit := old_vld[dp.s0] & old_vlap[dp.s0] = dp.l0;
      if s_was != S_IDLE & covers(sp, dp.s0, dp.l0) then hit := true; endif;
      if cbusy & covers(cp, dp.s0, dp.l0) then hit := true; endif;
      if hit then
        -- duplicate, counted once
        decision_done();
      else
        assert !(held[dp.s0] & hlap[dp.s0] = dp.l0) "accepted a held slot";
        for k : 0..NBF-1 do
          s := (dp.s0 + k) % D;
          if dp.s0 + k >= D then l := (dp.l0 + 1) % 4; else l := dp.l0; endif;
          -- a position the reader has already taken is not held
          if sdiff((dp.q + k) % P, f) > 0 then
            held[s] := true;
            hlap[s] := l;
          endif;
        endfor;
        dst := D_WAIT;
      endif;
    endif;
  endif;

  -- CLOSE: slots valid once their words are written, in run order
  if cbusy then
    if !vwr_rd & cvs <= chw1 & word_of(cvs) - word_of(chw0) < ccom then
      vld[cvs] := true;
      vlap[cvs] := clap;
      if cvs = chw1 then
        close_done();
      else
        cvs := cvs + 1;
      endif;
    endif;
  elsif s_was != S_IDLE & !sinc then
    cbusy := true;
    cp := sp;
    chw0 := shw0;
    chw1 := shw1;
    clap := slap;
    cvs := shw0;
    ccom := scom;
    ctag := stag;
    sinc := true;
  endif;

  -- READER STAGE 2: invalidate, queue
  if r2_v then
    vld[r2_j.s] := false;
    undefine vlap[r2_j.s];
    rq[rq_n] := r2_j;
    rq_n := rq_n + 1;
    r2_v := false;
    undefine r2_j;
    undefine r2_l;
  endif;

  -- READER STAGE 1: validity read
  if r1_v then
    r2_v := true;
    r2_j := r1_j;
    r2_j.hit := old_vld[r1_j.s] & old_vlap[r1_j.s] = r1_l;
    r2_l := r1_l;
    r1_v := false;
    undefine r1_j;
    undefine r1_l;
  endif;

  -- READER STAGE 0: position update, held until the older position has issued
  if r0_v & !r1_v & !r2_v & rq_n = 0 then
    assert r0_e = (f + 1) % P "reader skipped a position";
    if sf = D - 1 then s := 0; l := (lf + 1) % 4; else s := sf + 1; l := lf; endif;
    f := r0_e;
    sf := s;
    lf := l;
    if held[s] & hlap[s] = l then
      held[s] := false;
      undefine hlap[s];
    endif;
    r1_v := true;
    r1_j.e := r0_e;
    r1_j.s := s;
    r1_j.hit := false;
    r1_l := l;
    r0_v := false;
    undefine r0_e;
  endif;
  if req & !r0_v then
    r0_v := true;
    r0_e := nx;
    nx := (nx + 1) % P;
  endif;

  -- STREAM
  if s_was = S_HEAD & !sneed_h & !sneed_t then
    -- edge data registered, stream from the next cycle
    sst := S_STREAM;
  elsif s_was = S_STREAM then
    if fifo_n < FMAX then
      fifo[fifo_n].w := word_of(shw0) + sk;
      fifo[fifo_n].v := merged(sk);
      fifo[fifo_n].done := false;
      fifo[fifo_n].tag := stag;
      fifo_n := fifo_n + 1;
      sk := sk + 1;
      if sk > word_of(shw1) - word_of(shw0) then sst := S_END; endif;
    endif;
  elsif s_was = S_END & sinc then
    if srun < sp.last then
      start_run(1);
    else
      stream_done();
    endif;
  elsif s_was = S_IDLE & dst = D_WAIT then
    sp := dp;
    decision_done();
    start_run(0);
  endif;
end;
end;

startstate
begin
  for w : word_t do
    for h : half_t do
      ram[w][h] := JUNK;
    endfor;
    starve[w] := 0;
  endfor;
  ram[1][1] := FOREIGN;
  for s : slot_t do
    vld[s] := false;
    undefine vlap[s];
    held[s] := false;
    undefine hlap[s];
  endfor;
  f := 0;
  sf := 0;
  lf := 0;
  nx := 1;
  r0_v := false; r1_v := false; r2_v := false;
  undefine r0_e; undefine r1_j; undefine r1_l; undefine r2_j; undefine r2_l;
  for k : 0..QMAX-1 do undefine rq[k]; endfor;
  rq_n := 0;
  for k : 0..FMAX-1 do undefine fifo[k]; endfor;
  fifo_n := 0;
  stag := 0;
  ctag := 0;
  decision_done();
  stream_done();
  close_done();
end;

invariant "foreign half word kept"
  ram[1][1] = FOREIGN;

liveness "writer finishes every packet"
  dst = D_IDLE & sst = S_IDLE & !cbusy;

liveness "reader answers every request"
  !r0_v & !r1_v & !r2_v & rq_n = 0;
