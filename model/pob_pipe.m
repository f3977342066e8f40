-- Playout writer and reader pipelines cycle by cycle on the banked RAM

const
  P      : 16;   -- positions modulo P
  HALF   : 8;
  D      : 3;    -- window, slots of half a word, ring of two words
  NBF    : 2;    -- basic frames per packet
  GRID   : 1;
  FOREIGN: 16;   -- value of the half word after the ring end
  JUNK   : 17;   -- value of a half word never written
  QMAX   : 2;    -- reader read queue
  FMAX   : 2;    -- writer write FIFO
  NCAND  : 3;    -- packets offered around the window

type
  pos_t  : 0..P-1;
  val_t  : 0..JUNK;
  slot_t : 0..D-1;
  lap_t  : 0..3;
  word_t : 0..1;
  half_t : 0..1;
  hw_t   : 0..3;
  word_v : array [half_t] of val_t;
  wst_t  : enum { W_IDLE, W_SNAP, W_DEC, W_VRD, W_VRES, W_HEAD, W_HDATA,
                  W_STREAM, W_DRAIN };
  job_t  : record
             e   : pos_t;
             s   : slot_t;
             hit : boolean;
           end;
  wr_t   : record
             w   : word_t;
             v   : word_v;
           end;

var
  -- MEMORIES
  ram     : array [word_t] of word_v;
  vld     : array [slot_t] of boolean;
  vlap    : array [slot_t] of lap_t;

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

  -- WRITER
  wst     : wst_t;
  wq      : pos_t;                     -- packet position
  wf      : pos_t;                     -- snapshot of the reader
  wsf     : slot_t;
  wlf     : lap_t;
  ws0     : slot_t;
  wl0     : lap_t;
  wrun    : 0..1;
  wlast   : 0..1;                      -- last run index
  whw0    : hw_t;                      -- half words of the run
  whw1    : hw_t;
  wpos    : pos_t;                     -- position of the run's first slot
  wlap    : lap_t;
  whead   : word_v;                    -- old words for the partial edges
  wtail   : word_v;
  wrd_n   : 0..2;                      -- edge reads still to issue
  wk      : 0..2;                      -- words pushed in the run
  wcom    : 0..2;                      -- words committed in the run
  wvs     : hw_t;                      -- next slot to validate
  fifo    : array [0..FMAX-1] of wr_t;
  fifo_n  : 0..FMAX;
  starve  : 0..2;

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

function edge_reads(a : hw_t; b : hw_t) : 0..2;
var n : 0..2;
begin
  n := 0;
  if a % 2 = 1 then n := n + 1; endif;
  if b % 2 = 0 & !(a % 2 = 1 & word_of(a) = word_of(b)) then n := n + 1; endif;
  return n;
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

-- The merged word k of the current run
function merged(k : 0..1) : word_v;
var
  w  : word_t;
  v  : word_v;
  hw : 0..3;
begin
  w := word_of(whw0) + k;
  for h : half_t do
    hw := 2 * w + h;
    if hw >= whw0 & hw <= whw1 then
      v[h] := (wpos + hw - whw0) % P;
    elsif w = word_of(whw0) & whw0 % 2 = 1 then
      v[h] := whead[h];
    else
      v[h] := wtail[h];
    endif;
  endfor;
  return v;
end;

procedure start_run(r : 0..1);
var s : slot_t;
begin
  wrun := r;
  if r = 0 then
    whw0 := ws0;
    if ws0 + NBF - 1 >= D then whw1 := D - 1; else whw1 := ws0 + NBF - 1; endif;
    wpos := wq;
    wlap := wl0;
  else
    whw0 := 0;
    whw1 := ws0 + NBF - 1 - D;
    wpos := (wq + D - ws0) % P;
    wlap := (wl0 + 1) % 4;
  endif;
  wrd_n := edge_reads(whw0, whw1);
  undefine whead;
  undefine wtail;
  wk := 0;
  wcom := 0;
  wvs := whw0;
  if wrd_n = 0 then wst := W_STREAM; else wst := W_HEAD; endif;
end;

procedure writer_done();
begin
  wst := W_IDLE;
  undefine wq; undefine wf; undefine wsf; undefine wlf;
  undefine ws0; undefine wl0; undefine wrun; undefine wlast;
  undefine whw0; undefine whw1; undefine wpos; undefine wlap;
  undefine whead; undefine wtail; undefine wrd_n;
  wk := 0; wcom := 0; undefine wvs;
end;

-- ONE CLOCK CYCLE
-- req: the scatter asks for the next position
-- oth: another flow's read takes the issue slot on bank oth - 1
-- pk:  the staging buffer offers candidate packet pk - 1
ruleset req : boolean; oth : 0..2; pk : 0..NCAND do
rule "clock"
  (req -> inflight() < QMAX) &
  -- a packet is written within 2D basic frames of its snapshot
  (req & wst != W_IDLE & wst != W_SNAP -> sub(nx, wf) <= 2 * D) &
  (pk > 0 -> wst = W_IDLE)
==>
var
  -- next state of the reader's position
  nf : pos_t; nsf : slot_t; nlf : lap_t;
  s  : slot_t; l : lap_t;
  -- arbitration
  rd_bank   : 0..2;     -- bank of the reader issue, 0 none
  rd_issue  : boolean;
  wr_bank   : 0..2;     -- bank the writer wants, 0 none
  wr_grant  : boolean;
  vrd_rd    : boolean;  -- reader reads validity this cycle
  vwr_rd    : boolean;  -- reader writes validity this cycle
  hit       : boolean;
  g         : pos_t;
  q         : pos_t;
  d         : -HALF..HALF;
  j         : job_t;
  i         : 0..QMAX;
  old_ram   : array [word_t] of word_v;
  old_vld   : array [slot_t] of boolean;
  old_vlap  : array [slot_t] of lap_t;
  old_owed  : array [slot_t] of boolean;
  hw        : 0..3;
  cw        : wr_t;
begin
  old_ram := ram;
  old_vld := vld;
  old_vlap := vlap;
  for k : slot_t do old_owed[k] := owed(k); endfor;

  -- RAM ISSUE ARBITRATION
  rd_bank := 0;
  rd_issue := false;
  if rq_n > 0 & rq[0].hit then
    rd_bank := word_of(rq[0].s) + 1;
    rd_issue := true;
  elsif oth > 0 then
    rd_bank := oth;
  endif;
  wr_bank := 0;
  if wst = W_HEAD & wrd_n > 0 then
    if whw0 % 2 = 1 & wrd_n = edge_reads(whw0, whw1) then
      wr_bank := word_of(whw0) + 1;
    else
      wr_bank := word_of(whw1) + 1;
    endif;
  elsif fifo_n > 0 then
    wr_bank := fifo[0].w + 1;
  endif;
  wr_grant := false;
  if wr_bank > 0 then
    if wr_bank != rd_bank then
      wr_grant := true;
      starve := 0;
    elsif starve = 2 then
      -- bounded stall: the writer takes the bank and the reader waits
      wr_grant := true;
      starve := 0;
      rd_bank := 0;
      rd_issue := false;
    else
      starve := starve + 1;
    endif;
  endif;

  -- READER ISSUE AND MISS
  if rq_n > 0 & (rd_issue | !rq[0].hit) then
    j := rq[0];
    if j.hit then
      -- registered read data of this cycle
      assert old_ram[word_of(j.s)][j.s % 2] = j.e "stale or misplaced data played";
    endif;
    for k : 0..QMAX-2 do rq[k] := rq[k + 1]; endfor;
    undefine rq[QMAX - 1];
    rq_n := rq_n - 1;
  endif;

  -- WRITER RAM OPERATION
  if wr_grant then
    if wst = W_HEAD & wrd_n > 0 then
      -- registered read data, used from the next cycle
      if whw0 % 2 = 1 & wrd_n = edge_reads(whw0, whw1) then
        whead := old_ram[wr_bank - 1];
        if word_of(whw0) = word_of(whw1) then wtail := old_ram[wr_bank - 1]; endif;
      else
        wtail := old_ram[wr_bank - 1];
      endif;
      wrd_n := wrd_n - 1;
    else
      cw := fifo[0];
      -- no write changes the data the reader still has to play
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
      for k : 0..FMAX-2 do fifo[k] := fifo[k + 1]; endfor;
      undefine fifo[FMAX - 1];
      fifo_n := fifo_n - 1;
      wcom := wcom + 1;
    endif;
  endif;

  -- VALIDITY PORTS
  vrd_rd := r1_v;
  vwr_rd := r2_v;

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

  -- WRITER
  if wst = W_IDLE & pk > 0 then
    -- first grid position at or after f - 1
    g := (nx + P - 2) % P;
    while (g + P - GRID) % NBF != 0 do g := (g + 1) % P; endwhile;
    wq := (g + (pk - 1) * NBF) % P;
    wst := W_SNAP;
  elsif wst = W_SNAP then
    wf := f;
    wsf := sf;
    wlf := lf;
    wst := W_DEC;
  elsif wst = W_DEC then
    d := sdiff(wq, wf);
    if d < 1 | d > D - NBF then
      -- late or early, counted once
      writer_done();
    else
      if wsf + d >= D then
        ws0 := wsf + d - D;
        wl0 := (wlf + 1) % 4;
      else
        ws0 := wsf + d;
        wl0 := wlf;
      endif;
      if ws0 + NBF > D then wlast := 1; else wlast := 0; endif;
      wst := W_VRD;
    endif;
  elsif wst = W_VRD then
    if !vrd_rd then
      hit := old_vld[ws0] & old_vlap[ws0] = wl0;
      wst := W_VRES;
      if hit then
        -- duplicate, counted once
        writer_done();
      endif;
    endif;
  elsif wst = W_VRES then
    start_run(0);
  elsif wst = W_HEAD | wst = W_STREAM | wst = W_DRAIN then
    -- stream into the FIFO from the cycle after the edge reads
    if wst = W_HEAD & wrd_n = 0 & !wr_grant then
      wst := W_STREAM;
    endif;
    if wst = W_STREAM & fifo_n < FMAX & wk <= word_of(whw1) - word_of(whw0) then
      fifo[fifo_n].w := word_of(whw0) + wk;
      fifo[fifo_n].v := merged(wk);
      fifo_n := fifo_n + 1;
      wk := wk + 1;
      if wk > word_of(whw1) - word_of(whw0) then wst := W_DRAIN; endif;
    endif;
    -- validity of slots whose words are committed
    if !vwr_rd & wvs <= whw1 & word_of(wvs) - word_of(whw0) < wcom then
      vld[wvs] := true;
      vlap[wvs] := wlap;
      wvs := wvs + 1;
    endif;
    if wst = W_DRAIN & fifo_n = 0 & wvs > whw1 then
      if wrun < wlast then
        start_run(1);
      else
        writer_done();
      endif;
    endif;
  endif;
end;
end;

startstate
begin
  for w : word_t do
    for h : half_t do
      ram[w][h] := JUNK;
    endfor;
  endfor;
  ram[1][1] := FOREIGN;
  for s : slot_t do
    vld[s] := false;
    undefine vlap[s];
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
  starve := 0;
  writer_done();
end;

invariant "foreign half word kept"
  ram[1][1] = FOREIGN;

liveness "writer finishes every packet"
  wst = W_IDLE;

liveness "reader answers every request"
  !r0_v & !r1_v & !r2_v & rq_n = 0;
