const
  NPF: 2;             -- packets per flow
  QCAP: 3;            -- packets a queue can hold
  NXFER: 2;           -- granted packets still leaving the input
  NSAQ: 2;
  NONE: NSAQ + 1;     -- no queue
  BOUND: 3;           -- SAQ bound in cells
  IN_XOFF: 2;         -- SAQ cells that send XOFF
  IN_XON: 1;          -- SAQ cells that send XON
  DETECT: 2;          -- DQ cells that raise detection
  MAXDROP: 1;         -- head timeouts, fenced grants and lost entries

  -- Design rules, each can be turned off to show the case it covers.
  COMMIT_AT_LOOKUP: true;     -- counts rise in the commit cycle, not a cycle later
  RECOMPUTE_NEW_ENTRY: true;  -- stage 2 matches an entry allocated in the stage-1 cycle
  TAG_SEES_COMMIT: true;      -- a new marker counts the commit of its own cycle
  STAGE1_HOLDS_ENTRY: true;   -- no release of an entry the stage-1 header matches
  HIT_WINS_RELEASE: true;     -- no release of an entry the stage-2 header matches
  PARENT_UNBLOCKED: true;     -- a new SAQ starts unblocked only under an unblocked parent
  XON_BEFORE_RELEASE: true;   -- an owed XON goes out before the release
  BUSY_HOLDS_DISCARD: true;   -- no discard of a head with a request in flight
  REQUEST_RECHECKED: true;    -- the write cycle of an allocation tests the exact prefix again
  EVENTS_MEET_REQUEST: true;  -- an XOFF or XON in the write cycle acts on the new entry
  LOST_REFUSES_HEADERS: true; -- no header taken while a lost entry's SAQ holds packets

  -- Allocator outcomes
  GRANT: 1;
  FENCED: 2;          -- granted to a fenced output, dropped at the input
  REFUSE: 3;
  LEAVE: 4;           -- the oldest transfer ends

  -- Environment events
  EV_XOFF: 1;         -- internal XOFF o.x naming this input
  EV_XON: 2;          -- internal XON o.x
  EV_SEND_XON: 3;     -- flow control takes an owed XON
  EV_HOLD: 4;         -- upstream acts on every XOFF it has received
  EV_TIMEOUT: 5;      -- head-of-queue timeout, one per queue
  EV_LOSE: EV_TIMEOUT + NSAQ + 1;   -- both copies of a CAM entry fail, one per entry
  EV_LAST: EV_LOSE + NSAQ - 1;

type
  flow_t: 1..2;               -- flow 1 routes o.x, flow 2 routes o.y
  num_t: 0..NPF;
  saq_t: 0..NSAQ-1;
  queue_t: 0..NSAQ;           -- NSAQ is the detection queue DQ[o]
  choice_t: 0..NONE;
  prefix_e: enum { PFX_O, PFX_OX };   -- o of length 1, o.x of length 2
  depth_t: 0..QCAP;
  cells_t: 0..32;
  upstream_e: enum { UP_OPEN, UP_SENT, UP_HELD };

  packet_t: record
    flow: flow_t;
    num: 0..NPF-1;
  end;

  entry_t: record
    valid: boolean;
    prefix: prefix_e;
    blocked: boolean;
    xoff: boolean;
    lost: boolean;
  end;

  marker_t: record
    parent: queue_t;
    ahead: depth_t;           -- parent packets still before the marker
  end;

  match_t: array [saq_t] of boolean;

  stage_t: record
    valid: boolean;
    pkt: packet_t;
    match: match_t;
    refuse: boolean;          -- stage 1 fell in a loss
  end;

  pending_t: record
    valid: boolean;
    queue: queue_t;
    pkt: packet_t;
  end;

  xfer_t: record
    owner: queue_t;
    flow: flow_t;
  end;

  request_t: record
    valid: boolean;
    prefix: prefix_e;
    start_xoff: boolean;
  end;

  cam_t: array [saq_t] of entry_t;
  marker_table_t: array [saq_t] of marker_t;

var
  cam: cam_t;
  marker: marker_table_t;
  queue: array [queue_t] of array [0..QCAP-1] of packet_t;
  depth: array [queue_t] of depth_t;
  stage2: stage_t;
  late: pending_t;                    -- only without COMMIT_AT_LOOKUP
  request_q: choice_t;                -- queue with a request in the allocator
  request_pkt: packet_t;
  timed_out: choice_t;                -- queue whose head waits for its discard
  hold: 0..2;                         -- cycles that head has been held back
  armed: boolean;                     -- its drop was decided in the cycle before
  xfer: array [0..NXFER-1] of xfer_t;
  nxfer: 0..NXFER;
  detect_pending: boolean;
  alloc_req: request_t;               -- allocation in its write cycle
  ox_xoff_last: boolean;              -- the last internal event for o.x was XOFF
  link_xoff: array [saq_t] of boolean;
  xon_owed: array [saq_t] of boolean;
  upstream: array [prefix_e] of upstream_e;
  drops: 0..MAXDROP;
  sent: array [flow_t] of num_t;
  expect: array [flow_t] of num_t;    -- lowest number the next grant of the flow may carry

-- LOOKUP

function cells(f: flow_t): cells_t;
begin
  if f = 1 then return 2; else return 1; endif;
end;

function matches(p: prefix_e; f: flow_t): boolean;
begin
  return p = PFX_O | f = 1;
end;

function entry_matches(k: saq_t; f: flow_t): boolean;
begin
  if !cam[k].valid then return false; endif;
  if cam[k].lost then return false; endif;
  return matches(cam[k].prefix, f);
end;

-- Longest match of a registered vector against the CAM as it stands.
function select(m: match_t): queue_t;
var best: queue_t;
begin
  best := NSAQ;
  for k: saq_t do
    if m[k] then
      if !cam[k].valid then
        error "stage-2 match names a freed entry";
      endif;
      if best = NSAQ | cam[k].prefix = PFX_OX then
        best := k;
      endif;
    endif;
  endfor;
  return best;
end;

-- Queue that a new entry with prefix p takes traffic from.
function parent_of(p: prefix_e): queue_t;
var q: queue_t;
begin
  q := NSAQ;
  if p = PFX_OX then
    for k: saq_t do
      if cam[k].valid & !cam[k].lost then
        if cam[k].prefix = PFX_O then q := k; endif;
      endif;
    endfor;
  endif;
  return q;
end;

function exact_entry(p: prefix_e): choice_t;
var q: choice_t;
begin
  q := NONE;
  for k: saq_t do
    if cam[k].valid & !cam[k].lost then
      if cam[k].prefix = p then q := k; endif;
    endif;
  endfor;
  return q;
end;

function free_entry(): choice_t;
var q: choice_t;
begin
  q := NONE;
  for k := NSAQ - 1 to 0 by -1 do
    if !cam[k].valid then q := k; endif;
  endfor;
  return q;
end;

function blocked(q: queue_t): boolean;
begin
  if q = NSAQ then return false; endif;
  return cam[q].blocked;
end;

-- QUEUE STATE

function owns_xfer(q: queue_t): boolean;
begin
  for i := 0 to NXFER - 1 do
    if i < nxfer then
      if xfer[i].owner = q then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Committed cells, granted ones included until they have left.
function saq_cells(k: saq_t): cells_t;
var n: cells_t;
begin
  n := 0;
  for i := 0 to QCAP - 1 do
    if i < depth[k] then n := n + cells(queue[k][i].flow); endif;
  endfor;
  for i := 0 to NXFER - 1 do
    if i < nxfer then
      if xfer[i].owner = k then n := n + cells(xfer[i].flow); endif;
    endif;
  endfor;
  return n;
end;

function saq_empty(k: saq_t): boolean;
begin
  return depth[k] = 0 & !owns_xfer(k);
end;

function dq_cells(): cells_t;
var n: cells_t;
begin
  n := 0;
  for i := 0 to QCAP - 1 do
    if i < depth[NSAQ] then n := n + cells(queue[NSAQ][i].flow); endif;
  endfor;
  return n;
end;

function eligible(q: queue_t): boolean;
begin
  if depth[q] = 0 | request_q = q | timed_out = q then return false; endif;
  if q = NSAQ then return true; endif;
  return !cam[q].blocked & !cam[q].xoff;
end;

function upstream_holds(f: flow_t): boolean;
begin
  for p: prefix_e do
    if upstream[p] = UP_HELD & matches(p, f) then return true; endif;
  endfor;
  return false;
end;

function header_ok(input: 0..2): boolean;
begin
  if input = 0 | stage2.valid then return true; endif;
  return sent[input] < NPF & !upstream_holds(input);
end;

function event_ok(event: 0..EV_LAST): boolean;
var
  q: queue_t;
  k: saq_t;
begin
  if event = EV_SEND_XON then
    for k: saq_t do
      if xon_owed[k] then return true; endif;
    endfor;
    return false;
  elsif event = EV_HOLD then
    return upstream[PFX_O] = UP_SENT | upstream[PFX_OX] = UP_SENT;
  elsif event >= EV_LOSE then
    k := event - EV_LOSE;
    return cam[k].valid & !cam[k].lost & depth[k] > 0 & drops < MAXDROP;
  elsif event >= EV_TIMEOUT then
    q := event - EV_TIMEOUT;
    return depth[q] > 0 & drops < MAXDROP;
  else
    return true;
  endif;
end;

function resolve_ok(resolve: 0..LEAVE): boolean;
begin
  switch resolve
  case 0: return true;
  case GRANT: return request_q != NONE & nxfer < NXFER;
  case FENCED: return request_q != NONE & drops < MAXDROP;
  case REFUSE: return request_q != NONE;
  else return nxfer > 0;
  endswitch;
end;

-- QUEUE HELPERS

procedure push(q: queue_t; p: packet_t);
begin
  assert depth[q] < QCAP "queue overflow";
  assert q = NSAQ | cam[q].valid "packet committed to a freed entry";
  queue[q][depth[q]] := p;
  depth[q] := depth[q] + 1;
end;

procedure pop(q: queue_t);
begin
  for i := 0 to QCAP - 2 do
    if i + 1 < depth[q] then queue[q][i] := queue[q][i + 1]; endif;
  endfor;
  depth[q] := depth[q] - 1;
  undefine queue[q][depth[q]];
end;

-- A discard can pass a marker's tag while the parent is still blocked, so the
-- count stops at zero and the marker waits for the parent to unblock.
procedure dequeue(q: queue_t; by_grant: boolean; var next_cam: cam_t; var next_marker: marker_table_t);
begin
  assert depth[q] > 0 "dequeue from an empty queue";
  pop(q);
  for k: saq_t do
    if next_cam[k].valid & next_cam[k].blocked then
      if next_marker[k].parent = q then
        if next_marker[k].ahead > 0 then
          next_marker[k].ahead := next_marker[k].ahead - 1;
        else
          assert !by_grant "parent granted past its marker";
        endif;
      endif;
    endif;
  endfor;
end;

procedure allocate(p: prefix_e; start_xoff: boolean; commit_q: choice_t;
                   var slot: choice_t; var next_cam: cam_t; var next_marker: marker_table_t);
var
  parent: queue_t;
  ahead: depth_t;
begin
  slot := free_entry();
  if slot != NONE then
    parent := parent_of(p);
    ahead := depth[parent];
    if TAG_SEES_COMMIT & commit_q = parent then ahead := ahead + 1; endif;
    next_cam[slot].valid := true;
    next_cam[slot].prefix := p;
    next_cam[slot].xoff := start_xoff;
    next_cam[slot].lost := false;
    if ahead = 0 & (!PARENT_UNBLOCKED | !blocked(parent)) then
      next_cam[slot].blocked := false;
    else
      next_cam[slot].blocked := true;
      next_marker[slot].parent := parent;
      next_marker[slot].ahead := ahead;
    endif;
  endif;
end;

-- INITIAL STATE

startstate
begin
  for k: saq_t do
    cam[k].valid := false;
    undefine cam[k].prefix;
    undefine cam[k].blocked;
    undefine cam[k].xoff;
    undefine cam[k].lost;
    link_xoff[k] := false;
    xon_owed[k] := false;
  endfor;
  undefine marker;
  undefine queue;
  for q: queue_t do depth[q] := 0; endfor;
  request_q := NONE;
  undefine request_pkt;
  timed_out := NONE;
  hold := 0;
  armed := false;
  stage2.valid := false;
  undefine stage2.pkt;
  undefine stage2.match;
  undefine stage2.refuse;
  late.valid := false;
  undefine late.queue;
  undefine late.pkt;
  undefine xfer;
  nxfer := 0;
  detect_pending := false;
  alloc_req.valid := false;
  undefine alloc_req.prefix;
  undefine alloc_req.start_xoff;
  ox_xoff_last := false;
  for p: prefix_e do upstream[p] := UP_OPEN; endfor;
  drops := 0;
  for f: flow_t do
    sent[f] := 0;
    expect[f] := 0;
  endfor;
end;

-- ONE CYCLE
-- input: with stage 2 empty, 1 or 2 is a header of that flow entering stage 1;
--        with stage 2 full, 1 refuses its header (buffer room, fence).
-- event: one of the EV_ values, or 0.
--        A loss takes effect in its own cycle: the entry stops matching from
--        the next, and the header in stage 1 is the first one refused.
-- pick: the queue whose head the allocator picks, NONE for none.
-- resolve: the outcome of the request in flight, a transfer that ends, or 0.

ruleset input: 0..2; event: 0..EV_LAST; pick: 0..NONE; resolve: 0..LEAVE do
rule "cycle"
  resolve_ok(resolve) & event_ok(event) & header_ok(input)
  & (pick = NONE | (eligible(pick) & (request_q = NONE | (resolve != 0 & resolve != LEAVE))))
  & !(event >= EV_TIMEOUT & resolve = FENCED)
  & !(stage2.valid & input = 2)
==>
var
  header: packet_t;
  match: match_t;
  next_stage: stage_t;
  committed: boolean;
  commit_q: choice_t;
  commit_flow: flow_t;
  start_cells: array [saq_t] of cells_t;
  start_dq_cells: cells_t;
  next_cam: cam_t;
  next_marker: marker_table_t;
  xoff_q: choice_t;
  slot: choice_t;
  release: choice_t;
  target: queue_t;
  granted: packet_t;
  discard: boolean;
  entering: boolean;
  next_req: request_t;
  start_xoff: boolean;
  found: choice_t;
  losing: choice_t;
  refusing: boolean;
begin
  next_cam := cam;
  next_marker := marker;
  committed := false;
  commit_q := NONE;
  xoff_q := NONE;
  slot := NONE;
  next_req.valid := false;
  undefine next_req.prefix;
  undefine next_req.start_xoff;
  for k: saq_t do start_cells[k] := saq_cells(k); endfor;
  start_dq_cells := dq_cells();
  losing := NONE;
  if event >= EV_LOSE then losing := event - EV_LOSE; endif;

  -- STAGE 1
  for k: saq_t do match[k] := false; endfor;
  next_stage.valid := false;
  undefine next_stage.pkt;
  undefine next_stage.match;
  undefine next_stage.refuse;
  if !stage2.valid & input != 0 then
    header.flow := input;
    header.num := sent[input];
    for k: saq_t do match[k] := entry_matches(k, input); endfor;
    next_stage.valid := true;
    next_stage.pkt := header;
    next_stage.match := match;
    next_stage.refuse := false;
  endif;

  -- STAGE 2
  if stage2.valid then
    target := select(stage2.match);
    commit_flow := stage2.pkt.flow;
    if input = 0 & !stage2.refuse & depth[target] < QCAP then
      if target = NSAQ then
        committed := true;
      elsif start_cells[target] + cells(commit_flow) <= BOUND then
        committed := true;
      endif;
    endif;
    if committed then
      commit_q := target;
      sent[commit_flow] := sent[commit_flow] + 1;
    endif;
  endif;

  -- MARKERS
  for k: saq_t do
    if cam[k].valid & cam[k].blocked then
      if !blocked(marker[k].parent) & marker[k].ahead = 0 then
        next_cam[k].blocked := false;
        undefine next_marker[k];
      endif;
    endif;
  endfor;

  -- INTERNAL XOFF AND XON
  -- An XOFF without an exact entry becomes a request, written in the next cycle.
  if event = EV_XOFF then
    ox_xoff_last := true;
    xoff_q := exact_entry(PFX_OX);
    if xoff_q != NONE then
      next_cam[xoff_q].xoff := true;
    else
      next_req.valid := true;
      next_req.prefix := PFX_OX;
      next_req.start_xoff := true;
    endif;
  elsif event = EV_XON then
    ox_xoff_last := false;
    found := exact_entry(PFX_OX);
    if found != NONE then next_cam[found].xoff := false; endif;
  endif;

  -- LOST ENTRY
  -- Every header from the loss on is refused until the lost SAQ is empty,
  -- counting the commit of this cycle, so that none overtakes its packets.
  if losing != NONE then
    next_cam[losing].lost := true;
    next_cam[losing].xoff := false;
    drops := drops + 1;
  endif;
  refusing := false;
  for k: saq_t do
    if cam[k].valid & (cam[k].lost | losing = k) then
      if !saq_empty(k) | commit_q = k then refusing := true; endif;
    endif;
  endfor;
  if next_stage.valid & refusing & LOST_REFUSES_HEADERS then
    next_stage.refuse := true;
  endif;

  -- ALLOCATION WRITE CYCLE
  if alloc_req.valid then
    if !REQUEST_RECHECKED | exact_entry(alloc_req.prefix) = NONE then
      start_xoff := alloc_req.start_xoff;
      if EVENTS_MEET_REQUEST & alloc_req.prefix = PFX_OX then
        if event = EV_XOFF then
          start_xoff := true;
        elsif event = EV_XON then
          start_xoff := false;
        endif;
      endif;
      allocate(alloc_req.prefix, start_xoff, commit_q, slot, next_cam, next_marker);
    endif;
  endif;

  -- DETECTION
  if detect_pending & !next_req.valid then
    detect_pending := false;
    if exact_entry(PFX_O) = NONE then
      next_req.valid := true;
      next_req.prefix := PFX_O;
      next_req.start_xoff := false;
    endif;
  endif;
  if committed & commit_q = NSAQ then
    if start_dq_cells + cells(commit_flow) >= DETECT & exact_entry(PFX_O) = NONE then
      detect_pending := true;
    endif;
  endif;

  -- The stage-1 match was taken before the new entry existed.
  if RECOMPUTE_NEW_ENTRY & next_stage.valid & slot != NONE then
    next_stage.match[slot] := matches(next_cam[slot].prefix, header.flow);
  endif;

  -- RELEASE, lowest entry first
  release := NONE;
  for k: saq_t do
    if release = NONE & cam[k].valid then
      if depth[k] = 0 & !owns_xfer(k) & !cam[k].blocked & !cam[k].xoff
         & !link_xoff[k] & xoff_q != k
         & !(XON_BEFORE_RELEASE & xon_owed[k])
         & !(STAGE1_HOLDS_ENTRY & match[k])
         & !(HIT_WINS_RELEASE & stage2.valid & stage2.match[k]) then
        release := k;
      endif;
    endif;
  endfor;

  -- HEAD DISCARD
  -- The head is held out of the pick for two cycles first, so that no pick
  -- made in the timeout cycle can still be on its way. The drop is decided
  -- on a cycle in which the head is not busy and not dequeued, and it is
  -- made in the next cycle if the head is still held back.
  if armed then
    armed := false;
    if timed_out != NONE then
      dequeue(timed_out, false, next_cam, next_marker);
      timed_out := NONE;
      hold := 0;
    endif;
  elsif timed_out != NONE & hold = 2 then
    discard := !BUSY_HOLDS_DISCARD | request_q != timed_out;
    if request_q = timed_out & (resolve = GRANT | resolve = FENCED) then
      discard := false;
    endif;
    armed := discard;
  elsif timed_out != NONE then
    hold := 2;
  endif;
  if event >= EV_TIMEOUT & event < EV_LOSE then
    timed_out := event - EV_TIMEOUT;
    hold := 1;
    drops := drops + 1;
  endif;

  -- GRANT OR REFUSAL
  if resolve = GRANT | resolve = FENCED then
    target := request_q;
    assert depth[target] > 0 "grant of a head that has gone";
    granted := queue[target][0];
    assert granted = request_pkt "grant sends a packet other than the one requested";
    dequeue(target, true, next_cam, next_marker);
    if timed_out = target then
      timed_out := NONE;
      hold := 0;
      armed := false;
    endif;
    if resolve = GRANT then
      assert granted.num >= expect[granted.flow] "flow reordered";
      expect[granted.flow] := granted.num + 1;
      xfer[nxfer].owner := target;
      xfer[nxfer].flow := granted.flow;
      nxfer := nxfer + 1;
    else
      drops := drops + 1;
    endif;
  endif;
  if resolve != 0 & resolve != LEAVE then
    request_q := NONE;
    undefine request_pkt;
  elsif resolve = LEAVE then
    for i := 0 to NXFER - 2 do
      if i + 1 < nxfer then xfer[i] := xfer[i + 1]; endif;
    endfor;
    nxfer := nxfer - 1;
    undefine xfer[nxfer];
  endif;

  -- PICK
  if pick != NONE then
    request_q := pick;
    request_pkt := queue[pick][0];
  endif;

  -- LINK XOFF AND XON
  if event = EV_SEND_XON then
    target := NSAQ;
    for k := NSAQ - 1 to 0 by -1 do
      if xon_owed[k] then target := k; endif;
    endfor;
    upstream[cam[target].prefix] := UP_OPEN;
    xon_owed[target] := false;
  elsif event = EV_HOLD then
    for p: prefix_e do
      if upstream[p] = UP_SENT then upstream[p] := UP_HELD; endif;
    endfor;
  endif;
  for k: saq_t do
    if cam[k].valid then
      entering := false;
      if commit_q = k then
        entering := start_cells[k] + cells(commit_flow) >= IN_XOFF;
      endif;
      if entering then
        link_xoff[k] := true;
        xon_owed[k] := false;
        if upstream[cam[k].prefix] = UP_OPEN then
          upstream[cam[k].prefix] := UP_SENT;
        endif;
      elsif link_xoff[k] & start_cells[k] <= IN_XON then
        link_xoff[k] := false;
        xon_owed[k] := true;
      endif;
    endif;
  endfor;

  -- END OF CYCLE
  if late.valid then
    push(late.queue, late.pkt);
    late.valid := false;
    undefine late.queue;
    undefine late.pkt;
  endif;
  if committed & COMMIT_AT_LOOKUP then
    push(commit_q, stage2.pkt);
  elsif committed then
    late.valid := true;
    late.queue := commit_q;
    late.pkt := stage2.pkt;
  endif;
  if release != NONE then
    if depth[release] > 0 then
      error "packet committed to a freed entry";
    endif;
    for k: saq_t do
      if next_cam[k].valid & next_cam[k].blocked then
        assert next_marker[k].parent != release "marker parent released while the marker waits";
      endif;
    endfor;
    next_cam[release].valid := false;
    undefine next_cam[release].prefix;
    undefine next_cam[release].blocked;
    undefine next_cam[release].xoff;
    undefine next_cam[release].lost;
    undefine next_marker[release];
    link_xoff[release] := false;
    xon_owed[release] := false;
  endif;
  cam := next_cam;
  marker := next_marker;
  stage2 := next_stage;
  alloc_req := next_req;
end;
end;

-- PROPERTIES

invariant "a blocked SAQ has a marker"
  forall k: saq_t do
    cam[k].valid & cam[k].blocked -> !isundefined(marker[k].parent)
  end;

invariant "no two entries hold one prefix"
  !(cam[0].valid & cam[1].valid & !cam[0].lost & !cam[1].lost & cam[0].prefix = cam[1].prefix);

invariant "packets sit only in valid entries of their own prefix"
  forall k: saq_t do
    (depth[k] > 0 | owns_xfer(k) | request_q = k -> cam[k].valid)
    & forall i: 0..QCAP-1 do
        i < depth[k] -> matches(cam[k].prefix, queue[k][i].flow)
      end
  end;

invariant "no SAQ past its bound"
  forall k: saq_t do
    cam[k].valid -> saq_cells(k) <= BOUND
  end;

invariant "a stage-2 match names only valid entries"
  stage2.valid -> forall k: saq_t do stage2.match[k] -> cam[k].valid end;

invariant "an entry in Xoff follows an XOFF for its prefix"
  forall k: saq_t do
    cam[k].valid & cam[k].xoff -> cam[k].prefix = PFX_OX & ox_xoff_last
  end;

liveness "every packet leaves the input"
  sent[1] = NPF & sent[2] = NPF & nxfer = 0
  & forall q: queue_t do depth[q] = 0 end;
