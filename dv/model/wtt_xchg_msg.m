-- =============================================================================
-- wtt_xchg_msg.m : exchange message protocol, master and slave
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SeqCount   : 8;   -- 3-bit marker number, matched modulo SeqCount
  HalfWindow : 4;   -- serial-number compare
  LiveWindow : 3;   -- SYNC n waits until n - 3 and older are gone
  SlotCount  : 2;   -- slave table, indexed by seq bit 0
  MsDepth    : 2;   -- words in flight, master to slave
  SmDepth    : 1;   -- words in flight, slave to master
  QueueDepth : 1;   -- master response queue

  -- Set to 0 to let a reset master send at once (restart counterexample)
  QuietRule  : 1;

  -- Planted faults that must fail: 1 FOLLOW_UP carries the current
  -- epoch, 2 slave keeps a SYNC stamp of an old local epoch, 3 the live
  -- window leaves out DELAY_REQs
  Mutant     : 0;

  -- Set to 1 to let a SYNC marker's sequence number change undetected
  -- (two bit errors in one character, beyond the next-word check)
  Corrupt    : 0;

type
  SeqT   : 0..SeqCount-1;
  SlotT  : 0..SlotCount-1;
  EpochT : 0..1;
  GenT   : 0..1;    -- master incarnation, ghost only
  MsIdxT : 0..MsDepth-1;
  SmIdxT : 0..SmDepth-1;
  QIdxT  : 0..QueueDepth-1;

  KindT : enum { W_SYNC, W_FU, W_RESP, W_DREQ };
  T3T   : enum { T3_NONE, T3_REQ, T3_HAVE };

  -- ep is the carried epoch and tep the epoch the timestamp was really
  -- taken in, gen the incarnation of the SYNC the word belongs to, tgen
  -- the incarnation in which t4 was taken, tseq the number as sent
  WordT : record
    kind : KindT;
    seq  : SeqT;
    tseq : SeqT;
    ep   : EpochT;
    tep  : EpochT;
    gen  : GenT;
    tgen : GenT;
  end;

  StampT : record
    valid : boolean;
    seq   : SeqT;
    tseq  : SeqT;
    ep    : EpochT;
    gen   : GenT;
  end;

  EntryT : record
    valid  : boolean;
    seq    : SeqT;
    t1     : boolean;
    t1ep   : EpochT;
    t1tep  : EpochT;
    t1gen  : GenT;
    t2     : boolean;
    t2ep   : EpochT;
    t2gen  : GenT;
    t2tseq : SeqT;
    t3     : T3T;
    t3ep   : EpochT;
    t3gen  : GenT;
    t4     : boolean;
    t4ep   : EpochT;
    t4gen  : GenT;
    t4tgen : GenT;
  end;

  RecT : record
    valid : boolean;
    lep   : EpochT;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  -- link
  ms   : array [MsIdxT] of WordT;
  msn  : 0..MsDepth;
  sm   : array [SmIdxT] of WordT;
  smn  : 0..SmDepth;

  -- master port
  m_role  : boolean;
  m_quiet : boolean;
  m_seq   : SeqT;
  m_ep    : EpochT;
  m_gen   : GenT;
  m_stamp : StampT;
  m_q     : array [QIdxT] of WordT;
  m_qn    : 0..QueueDepth;

  -- slave port
  s_role   : boolean;
  s_ep     : EpochT;
  s_merger : StampT;
  s_dreq   : StampT;
  tbl      : array [SlotT] of EntryT;
  rec      : RecT;

  -- ghost: exchange of (seq, gen) already published
  done : array [SeqT] of array [GenT] of boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function Newer(a : SeqT; b : SeqT) : boolean;
var d : 0..SeqCount-1;
begin
  d := (a + SeqCount - b) % SeqCount;
  return d >= 1 & d < HalfWindow;
end;

procedure ClearStamp(var s : StampT);
begin
  undefine s;
  s.valid := false;
end;

procedure FreeEntry(s : SlotT);
begin
  undefine tbl[s];
  tbl[s].valid := false;
end;

procedure FreeAll();
begin
  for s : SlotT do
    FreeEntry(s);
  endfor;
end;

procedure MsPush(w : WordT);
begin
  assert msn < MsDepth "master to slave overflow";
  ms[msn] := w;
  msn := msn + 1;
end;

procedure MsPop();
begin
  for i : MsIdxT do
    if i < MsDepth - 1 then
      ms[i] := ms[i + 1];
    endif;
  endfor;
  undefine ms[MsDepth - 1];
  msn := msn - 1;
end;

procedure SmPush(w : WordT);
begin
  assert smn < SmDepth "slave to master overflow";
  sm[smn] := w;
  smn := smn + 1;
end;

procedure SmPop();
begin
  for i : SmIdxT do
    if i < SmDepth - 1 then
      sm[i] := sm[i + 1];
    endif;
  endfor;
  undefine sm[SmDepth - 1];
  smn := smn - 1;
end;

procedure QPush(w : WordT);
begin
  m_q[m_qn] := w;
  m_qn := m_qn + 1;
end;

procedure QPop();
begin
  for i : QIdxT do
    if i < QueueDepth - 1 then
      m_q[i] := m_q[i + 1];
    endif;
  endfor;
  undefine m_q[QueueDepth - 1];
  m_qn := m_qn - 1;
end;

-- True if an object of incarnation g has a sequence number outside the
-- live window behind n, or any number at all when all is set
function Outside(n : SeqT; d : 0..SeqCount-1; g : GenT; all : boolean) : boolean;
begin
  return (all | d = 0 | d >= LiveWindow);
end;

function LiveObject(n : SeqT; g : GenT; all : boolean) : boolean;
begin
  for i : MsIdxT do
    if i < msn & ms[i].gen = g &
       Outside(n, (n + SeqCount - ms[i].seq) % SeqCount, g, all) then
      return true;
    endif;
    if all & i < msn & ms[i].kind = W_RESP & ms[i].tgen = g then
      return true;
    endif;
  endfor;
  for i : SmIdxT do
    if Mutant != 3 & i < smn & sm[i].gen = g &
       Outside(n, (n + SeqCount - sm[i].seq) % SeqCount, g, all) then
      return true;
    endif;
  endfor;
  for i : QIdxT do
    if i < m_qn & m_q[i].gen = g &
       Outside(n, (n + SeqCount - m_q[i].seq) % SeqCount, g, all) then
      return true;
    endif;
    if all & i < m_qn & m_q[i].kind = W_RESP & m_q[i].tgen = g then
      return true;
    endif;
  endfor;
  if m_stamp.valid & m_stamp.gen = g &
     Outside(n, (n + SeqCount - m_stamp.seq) % SeqCount, g, all) then
    return true;
  endif;
  if s_merger.valid & s_merger.gen = g &
     Outside(n, (n + SeqCount - s_merger.seq) % SeqCount, g, all) then
    return true;
  endif;
  if Mutant != 3 & s_dreq.valid & s_dreq.gen = g &
     Outside(n, (n + SeqCount - s_dreq.seq) % SeqCount, g, all) then
    return true;
  endif;
  for s : SlotT do
    if tbl[s].valid &
       ((tbl[s].t1 & tbl[s].t1gen = g) | (tbl[s].t2 & tbl[s].t2gen = g) |
        (tbl[s].t4 & (tbl[s].t4gen = g | tbl[s].t4tgen = g))) &
       Outside(n, (n + SeqCount - tbl[s].seq) % SeqCount, g, all) then
      return true;
    endif;
  endfor;
  return false;
end;

-- The design matches every arrival on the marker's 8 bits and judges age
-- modulo 2^8, under the operating condition that the live numbers span fewer
-- than 2^7. Messages carry 16 bits, but no match reads the upper 8, so only
-- the marker bits are modeled. Here SYNC n is sent only while every live
-- number of the same incarnation lies in the LiveWindow - 1 numbers before n.
function WrapOk(n : SeqT) : boolean;
begin
  return !LiveObject(n, m_gen, false);
end;

-- True if anything of incarnation g is alive
function GenAlive(g : GenT) : boolean;
begin
  return LiveObject(0, g, true);
end;

-- The 8-bit epochs never wrap while a stamp of the same value is alive.
-- Here a step to epoch e waits until no live master timestamp carries e.
function MasterEpochUsed(e : EpochT) : boolean;
begin
  if m_stamp.valid & m_stamp.ep = e then return true; endif;
  for i : MsIdxT do
    if i < msn & ms[i].kind != W_SYNC & ms[i].kind != W_DREQ &
       (ms[i].ep = e | ms[i].tep = e) then
      return true;
    endif;
  endfor;
  for i : QIdxT do
    if i < m_qn & (m_q[i].ep = e | m_q[i].tep = e) then return true; endif;
  endfor;
  for s : SlotT do
    if tbl[s].valid then
      if tbl[s].t1 & (tbl[s].t1ep = e | tbl[s].t1tep = e) then
        return true;
      endif;
      if tbl[s].t4 & tbl[s].t4ep = e then return true; endif;
    endif;
  endfor;
  return false;
end;

function SlaveEpochUsed(e : EpochT) : boolean;
begin
  if s_merger.valid & s_merger.ep = e then return true; endif;
  for s : SlotT do
    if tbl[s].valid then
      if tbl[s].t2 & tbl[s].t2ep = e then return true; endif;
      if tbl[s].t3 = T3_HAVE & tbl[s].t3ep = e then return true; endif;
    endif;
  endfor;
  if rec.valid & rec.lep = e then return true; endif;
  return false;
end;

-- Publish or discard an entry holding all four timestamps
procedure TryComplete(s : SlotT);
begin
  alias e : tbl[s] do
    if e.t1 & e.t4 & e.t1ep != e.t4ep then
      -- master stepped between t1 and t4: epoch_bad
      cover "remote epochs differ" true;
      FreeEntry(s);
    elsif e.t1 & e.t2 & e.t3 = T3_HAVE & e.t4 then
      assert e.t2ep = s_ep & e.t3ep = s_ep "stale local epoch in entry";
      assert !rec.valid "record slot busy";
      -- t1 to t4 of one SYNC, one master incarnation and one master epoch
      assert e.t2tseq = e.seq &
             e.t1gen = e.t2gen & e.t3gen = e.t2gen & e.t4gen = e.t2gen &
             e.t4tgen = e.t2gen & e.t1tep = e.t4ep "record mixes exchanges";
      assert !done[e.seq][e.t2gen] "timestamp used twice";
      done[e.seq][e.t2gen] := true;
      rec.valid := true;
      rec.lep   := e.t2ep;
      cover "exchange complete" true;
      FreeEntry(s);
    endif;
  endalias;
end;

-- =============================================================================
-- Master port
-- =============================================================================

rule "master sends SYNC"
  m_role & !m_quiet & !m_stamp.valid & msn < MsDepth & WrapOk(m_seq)
==>
var w : WordT;
begin
  undefine w;
  w.kind := W_SYNC;
  w.seq  := m_seq;
  w.tseq := m_seq;
  w.gen  := m_gen;
  MsPush(w);
  m_stamp.valid := true;
  m_stamp.seq   := m_seq;
  m_stamp.ep    := m_ep;
  m_stamp.gen   := m_gen;
  -- ghost flags outside the live window are cleared
  for k : SeqT do
    if (m_seq + SeqCount - k) % SeqCount = 0 |
       (m_seq + SeqCount - k) % SeqCount >= LiveWindow then
      done[k][m_gen] := false;
    endif;
  endfor;
  m_seq := (m_seq + 1) % SeqCount;
  cover "master sends SYNC" true;
end;

-- FOLLOW_UP carries the epoch latched with the SYNC's transmit stamp
rule "master forms FOLLOW_UP"
  m_stamp.valid
==>
var w : WordT;
begin
  if m_role & m_qn < QueueDepth then
    undefine w;
    w.kind := W_FU;
    w.seq  := m_stamp.seq;
    w.ep   := (Mutant = 1 ? m_ep : m_stamp.ep);
    w.tep  := m_stamp.ep;
    w.gen  := m_stamp.gen;
    w.tgen := m_stamp.gen;
    QPush(w);
    cover "FOLLOW_UP queued" true;
  elsif m_role then
    cover "FOLLOW_UP dropped, queue full" true;
  else
    cover "FOLLOW_UP dropped, role lost" true;
  endif;
  ClearStamp(m_stamp);
end;

rule "master sends message"
  m_qn > 0 & msn < MsDepth
==>
begin
  MsPush(m_q[0]);
  QPop();
  cover "master sends message" true;
end;

rule "master receives DELAY_REQ"
  smn > 0
==>
var w : WordT;
begin
  assert sm[0].kind = W_DREQ "unexpected word at master";
  if !m_role then
    cover "DELAY_REQ dropped, not master" true;
  elsif m_quiet then
    cover "DELAY_REQ dropped, quiet after reset" true;
  elsif m_qn = QueueDepth then
    cover "DELAY_RESP dropped, queue full" true;
  else
    -- The DELAY_RESP's 16-bit number is the latest SYNC sent with these
    -- marker bits. That is the SYNC the DELAY_REQ answers only while the
    -- DELAY_REQ lies within the live window below the last SYNC.
    if Corrupt = 0 & sm[0].gen = m_gen then
      assert (m_seq + 2 * SeqCount - 1 - sm[0].seq) % SeqCount < LiveWindow
             "DELAY_REQ outside the extension window";
    endif;
    undefine w;
    w.kind := W_RESP;
    w.seq  := sm[0].seq;
    w.ep   := m_ep;
    w.tep  := m_ep;
    w.gen  := sm[0].gen;
    w.tgen := m_gen;
    QPush(w);
    cover "DELAY_RESP queued" true;
  endif;
  SmPop();
end;

rule "master step"
  !MasterEpochUsed(1 - m_ep)
==>
begin
  m_ep := 1 - m_ep;
  cover "master step" true;
end;

rule "master role lost"
  m_role
==>
begin
  m_role := false;
  undefine m_q;
  m_qn := 0;
  cover "master role lost" true;
end;

rule "master role set"
  !m_role
==>
begin
  m_role := true;
  cover "master role set" true;
end;

-- Resets closer together than the quiet period act as one longer reset,
-- so a reset waits until the incarnation before the current one is gone.
rule "master reset"
  !GenAlive(1 - m_gen)
==>
begin
  m_role  := false;
  m_quiet := true;
  m_seq   := 0;
  m_ep    := 0;
  m_gen   := 1 - m_gen;
  for k : SeqT do
    done[k][m_gen] := false;
  endfor;
  ClearStamp(m_stamp);
  undefine m_q;
  m_qn := 0;
  cover "master reset" true;
end;

-- The quiet period after reset is at least twice the exchange timeout.
-- Every earlier exchange has then timed out and every earlier DELAY_REQ
-- has arrived and been dropped.
rule "master quiet period ends"
  m_role & m_quiet & (QuietRule = 0 | !GenAlive(1 - m_gen))
==>
begin
  m_quiet := false;
  if QuietRule = 1 then
    for k : SeqT do
      done[k][1 - m_gen] := false;
    endfor;
  endif;
  cover "master quiet period ends" true;
end;

-- =============================================================================
-- Link
-- =============================================================================

rule "word lost, master to slave"
  msn > 0
==>
begin
  MsPop();
  cover "word lost, master to slave" true;
end;

rule "word lost, slave to master"
  smn > 0
==>
begin
  SmPop();
  cover "word lost, slave to master" true;
end;

-- Two bit errors in one character can escape the code and disparity checks
ruleset n : SeqT do
  rule "SYNC marker number corrupted"
    Corrupt = 1 & msn > 0 & ms[0].kind = W_SYNC & ms[0].seq != n
  ==>
  begin
    ms[0].seq := n;
  end;
endruleset;

-- =============================================================================
-- Slave port
-- =============================================================================

-- SYNC marker: one timing event through the merger, stamped at arrival
rule "slave receives SYNC marker"
  msn > 0 & ms[0].kind = W_SYNC
==>
begin
  if s_merger.valid then
    cover "SYNC dropped, event crossing busy" true;
  else
    s_merger.valid := true;
    s_merger.seq   := ms[0].seq;
    s_merger.tseq  := ms[0].tseq;
    s_merger.ep    := s_ep;
    s_merger.gen   := ms[0].gen;
    cover "SYNC marker to merger" true;
  endif;
  MsPop();
end;

rule "slave takes SYNC stamp"
  s_merger.valid & !s_dreq.valid
==>
var n : SeqT;
var s : SlotT;
var open : boolean;
begin
  n := s_merger.seq;
  s := n % SlotCount;
  open := false;
  if !s_role then
    cover "SYNC stamp dropped, not slave" true;
  elsif s_merger.ep != s_ep & Mutant != 2 then
    cover "SYNC stamp dropped, old local epoch" true;
  elsif !tbl[s].valid then
    open := true;
    cover "SYNC stamp opens entry" true;
  elsif tbl[s].seq = n then
    if tbl[s].t2 & Corrupt = 0 then
      error "SYNC stamp for an entry that has t2";
    endif;
    -- a second stamp for one number is dropped (unknown_seq)
    open := !tbl[s].t2;
    cover "SYNC stamp joins FOLLOW_UP" true;
  elsif Newer(n, tbl[s].seq) then
    FreeEntry(s);
    open := true;
    cover "SYNC stamp claims slot" true;
  else
    cover "SYNC stamp dropped, slot newer" true;
  endif;

  if open then
    if !tbl[s].valid then
      tbl[s].valid := true;
      tbl[s].seq   := n;
      tbl[s].t1    := false;
      tbl[s].t4    := false;
    endif;
    tbl[s].t2    := true;
    tbl[s].t2ep  := s_merger.ep;
    tbl[s].t2gen := s_merger.gen;
    tbl[s].t2tseq := s_merger.tseq;
    tbl[s].t3    := T3_REQ;
    s_dreq.valid := true;
    s_dreq.seq   := n;
    s_dreq.gen   := s_merger.gen;
  endif;
  ClearStamp(s_merger);
end;

-- DELAY_REQ leaves and its transmit stamp comes back
rule "slave sends DELAY_REQ"
  s_dreq.valid & smn < SmDepth
==>
var w : WordT;
var s : SlotT;
begin
  undefine w;
  w.kind := W_DREQ;
  w.seq  := s_dreq.seq;
  w.gen  := s_dreq.gen;
  SmPush(w);
  s := s_dreq.seq % SlotCount;
  if tbl[s].valid & tbl[s].seq = s_dreq.seq & tbl[s].t3 = T3_REQ then
    tbl[s].t3    := T3_HAVE;
    tbl[s].t3ep  := s_ep;
    tbl[s].t3gen := s_dreq.gen;
    cover "t3 stored" true;
  else
    cover "t3 dropped, entry gone" true;
  endif;
  ClearStamp(s_dreq);
end;

rule "slave receives FOLLOW_UP"
  msn > 0 & ms[0].kind = W_FU & !rec.valid
==>
var n : SeqT;
var s : SlotT;
var fill : boolean;
begin
  n := ms[0].seq;
  s := n % SlotCount;
  fill := false;
  if !s_role then
    cover "FOLLOW_UP dropped, not slave" true;
  elsif !tbl[s].valid then
    fill := true;
    cover "FOLLOW_UP opens entry" true;
  elsif tbl[s].seq = n then
    if tbl[s].t1 then
      error "second FOLLOW_UP for an entry";
    endif;
    fill := true;
    cover "FOLLOW_UP joins SYNC stamp" true;
  elsif Newer(n, tbl[s].seq) then
    FreeEntry(s);
    fill := true;
    cover "FOLLOW_UP claims slot" true;
  else
    cover "FOLLOW_UP dropped, slot newer" true;
  endif;

  if fill then
    if !tbl[s].valid then
      tbl[s].valid := true;
      tbl[s].seq   := n;
      tbl[s].t2    := false;
      tbl[s].t3    := T3_NONE;
      tbl[s].t4    := false;
    endif;
    tbl[s].t1    := true;
    tbl[s].t1ep  := ms[0].ep;
    tbl[s].t1tep := ms[0].tep;
    tbl[s].t1gen := ms[0].gen;
    TryComplete(s);
  endif;
  MsPop();
end;

rule "slave receives DELAY_RESP"
  msn > 0 & ms[0].kind = W_RESP & !rec.valid
==>
var n : SeqT;
var s : SlotT;
begin
  n := ms[0].seq;
  s := n % SlotCount;
  if !s_role then
    cover "DELAY_RESP dropped, not slave" true;
  elsif tbl[s].valid & tbl[s].seq = n & tbl[s].t3 = T3_HAVE then
    if tbl[s].t4 then
      error "second DELAY_RESP for an entry";
    endif;
    tbl[s].t4     := true;
    tbl[s].t4ep   := ms[0].ep;
    tbl[s].t4gen  := ms[0].gen;
    tbl[s].t4tgen := ms[0].tgen;
    cover "DELAY_RESP stored" true;
    TryComplete(s);
  else
    cover "DELAY_RESP dropped, no entry" true;
  endif;
  MsPop();
end;

ruleset s : SlotT do
  rule "entry timeout"
    tbl[s].valid
  ==>
  begin
    FreeEntry(s);
    cover "entry timeout" true;
  end;
endruleset;

rule "slave link loss"
  true
==>
begin
  FreeAll();
  ClearStamp(s_merger);
  cover "slave link loss" true;
end;

rule "slave local step"
  !SlaveEpochUsed(1 - s_ep)
==>
begin
  s_ep := 1 - s_ep;
  FreeAll();
  cover "slave local step" true;
end;

rule "slave role lost"
  s_role
==>
begin
  s_role := false;
  FreeAll();
  cover "slave role lost" true;
end;

rule "slave role set"
  !s_role
==>
begin
  s_role := true;
  cover "slave role set" true;
end;

-- Servo takes the record, dropping one of an old local epoch
rule "servo takes record"
  rec.valid
==>
begin
  if rec.lep = s_ep then
    cover "servo uses record" true;
  else
    cover "servo drops old-epoch record" true;
  endif;
  undefine rec;
  rec.valid := false;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  undefine ms;
  msn := 0;
  undefine sm;
  smn := 0;
  m_role  := true;
  m_quiet := false;
  m_seq   := 0;
  m_ep    := 0;
  m_gen   := 0;
  ClearStamp(m_stamp);
  undefine m_q;
  m_qn := 0;
  s_role := true;
  s_ep   := 0;
  ClearStamp(s_merger);
  ClearStamp(s_dreq);
  FreeAll();
  undefine rec;
  rec.valid := false;
  for n : SeqT do
    for g : GenT do
      done[n][g] := false;
    endfor;
  endfor;
end;

-- =============================================================================
-- Properties
-- =============================================================================

-- An entry never holds timestamps of two incarnations or local epochs
invariant "entry is one exchange"
  forall s : SlotT do
    tbl[s].valid ->
      ((tbl[s].t1 & tbl[s].t2 -> tbl[s].t1gen = tbl[s].t2gen) &
       (tbl[s].t2 & tbl[s].t3 = T3_HAVE ->
          tbl[s].t3gen = tbl[s].t2gen & tbl[s].t3ep = tbl[s].t2ep) &
       (tbl[s].t2 -> tbl[s].t2ep = s_ep) &
       (tbl[s].t4 -> tbl[s].t4tgen = tbl[s].t4gen))
  endforall;

-- Exchanges keep completing from every reachable state
liveness "exchanges keep completing"
  rec.valid;
