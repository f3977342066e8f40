-- Playout buffer messages of one AxC flow: window, lap-tagged validity, banks

const
  P      : 16;   -- positions modulo P, above four laps of D
  HALF   : 8;
  D      : 3;    -- window in basic frames
  NBF    : 2;    -- basic frames per packet
  GRID   : 1;    -- first position of the packet grid
  HPOS   : 4;    -- activation position of a commit, off the packet grid
  NETMAX : 2;    -- packets in flight
  AHEAD  : 1;    -- the sender may run this far past the window
  BEHIND : 3;    -- oldest packet age the network keeps

type
  pos_t  : 0..P-1;
  slot_t : 0..D-1;
  lap_t  : 0..3;
  bank_t : 0..1;
  off_t  : 0..NBF-1;
  net_t  : 0..NETMAX-1;

var
  f       : pos_t;                              -- furthest fetched position
  sf      : slot_t;                             -- its slot
  lf      : lap_t;                              -- its lap
  vld     : array [slot_t] of boolean;
  vlap    : array [slot_t] of lap_t;
  data    : array [bank_t] of array [slot_t] of pos_t;
  net     : array [net_t] of pos_t;            -- undefined when empty
  snd     : pos_t;                              -- next packet the source sends
  busy    : boolean;
  act     : bank_t;
  acc     : array [pos_t] of boolean;           -- accepted and not yet played

-- MODULAR POSITIONS
function sub(a : pos_t; b : pos_t) : pos_t;
begin
  return (a + P - b) % P;
end;

function sdiff(a : pos_t; b : pos_t) : -HALF..HALF;
var d : pos_t;
begin
  d := sub(a, b);
  if d > HALF then
    return d - P;
  else
    return d;
  endif;
end;

function bank_of(p : pos_t) : bank_t;
begin
  if busy & sub(p, HPOS) < HALF then
    return 1 - act;
  else
    return act;
  endif;
end;

-- SOURCE AND NETWORK
ruleset i : net_t do
  rule "send"
    isundefined(net[i]) &
    sdiff((snd + NBF - 1) % P, f) <= D - 1 + AHEAD
  ==>
  begin
    net[i] := snd;
    snd := (snd + NBF) % P;
  end;
end;

rule "source skips a packet"
  sdiff((snd + NBF - 1) % P, f) <= D - 1 + AHEAD
==>
begin
  snd := (snd + NBF) % P;
end;

ruleset i : net_t; j : net_t do
  rule "network loses"
    i = j & !isundefined(net[i])
  ==>
  begin
    undefine net[i];
  end;

  rule "network duplicates"
    !isundefined(net[i]) & isundefined(net[j])
  ==>
  begin
    net[j] := net[i];
  end;
end;

-- WRITER
ruleset i : net_t do
  rule "writer takes a packet"
    !isundefined(net[i])
  ==>
  var
    q     : pos_t;
    d     : -HALF..HALF;
    s     : 0..2*D;
    l     : lap_t;
    p     : pos_t;
    bw    : bank_t;
  begin
    q := net[i];
    undefine net[i];
    d := sdiff(q, f);
    if d < 1 then
      -- late, counted once
      assert !acc[q] "late packet still owed to the reader";
    elsif d > D - NBF then
      -- early, counted once
      assert sdiff(q, f) > D - NBF "early packet inside the window";
    else
      s := sf + d;
      l := lf;
      if s >= D then
        s := s - D;
        l := (l + 1) % 4;
      endif;
      if vld[s] & vlap[s] = l then
        -- duplicate, counted once
        assert acc[q] "duplicate of nothing accepted";
      else
        bw := bank_of(q);
        for k : off_t do
          p := (q + k) % P;
          -- only slots of the packet's own bank become valid
          if bank_of(p) = bw then
            assert !acc[p] "position written twice";
            data[bw][s] := p;
            vld[s] := true;
            vlap[s] := l;
            acc[p] := true;
          endif;
          if s = D - 1 then
            s := 0;
            l := (l + 1) % 4;
          else
            s := s + 1;
          endif;
        endfor;
      endif;
    endif;
  end;
end;

-- READER
rule "reader fetches the next position"
  -- the environment keeps differences inside half of P
  forall i : net_t do
    isundefined(net[i]) | sdiff(net[i], (f + 1) % P) > -BEHIND
  endforall &
  sdiff(snd, (f + 1) % P) > -BEHIND &
  -- a commit completes long before positions wrap
  !(busy & sub((f + 1) % P, HPOS) >= 2 & sub((f + 1) % P, HPOS) < HALF)
==>
var
  e  : pos_t;
  s  : slot_t;
  l  : lap_t;
  br : bank_t;
begin
  e := (f + 1) % P;
  if sf = D - 1 then
    s := 0;
    l := (lf + 1) % 4;
  else
    s := sf + 1;
    l := lf;
  endif;
  br := bank_of(e);
  if vld[s] & vlap[s] = l then
    assert !isundefined(data[br][s]) "valid slot without data";
    assert data[br][s] = e "stale or misplaced data played";
    assert acc[e] "played a position never accepted";
  else
    -- zero fill, counted lost once
    assert !acc[e] "accepted position not played";
  endif;
  vld[s] := false;
  undefine vlap[s];
  undefine data[0][s];
  undefine data[1][s];
  acc[e] := false;
  f := e;
  sf := s;
  lf := l;
end;

-- CONFIGURATION
rule "commit with activation ahead"
  !busy &
  sdiff(HPOS, f) > D + AHEAD &
  sdiff(HPOS, f) < HALF &
  sdiff(HPOS, snd) > 0
==>
begin
  busy := true;
end;

rule "commit completes"
  busy & sub(f, HPOS) < HALF
==>
begin
  busy := false;
  act := 1 - act;
end;

startstate
begin
  f := 0;
  sf := 0;
  lf := 0;
  for s : slot_t do
    vld[s] := false;
    undefine vlap[s];
    undefine data[0][s];
    undefine data[1][s];
  endfor;
  for p : pos_t do
    acc[p] := false;
  endfor;
  for i : net_t do
    undefine net[i];
  endfor;
  snd := GRID;
  busy := false;
  act := 0;
end;

invariant "reader state consistent"
  forall s : slot_t do
    vld[s] -> !isundefined(vlap[s])
  endforall;
