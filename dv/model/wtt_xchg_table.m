-- =============================================================================
-- wtt_xchg_table.m : slave exchange table pipeline, cycle by cycle
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SeqCount   : 8;   -- 3-bit marker number, matched modulo SeqCount
  HalfWindow : 4;   -- serial-number compare
  LiveWindow : 3;   -- SYNC n waits until n - 3 and older are gone
  SlotCount  : 2;   -- table, indexed by seq bit 0

  -- Planted faults that must fail: 1 record takes the epoch at publish,
  -- 2 a ready entry can time out, 3 arithmetic reads the entry at done
  -- instead of latching it at start, 4 no epoch check on SYNC stamps
  Mutant     : 0;

type
  SeqT   : 0..SeqCount-1;
  SlotT  : 0..SlotCount-1;
  EpochT : 0..1;
  FifoN  : 0..SlotCount;

  T3T : enum { T3_NONE, T3_WANT, T3_SENT, T3_HAVE };

  -- Each timestamp keeps the sequence number it was taken for (ghost)
  EntryT : record
    valid : boolean;
    ready : boolean;   -- complete, waiting for the arithmetic
    seq   : SeqT;
    t1    : boolean;
    t1ep  : EpochT;
    t1seq : SeqT;
    t2    : boolean;
    t2ep  : EpochT;
    t2seq : SeqT;
    t3    : T3T;
    t3ep  : EpochT;
    t3seq : SeqT;
    t4    : boolean;
    t4ep  : EpochT;
    t4seq : SeqT;
  end;

  -- Snapshot of a ready entry, kept beside its slot index (ghost)
  SnapT : record
    seq : SeqT;
    rep : EpochT;
    lep : EpochT;
  end;

  PendT : record
    valid : boolean;
    seq   : SeqT;
    ep    : EpochT;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  -- master and link
  m_seq   : SeqT;
  m_ep    : EpochT;
  merger  : PendT;      -- SYNC stamp in the merger, local epoch latched
  fu      : PendT;      -- FOLLOW_UP on its way, remote epoch of t1
  resp    : PendT;      -- DELAY_RESP on its way, remote epoch of t4
  txreq   : PendT;      -- DELAY_REQ request held toward the framer
  txsent  : PendT;      -- DELAY_REQ sent, its stamp on its way

  -- engine
  l_ep    : EpochT;
  tbl     : array [SlotT] of EntryT;
  fifo    : array [SlotT] of SlotT;
  fifo_sn : array [SlotT] of SnapT;
  fifo_n  : FifoN;
  busy    : boolean;
  a_slot  : SlotT;      -- used only by the planted read-at-done fault
  a_snap  : SnapT;
  used    : boolean;    -- servo used a record in the last cycle

-- =============================================================================
-- Helpers
-- =============================================================================

function Newer(a : SeqT; b : SeqT) : boolean;
var d : 0..SeqCount-1;
begin
  d := (a + SeqCount - b) % SeqCount;
  return d >= 1 & d < HalfWindow;
end;

function Dist(n : SeqT; k : SeqT) : SeqT;
begin
  return (n + SeqCount - k) % SeqCount;
end;

function OutWin(n : SeqT; k : SeqT) : boolean;
begin
  return Dist(n, k) = 0 | Dist(n, k) >= LiveWindow;
end;

-- The table matches on the marker's 8 bits and judges age modulo 2^8, under
-- the operating condition that the live numbers span fewer than 2^7. Here
-- SYNC n waits until every live number lies in the two numbers before n.
function WrapOk(n : SeqT) : boolean;
begin
  if merger.valid & OutWin(n, merger.seq) then return false; endif;
  if fu.valid & OutWin(n, fu.seq) then return false; endif;
  if resp.valid & OutWin(n, resp.seq) then return false; endif;
  if txreq.valid & OutWin(n, txreq.seq) then return false; endif;
  if txsent.valid & OutWin(n, txsent.seq) then return false; endif;
  for s : SlotT do
    if tbl[s].valid & OutWin(n, tbl[s].seq) then return false; endif;
  endfor;
  if busy & OutWin(n, a_snap.seq) then return false; endif;
  return true;
end;

-- Epochs are 8 bits in the design. Here a step to epoch e waits until no
-- live stamp carries e.
function LocalEpochUsed(e : EpochT) : boolean;
begin
  if merger.valid & merger.ep = e then return true; endif;
  if txsent.valid & txsent.ep = e then return true; endif;
  for s : SlotT do
    if tbl[s].valid then
      if tbl[s].t2 & tbl[s].t2ep = e then return true; endif;
      if tbl[s].t3 = T3_HAVE & tbl[s].t3ep = e then return true; endif;
    endif;
  endfor;
  if busy & a_snap.lep = e then return true; endif;
  return false;
end;

function RemoteEpochUsed(e : EpochT) : boolean;
begin
  if fu.valid & fu.ep = e then return true; endif;
  if resp.valid & resp.ep = e then return true; endif;
  for s : SlotT do
    if tbl[s].valid then
      if tbl[s].t1 & tbl[s].t1ep = e then return true; endif;
      if tbl[s].t4 & tbl[s].t4ep = e then return true; endif;
    endif;
  endfor;
  if busy & a_snap.rep = e then return true; endif;
  return false;
end;

procedure ClearPend(var p : PendT);
begin
  undefine p;
  p.valid := false;
end;

procedure FreeEntry(s : SlotT);
begin
  undefine tbl[s];
  tbl[s].valid := false;
  tbl[s].ready := false;
end;

procedure OpenEntry(s : SlotT; n : SeqT);
begin
  FreeEntry(s);
  tbl[s].valid := true;
  tbl[s].seq   := n;
  tbl[s].t1    := false;
  tbl[s].t2    := false;
  tbl[s].t3    := T3_NONE;
  tbl[s].t4    := false;
end;

procedure FifoPop();
begin
  if fifo_n = 2 then
    fifo[0]    := fifo[1];
    fifo_sn[0] := fifo_sn[1];
  endif;
  undefine fifo[fifo_n - 1];
  undefine fifo_sn[fifo_n - 1];
  fifo_n := fifo_n - 1;
end;

procedure FlushAll();
begin
  for s : SlotT do
    FreeEntry(s);
  endfor;
  undefine fifo;
  undefine fifo_sn;
  fifo_n := 0;
end;

-- A live slot of a newer number blocks, an older one is claimed. A ready
-- slot is never claimed. Returns true if slot s now holds n.
function Claim(s : SlotT; n : SeqT) : boolean;
begin
  if !tbl[s].valid then
    OpenEntry(s, n);
    return true;
  elsif tbl[s].seq = n then
    return !tbl[s].ready;
  elsif tbl[s].ready then
    cover "message meets ready slot" true;
    return false;
  elsif Newer(n, tbl[s].seq) then
    cover "slot claimed by newer number" true;
    OpenEntry(s, n);
    return true;
  else
    return false;
  endif;
end;

-- =============================================================================
-- Master and link
-- =============================================================================

-- SYNC leaves the master. Its marker reaches the merger (stamp latches the
-- local epoch) or is lost, and its FOLLOW_UP follows.
ruleset lost : boolean do
  rule "master sends SYNC"
    !fu.valid & WrapOk(m_seq)
  ==>
  begin
    if lost then
      cover "SYNC marker lost" true;
    elsif merger.valid then
      cover "SYNC dropped, event crossing busy" true;
    else
      merger.valid := true;
      merger.seq   := m_seq;
      merger.ep    := l_ep;
      cover "SYNC marker to merger" true;
    endif;
    fu.valid := true;
    fu.seq   := m_seq;
    fu.ep    := m_ep;
    m_seq := (m_seq + 1) % SeqCount;
  end;
endruleset;

rule "FOLLOW_UP lost"
  fu.valid
==>
begin
  ClearPend(fu);
  cover "FOLLOW_UP lost" true;
end;

rule "DELAY_RESP lost"
  resp.valid
==>
begin
  ClearPend(resp);
  cover "DELAY_RESP lost" true;
end;

rule "master step"
  !RemoteEpochUsed(1 - m_ep)
==>
begin
  m_ep := 1 - m_ep;
  cover "master step" true;
end;

-- Framer takes the request, sends the marker and the master answers it
rule "framer sends DELAY_REQ"
  txreq.valid & !txsent.valid & !resp.valid
==>
begin
  txsent.valid := true;
  txsent.seq   := txreq.seq;
  txsent.ep    := l_ep;
  resp.valid   := true;
  resp.seq     := txreq.seq;
  resp.ep      := m_ep;
  ClearPend(txreq);
  cover "framer sends DELAY_REQ" true;
end;

-- =============================================================================
-- One clk cycle of the engine
-- =============================================================================

-- Order within a cycle, each step seeing the result of the ones before:
--   1 local step, or link loss or role change, flushes the table and the
--     ready queue
--   2 timeout frees one waiting entry
--   3 arithmetic start latches the head ready entry and frees it
--   4 SYNC receive stamp (t2)
--   5 DELAY_REQ transmit stamp (t3)
--   6 framer message (FOLLOW_UP t1 or DELAY_RESP t4)
--   7 entries with all four stamps become ready, epoch mismatch discards
--   8 arithmetic done publishes, servo checks the epoch of this cycle
--   9 next DELAY_REQ request is presented
ruleset fl : 0..2; tmo : 0..SlotCount; st : boolean; ts : boolean;
        msg : 0..2; ad : boolean do
  rule "cycle"
    (fl != 1 | !LocalEpochUsed(1 - l_ep)) &
    (tmo = SlotCount | (tbl[tmo].valid & (!tbl[tmo].ready | Mutant = 2))) &
    (!st | merger.valid) &
    (!ts | txsent.valid) &
    (msg != 1 | fu.valid) &
    (msg != 2 | resp.valid) &
    (!ad | busy)
  ==>
  var s : SlotT;
  var n : SeqT;
  var snap : SnapT;
  var done : boolean;
  begin
    used := false;

    -- 1 flush
    if fl = 1 then
      l_ep := 1 - l_ep;
      FlushAll();
      cover "local step" true;
    elsif fl = 2 then
      FlushAll();
      cover "link loss or role change" true;
    endif;

    -- 2 timeout
    if tmo != SlotCount then
      if tbl[tmo].valid then
        FreeEntry(tmo);
        cover "timeout" true;
      endif;
    endif;

    -- 3 arithmetic start
    if !busy & fifo_n > 0 then
      s := fifo[0];
      assert tbl[s].valid & tbl[s].ready "arithmetic starts on a freed entry";
      assert tbl[s].seq = fifo_sn[0].seq & tbl[s].t1ep = fifo_sn[0].rep &
             tbl[s].t2ep = fifo_sn[0].lep "entry changed while ready";
      busy   := true;
      a_slot := s;
      a_snap := fifo_sn[0];
      FifoPop();
      if Mutant = 3 then
        tbl[s].valid := false;
        tbl[s].ready := false;
      else
        FreeEntry(s);
      endif;
      cover "arithmetic start" true;
    endif;

    -- 4 SYNC receive stamp
    if st then
      n := merger.seq;
      s := n % SlotCount;
      if merger.ep != l_ep & Mutant != 4 then
        cover "SYNC stamp of old epoch dropped" true;
      elsif Claim(s, n) then
        if tbl[s].t2 then
          error "second SYNC stamp for an entry";
        endif;
        tbl[s].t2    := true;
        tbl[s].t2ep  := merger.ep;
        tbl[s].t2seq := n;
        tbl[s].t3    := T3_WANT;
        cover "SYNC stamp stored" true;
        if tbl[s].t1 then
          cover "SYNC stamp after FOLLOW_UP" true;
        endif;
      else
        cover "SYNC stamp dropped" true;
      endif;
      ClearPend(merger);
    endif;

    -- 5 DELAY_REQ transmit stamp
    if ts then
      n := txsent.seq;
      s := n % SlotCount;
      if tbl[s].valid & tbl[s].seq = n & tbl[s].t3 = T3_SENT &
         txsent.ep = l_ep then
        tbl[s].t3    := T3_HAVE;
        tbl[s].t3ep  := txsent.ep;
        tbl[s].t3seq := n;
        cover "DELAY_REQ stamp stored" true;
      else
        cover "DELAY_REQ stamp dropped" true;
      endif;
      ClearPend(txsent);
    endif;

    -- 6 framer message
    if msg = 1 then
      n := fu.seq;
      s := n % SlotCount;
      if Claim(s, n) then
        if tbl[s].t1 then
          error "second FOLLOW_UP for an entry";
        endif;
        tbl[s].t1    := true;
        tbl[s].t1ep  := fu.ep;
        tbl[s].t1seq := n;
        cover "FOLLOW_UP stored" true;
        if !tbl[s].t2 then
          cover "FOLLOW_UP before SYNC stamp" true;
        endif;
      else
        cover "FOLLOW_UP dropped" true;
      endif;
      ClearPend(fu);
    elsif msg = 2 then
      n := resp.seq;
      s := n % SlotCount;
      if tbl[s].valid & tbl[s].seq = n & tbl[s].t3 = T3_HAVE & !tbl[s].ready
      then
        if tbl[s].t4 then
          error "second DELAY_RESP for an entry";
        endif;
        tbl[s].t4    := true;
        tbl[s].t4ep  := resp.ep;
        tbl[s].t4seq := n;
        cover "DELAY_RESP stored" true;
      else
        cover "DELAY_RESP dropped" true;
      endif;
      ClearPend(resp);
    endif;

    -- 7 completion
    for k : SlotT do
      if tbl[k].valid & !tbl[k].ready & tbl[k].t1 & tbl[k].t4 &
         tbl[k].t1ep != tbl[k].t4ep then
        FreeEntry(k);
        cover "remote epochs differ" true;
      elsif tbl[k].valid & !tbl[k].ready & tbl[k].t1 & tbl[k].t2 &
            tbl[k].t3 = T3_HAVE & tbl[k].t4 then
        assert tbl[k].t1seq = tbl[k].seq & tbl[k].t2seq = tbl[k].seq &
               tbl[k].t3seq = tbl[k].seq & tbl[k].t4seq = tbl[k].seq
               "entry mixes exchanges";
        assert tbl[k].t2ep = l_ep & tbl[k].t3ep = l_ep "stale local stamp";
        tbl[k].ready := true;
        fifo[fifo_n] := k;
        fifo_sn[fifo_n].seq := tbl[k].seq;
        fifo_sn[fifo_n].rep := tbl[k].t1ep;
        fifo_sn[fifo_n].lep := tbl[k].t2ep;
        fifo_n := fifo_n + 1;
        cover "entry ready" true;
        if fifo_n = 2 then
          cover "two entries ready" true;
        endif;
      endif;
    endfor;

    -- 8 arithmetic done, record to servo
    if ad then
      snap := a_snap;
      if Mutant = 3 then
        -- planted fault: operands read from the freed slot at the end
        if isundefined(tbl[a_slot].seq) | tbl[a_slot].seq != a_snap.seq then
          error "entry changed under the arithmetic";
        endif;
      endif;
      if Mutant = 1 then
        snap.lep := l_ep;
      endif;
      if snap.lep = l_ep then
        assert a_snap.lep = l_ep & snap.seq = a_snap.seq
               "servo uses a record of an old epoch";
        used := true;
        cover "servo uses record" true;
      else
        cover "servo drops old-epoch record" true;
      endif;
      busy := false;
      undefine a_slot;
      undefine a_snap;
    endif;

    -- 9 DELAY_REQ request
    if !txreq.valid then
      done := false;
      for k : SlotT do
        if !done & tbl[k].valid & tbl[k].t3 = T3_WANT then
          tbl[k].t3    := T3_SENT;
          txreq.valid  := true;
          txreq.seq    := tbl[k].seq;
          done := true;
        endif;
      endfor;
    endif;

    if fl = 1 & st & ts & msg = 2 & ad then
      cover "every input in one cycle" true;
    endif;
  end;
endruleset;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  m_seq := 0;
  m_ep  := 0;
  ClearPend(merger);
  ClearPend(fu);
  ClearPend(resp);
  ClearPend(txreq);
  ClearPend(txsent);
  l_ep := 0;
  FlushAll();
  busy := false;
  undefine a_slot;
  undefine a_snap;
  used := false;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "waiting entries hold current-epoch stamps of their own number"
  forall s : SlotT do
    tbl[s].valid ->
      ((tbl[s].t1 -> tbl[s].t1seq = tbl[s].seq) &
       (tbl[s].t2 -> tbl[s].t2seq = tbl[s].seq & tbl[s].t2ep = l_ep) &
       (tbl[s].t3 = T3_HAVE -> tbl[s].t3seq = tbl[s].seq &
                               tbl[s].t3ep = l_ep) &
       (tbl[s].t4 -> tbl[s].t4seq = tbl[s].seq))
  endforall;

invariant "ready queue matches ready entries"
  forall s : SlotT do
    ((tbl[s].valid & tbl[s].ready) ->
       exists k : SlotT do k < fifo_n & fifo[k] = s endexists) &
    (exists k : SlotT do k < fifo_n & fifo[k] = s endexists ->
       (tbl[s].valid & tbl[s].ready))
  endforall;

-- Records keep reaching the servo from every reachable state
liveness "records keep reaching the servo"
  used;
