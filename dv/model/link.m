-- Link retry, credits and nullification between one sender and one receiver.

const
  NPKT: 4;        -- packets to deliver
  SEQ0: 2;        -- first sequence, so that four packets wrap
  NSEQ: 4;        -- link sequence space
  WIN: 2;         -- packets the replay buffer holds
  CAP: 2;         -- receiver buffer cells
  CWIN: 2;        -- credit window
  NCNT: 8;        -- cumulative counter space
  CHAN: 2;        -- words in flight per direction
  MAXLOSS: 2;     -- dropped or corrupted words
  MAXNULL: 1;     -- nullified packets
  MAXBUSY: 1;     -- refusals for an isolation queue bound
  MAXRETRAIN: 1;  -- retrains with resume

  -- Design rules, each can be turned off to show the case it covers.
  DUP_ACK: true;        -- a duplicate START owes the ACK again
  CHARGE_RESYNC: true;  -- CHARGE before a replay moves the received count
  START_RESYNC: true;   -- every accepted START moves the received count

type
  seq_t: 0..NSEQ-1;
  cnt_t: 0..NCNT-1;
  pid_t: 0..NPKT;
  cells_t: 0..CAP;
  fill_t: 0..CHAN;

  fwd_e: enum { F_START, F_HDR, F_END, F_NULL, F_CHARGE };
  rev_e: enum { R_ACK, R_NAK, R_CREDIT };

  fwd_t: record
    kind: fwd_e;
    seq: seq_t;       -- START
    charge: cnt_t;    -- START, CHARGE
    id: pid_t;        -- HDR
    bad: boolean;     -- HDR, payload corrupted on the wire
  end;

  rev_t: record
    kind: rev_e;
    seq: seq_t;       -- ACK, NAK
    busy: boolean;    -- NAK
    limit: cnt_t;     -- CREDIT
  end;

  tx_e: enum { TX_IDLE, TX_HDR, TX_END };
  rx_e: enum { RX_WAIT, RX_START, RX_PKT, RX_SKIP, RX_DISCARD };

var
  -- CHANNELS
  fwd: array [0..CHAN-1] of fwd_t;
  nfwd: fill_t;
  rev: array [0..CHAN-1] of rev_t;
  nrev: fill_t;

  -- SENDER
  src: pid_t;                        -- next new packet
  unacked: seq_t;                    -- U
  next_seq: seq_t;
  send_seq: seq_t;                   -- next sequence to (re)send
  replay: array [seq_t] of pid_t;    -- packets in the replay buffer
  tx: tx_e;
  tx_seq: seq_t;
  tx_id: pid_t;
  tx_fresh: boolean;
  goback: boolean;                   -- replay owed after the current packet
  charge_owed: boolean;
  charge: cnt_t;                     -- C
  tx_limit: cnt_t;                   -- sender's copy of L

  -- RECEIVER
  rx: rx_e;
  expected: seq_t;                   -- E
  start_charge: cnt_t;
  open_id: pid_t;
  open_bad: boolean;
  received: cnt_t;                   -- R
  limit: cnt_t;                      -- L
  credit_due: boolean;               -- L moved since the last CREDIT
  held: cells_t;
  delivered: pid_t;
  ack_owed: boolean;
  nak_owed: boolean;
  nak_busy: boolean;

  -- FAULT BUDGETS
  losses: 0..MAXLOSS;
  nulls: 0..MAXNULL;
  busies: 0..MAXBUSY;
  retrains: 0..MAXRETRAIN;

-- MODULAR ARITHMETIC

function seq_add(s: seq_t; n: 0..NSEQ): seq_t;
begin
  return (s + n) % NSEQ;
end;

function seq_dist(a: seq_t; b: seq_t): 0..NSEQ-1;
begin
  return (b - a + NSEQ) % NSEQ;
end;

function cnt_add(c: cnt_t; n: 0..NCNT): cnt_t;
begin
  return (c + n) % NCNT;
end;

-- Signed difference a - b, in -NCNT/2 .. NCNT/2-1.
function cnt_diff(a: cnt_t; b: cnt_t): -NCNT..NCNT;
var d: 0..NCNT-1;
begin
  d := (a - b + NCNT) % NCNT;
  if d >= NCNT / 2 then
    return d - NCNT;
  else
    return d;
  endif;
end;

function in_flight(): 0..NSEQ-1;
begin
  return seq_dist(unacked, next_seq);
end;

function room(): -NCNT..NCNT;
var d: -NCNT..NCNT;
begin
  d := cnt_diff(tx_limit, charge);
  if d < 0 then return 0; else return d; endif;
end;

-- Timers are far longer than the round trip, so they fire only on an empty link.
function quiet(): boolean;
begin
  return nfwd = 0 & nrev = 0;
end;

-- CHANNEL HELPERS

procedure send_fwd(m: fwd_t);
begin
  assert nfwd < CHAN "forward channel overflow";
  fwd[nfwd] := m;
  nfwd := nfwd + 1;
end;

procedure send_rev(m: rev_t);
begin
  assert nrev < CHAN "reverse channel overflow";
  rev[nrev] := m;
  nrev := nrev + 1;
end;

procedure pop_fwd(i: 0..CHAN-1);
begin
  for j := i to CHAN - 2 do
    if j + 1 < nfwd then fwd[j] := fwd[j + 1]; endif;
  endfor;
  nfwd := nfwd - 1;
  undefine fwd[nfwd];
end;

procedure pop_rev(i: 0..CHAN-1);
begin
  for j := i to CHAN - 2 do
    if j + 1 < nrev then rev[j] := rev[j + 1]; endif;
  endfor;
  nrev := nrev - 1;
  undefine rev[nrev];
end;

-- RECEIVER HELPERS

procedure update_limit();
var avail: 0..CAP;
    window: 0..CAP;
    cand: cnt_t;
begin
  avail := CAP - held;
  if CWIN < avail then window := CWIN; else window := avail; endif;
  cand := cnt_add(received, window);
  if cnt_diff(cand, limit) > 0 then
    limit := cand;
    credit_due := true;
  endif;
end;

procedure set_received(c: cnt_t);
begin
  assert cnt_diff(c, received) >= 0 "received count would move back";
  received := c;
end;

procedure close_open();
begin
  undefine open_id;
  undefine open_bad;
  undefine start_charge;
end;

procedure owe_nak();
begin
  nak_owed := true;
  nak_busy := false;
  rx := RX_DISCARD;
end;

-- A framing error closes any open packet as bad, its cells stay held until freed.
procedure framing_error();
begin
  close_open();
  owe_nak();
end;

procedure take_start(m: fwd_t);
var d: 0..NSEQ-1;
begin
  d := seq_dist(expected, m.seq);
  if d = 0 then
    rx := RX_START;
    start_charge := m.charge;
  elsif d < NSEQ / 2 then
    if rx != RX_DISCARD then owe_nak(); endif;
  else
    if DUP_ACK then ack_owed := true; endif;
    if rx != RX_DISCARD then rx := RX_SKIP; endif;
  endif;
end;

procedure rx_word(m: fwd_t);
begin
  switch m.kind
  case F_START:
    if rx = RX_START | rx = RX_PKT then framing_error(); endif;
    if rx = RX_SKIP then rx := RX_WAIT; endif;
    take_start(m);

  case F_HDR:
    switch rx
    case RX_START:
      if START_RESYNC then
        set_received(cnt_add(start_charge, 1));
      else
        set_received(cnt_add(received, 1));
      endif;
      assert held < CAP "receiver holds more cells than it advertised";
      held := held + 1;
      rx := RX_PKT;
      open_id := m.id;
      open_bad := m.bad;
      undefine start_charge;
    case RX_PKT, RX_WAIT:
      framing_error();
    case RX_SKIP, RX_DISCARD:
    endswitch;

  case F_END:
    switch rx
    case RX_PKT:
      if open_bad then
        framing_error();
      else
        assert open_id = delivered "packet delivered twice or out of order";
        delivered := delivered + 1;
        expected := seq_add(expected, 1);
        ack_owed := true;
        rx := RX_WAIT;
        close_open();
      endif;
    case RX_START, RX_WAIT:
      framing_error();
    case RX_SKIP:
      rx := RX_WAIT;
    case RX_DISCARD:
    endswitch;

  case F_NULL:
    switch rx
    case RX_PKT:
      rx := RX_WAIT;
      close_open();
    case RX_START, RX_WAIT:
      framing_error();
    case RX_SKIP:
      rx := RX_WAIT;
    case RX_DISCARD:
    endswitch;

  case F_CHARGE:
    if CHARGE_RESYNC then set_received(m.charge); endif;
    if rx = RX_START | rx = RX_PKT then framing_error(); endif;
    if rx = RX_SKIP then rx := RX_WAIT; endif;
  endswitch;
  update_limit();
end;

-- Counters only matter relative to each other, so every rule ends by moving
-- all of them, in flight too, so that the received count is zero.
procedure normalize();
var base: cnt_t;
begin
  base := received;
  received := 0;
  limit := (limit - base + NCNT) % NCNT;
  charge := (charge - base + NCNT) % NCNT;
  tx_limit := (tx_limit - base + NCNT) % NCNT;
  if !isundefined(start_charge) then
    start_charge := (start_charge - base + NCNT) % NCNT;
  endif;
  for i := 0 to CHAN - 1 do
    if i < nfwd then
      if fwd[i].kind = F_START | fwd[i].kind = F_CHARGE then
        fwd[i].charge := (fwd[i].charge - base + NCNT) % NCNT;
      endif;
    endif;
    if i < nrev then
      if rev[i].kind = R_CREDIT then
        rev[i].limit := (rev[i].limit - base + NCNT) % NCNT;
      endif;
    endif;
  endfor;
end;

-- SENDER HELPERS

procedure retire(n: seq_t);
var d: 0..NSEQ-1;
begin
  d := seq_dist(unacked, n);
  assert d <= in_flight() "ACK or NAK outside the window";
  if seq_dist(unacked, send_seq) < d then send_seq := n; endif;
  while unacked != n do
    undefine replay[unacked];
    unacked := seq_add(unacked, 1);
  endwhile;
end;

procedure start_goback();
begin
  send_seq := unacked;
  charge_owed := true;
  goback := false;
end;

procedure tx_word(m: rev_t);
begin
  switch m.kind
  case R_ACK:
    retire(m.seq);
  case R_NAK:
    retire(m.seq);
    if m.seq != next_seq then
      if tx = TX_IDLE then start_goback(); else goback := true; endif;
    endif;
  case R_CREDIT:
    assert cnt_diff(m.limit, tx_limit) >= 0 "credit limit moved back";
    tx_limit := m.limit;
  endswitch;
end;

-- INITIAL STATE

startstate
begin
  undefine fwd;
  nfwd := 0;
  undefine rev;
  nrev := 0;

  src := 0;
  unacked := SEQ0;
  next_seq := SEQ0;
  send_seq := SEQ0;
  undefine replay;
  tx := TX_IDLE;
  undefine tx_seq;
  undefine tx_id;
  undefine tx_fresh;
  goback := false;
  charge_owed := false;
  charge := 0;
  tx_limit := 0;

  rx := RX_WAIT;
  expected := SEQ0;
  undefine start_charge;
  undefine open_id;
  undefine open_bad;
  received := 0;
  limit := CWIN;
  credit_due := true;
  held := 0;
  delivered := 0;
  ack_owed := false;
  nak_owed := false;
  nak_busy := false;

  losses := 0;
  nulls := 0;
  busies := 0;
  retrains := 0;
end;

-- SENDER RULES

rule "send CHARGE"
  tx = TX_IDLE & charge_owed & nfwd < CHAN
==>
var m: fwd_t;
begin
  undefine m;
  m.kind := F_CHARGE;
  m.charge := charge;
  send_fwd(m);
  charge_owed := false;
end;

rule "send CHARGE while short of credits"
  tx = TX_IDLE & !charge_owed & room() < 1 & quiet()
  & (send_seq != next_seq | (src < NPKT & in_flight() < WIN))
==>
var m: fwd_t;
begin
  undefine m;
  m.kind := F_CHARGE;
  m.charge := charge;
  send_fwd(m);
end;

rule "START a replayed packet"
  tx = TX_IDLE & !charge_owed & send_seq != next_seq & room() >= 1
  & nfwd < CHAN
==>
var m: fwd_t;
begin
  undefine m;
  m.kind := F_START;
  m.seq := send_seq;
  m.charge := charge;
  send_fwd(m);
  charge := cnt_add(charge, 1);
  tx := TX_HDR;
  tx_seq := send_seq;
  tx_id := replay[send_seq];
  tx_fresh := false;
  send_seq := seq_add(send_seq, 1);
end;

rule "START a new packet"
  tx = TX_IDLE & !charge_owed & send_seq = next_seq & src < NPKT
  & in_flight() < WIN & room() >= 1 & nfwd < CHAN
==>
var m: fwd_t;
begin
  undefine m;
  m.kind := F_START;
  m.seq := next_seq;
  m.charge := charge;
  send_fwd(m);
  charge := cnt_add(charge, 1);
  replay[next_seq] := src;
  tx := TX_HDR;
  tx_seq := next_seq;
  tx_id := src;
  tx_fresh := true;
  src := src + 1;
  next_seq := seq_add(next_seq, 1);
  send_seq := next_seq;
end;

rule "send header and payload"
  tx = TX_HDR & nfwd < CHAN
==>
var m: fwd_t;
begin
  undefine m;
  m.kind := F_HDR;
  m.id := tx_id;
  m.bad := false;
  send_fwd(m);
  tx := TX_END;
end;

procedure end_packet();
begin
  tx := TX_IDLE;
  undefine tx_seq;
  undefine tx_id;
  undefine tx_fresh;
  if goback then start_goback(); endif;
end;

rule "send END"
  tx = TX_END & nfwd < CHAN
==>
var m: fwd_t;
begin
  undefine m;
  m.kind := F_END;
  send_fwd(m);
  end_packet();
end;

-- The upstream copy of a new packet failed, so it leaves the replay buffer and
-- its sequence is used again. The upstream resends it later as a new packet.
rule "send END_NULL"
  tx = TX_END & tx_fresh & nulls < MAXNULL & nfwd < CHAN
==>
var m: fwd_t;
begin
  undefine m;
  m.kind := F_NULL;
  send_fwd(m);
  nulls := nulls + 1;
  assert seq_add(tx_seq, 1) = next_seq "nullified packet is not the newest";
  undefine replay[tx_seq];
  next_seq := tx_seq;
  if seq_dist(unacked, send_seq) > seq_dist(unacked, next_seq) then
    send_seq := next_seq;
  endif;
  src := tx_id;
  end_packet();
end;

rule "ACK timeout"
  unacked != next_seq & !goback & !charge_owed & quiet()
==>
begin
  if tx = TX_IDLE then start_goback(); else goback := true; endif;
end;

rule "take reverse word"
  nrev > 0
==>
var m: rev_t;
begin
  m := rev[0];
  pop_rev(0);
  tx_word(m);
end;

-- RECEIVER RULES

rule "take forward word"
  nfwd > 0
==>
var m: fwd_t;
begin
  m := fwd[0];
  pop_fwd(0);
  rx_word(m);
  normalize();
end;

rule "refuse a header for the SAQ bound"
  nfwd > 0 & fwd[0].kind = F_HDR & rx = RX_START & busies < MAXBUSY
==>
begin
  pop_fwd(0);
  set_received(cnt_add(start_charge, 1));
  busies := busies + 1;
  owe_nak();
  nak_busy := true;
  close_open();
  update_limit();
  normalize();
end;

rule "send NAK"
  nak_owed & nrev < CHAN
==>
var m: rev_t;
begin
  undefine m;
  m.kind := R_NAK;
  m.seq := expected;
  m.busy := nak_busy;
  send_rev(m);
  nak_owed := false;
  nak_busy := false;
  ack_owed := false;
end;

rule "send ACK"
  ack_owed & !nak_owed & nrev < CHAN
==>
var m: rev_t;
begin
  undefine m;
  m.kind := R_ACK;
  m.seq := expected;
  send_rev(m);
  ack_owed := false;
end;

rule "send CREDIT"
  nrev < CHAN & (credit_due | quiet())
==>
var m: rev_t;
begin
  undefine m;
  m.kind := R_CREDIT;
  m.limit := limit;
  send_rev(m);
  credit_due := false;
end;

rule "NAK timeout"
  rx = RX_DISCARD & !nak_owed & quiet()
==>
begin
  nak_owed := true;
end;

rule "free a cell"
  held > 0
==>
begin
  held := held - 1;
  update_limit();
end;

-- FAULTS

ruleset i: 0..CHAN-1 do
  rule "lose a forward word"
    i < nfwd & losses < MAXLOSS
  ==>
  begin
    pop_fwd(i);
    losses := losses + 1;
  end;

  rule "corrupt a payload"
    i < nfwd & losses < MAXLOSS & fwd[i].kind = F_HDR & !fwd[i].bad
  ==>
  begin
    fwd[i].bad := true;
    losses := losses + 1;
  end;

  rule "lose a reverse word"
    i < nrev & losses < MAXLOSS
  ==>
  begin
    pop_rev(i);
    losses := losses + 1;
  end;
end;

-- Link down and up again with resume. The words in flight are lost, the
-- receiver closes its open packet and the sender replays from U after CHARGE.
rule "retrain with resume"
  retrains < MAXRETRAIN
==>
begin
  retrains := retrains + 1;
  undefine fwd;
  nfwd := 0;
  undefine rev;
  nrev := 0;

  if rx = RX_START | rx = RX_PKT | rx = RX_DISCARD then close_open(); endif;
  rx := RX_WAIT;
  nak_owed := false;
  nak_busy := false;
  credit_due := true;

  tx := TX_IDLE;
  undefine tx_seq;
  undefine tx_id;
  undefine tx_fresh;
  start_goback();
end;

-- PROPERTIES

invariant "promised cells fit the free space"
  cnt_diff(limit, received) >= 0 & cnt_diff(limit, received) <= CAP - held;

invariant "sender charge within the limit"
  cnt_diff(tx_limit, charge) >= 0 & cnt_diff(limit, tx_limit) >= 0;

invariant "sender never ahead of the receiver's count"
  cnt_diff(charge, received) >= 0;

liveness "every packet delivered and acknowledged"
  delivered = NPKT & src = NPKT & unacked = next_seq;
