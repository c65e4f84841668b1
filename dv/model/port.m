-- Input queue lookup, allocation, markers and release of one port, one rule per cycle.

const
  NPF: 3;            -- packets per flow
  QCAP: 3;           -- packets a queue can hold
  NXFER: 2;          -- granted packets still leaving the input
  NSAQ: 2;

  -- Design rules, each can be turned off to show the case it covers.
  COMMIT_AT_LOOKUP: true;     -- counts rise in the lookup cycle
  HIT_WINS_RELEASE: true;     -- a lookup hit keeps an entry that could be released
  PARENT_UNBLOCKED: true;     -- a new SAQ starts unblocked only under an unblocked parent

type
  flow_t: 1..2;               -- flow 1 routes o.x, flow 2 routes o.y
  num_t: 0..NPF;
  saq_t: 0..NSAQ-1;
  queue_t: 0..NSAQ;           -- NSAQ is the detection queue DQ[o]
  prefix_e: enum { PFX_O, PFX_OX };   -- prefix o of length 1, o.x of length 2
  depth_t: 0..QCAP;

  packet_t: record
    flow: flow_t;
    num: 0..NPF-1;
  end;

  entry_t: record
    valid: boolean;
    prefix: prefix_e;
    blocked: boolean;
    xoff: boolean;
  end;

  marker_t: record
    parent: queue_t;
    ahead: depth_t;           -- packets of the parent still before the marker
  end;

  xfer_t: record
    pkt: packet_t;
    owner: queue_t;
  end;

  pending_t: record
    valid: boolean;
    pkt: packet_t;
    queue: queue_t;
  end;

var
  cam: array [saq_t] of entry_t;
  marker: array [saq_t] of marker_t;
  queue: array [queue_t] of array [0..QCAP-1] of packet_t;
  depth: array [queue_t] of depth_t;
  xfer: array [0..NXFER-1] of xfer_t;
  nxfer: 0..NXFER;
  detect_pending: boolean;
  late: array [0..1] of pending_t;    -- only used without COMMIT_AT_LOOKUP
  sent: array [flow_t] of num_t;
  delivered: array [flow_t] of num_t;

-- LOOKUP

function matches(p: prefix_e; f: flow_t): boolean;
begin
  return p = PFX_O | f = 1;
end;

function lookup(f: flow_t): queue_t;
var best: queue_t;
begin
  best := NSAQ;
  for k: saq_t do
    if cam[k].valid & matches(cam[k].prefix, f) then
      if best = NSAQ then
        best := k;
      elsif cam[k].prefix = PFX_OX then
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
      if cam[k].valid & cam[k].prefix = PFX_O then q := k; endif;
    endfor;
  endif;
  return q;
end;

function exact_entry(p: prefix_e): queue_t;
var q: queue_t;
begin
  q := NSAQ;
  for k: saq_t do
    if cam[k].valid & cam[k].prefix = p then q := k; endif;
  endfor;
  return q;
end;

function free_entry(): queue_t;
var q: queue_t;
begin
  q := NSAQ;
  for k: saq_t do
    if !cam[k].valid then q := k; endif;
  endfor;
  return q;
end;

function blocked(q: queue_t): boolean;
begin
  return q != NSAQ & cam[q].blocked;
end;

function in_transfer(q: queue_t): boolean;
begin
  for i := 0 to NXFER - 1 do
    if i < nxfer & xfer[i].owner = q then return true; endif;
  endfor;
  return false;
end;

function eligible(q: queue_t): boolean;
begin
  if depth[q] = 0 then return false; endif;
  if q = NSAQ then return true; endif;
  return !cam[q].blocked & !cam[q].xoff;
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

procedure free_slot(k: saq_t);
begin
  cam[k].valid := false;
  undefine cam[k].prefix;
  undefine cam[k].blocked;
  undefine cam[k].xoff;
  undefine marker[k];
end;

-- INITIAL STATE

startstate
begin
  for k: saq_t do
    cam[k].valid := false;
    undefine cam[k].prefix;
    undefine cam[k].blocked;
    undefine cam[k].xoff;
  endfor;
  undefine marker;
  undefine queue;
  for q: queue_t do depth[q] := 0; endfor;
  undefine xfer;
  nxfer := 0;
  detect_pending := false;
  for i := 0 to 1 do
    late[i].valid := false;
    undefine late[i].pkt;
    undefine late[i].queue;
  endfor;
  for f: flow_t do
    sent[f] := 0;
    delivered[f] := 0;
  endfor;
end;

-- ONE CYCLE
-- hdr: 0 none, else the flow whose header is looked up.
-- event: 0 none, 1 internal XOFF o.x naming this input, 2 internal XON o.x,
--        3 detection on DQ[o], 4 internal XOFF and detection together.
-- grant: 0 .. NSAQ-1 a SAQ, NSAQ the DQ, NSAQ+1 none.
-- leave: the oldest granted packet leaves the input.

ruleset hdr: 0..2; event: 0..4; grant: 0..NSAQ+1; leave: boolean do
rule "cycle"
  (hdr = 0 | (sent[hdr] < NPF & depth[lookup(hdr)] < QCAP))
  & (grant = NSAQ + 1 | eligible(grant))
  & (grant = NSAQ + 1 | nxfer < NXFER | leave)
  & (!leave | nxfer > 0)
  & (event < 3 | depth[NSAQ] > 0 | (!COMMIT_AT_LOOKUP & late[1].valid))
==>
var
  hit: queue_t;
  pkt: packet_t;
  next_cam: array [saq_t] of entry_t;
  next_marker: array [saq_t] of marker_t;
  commit_q: queue_t;
  committed: boolean;
  xoff_q: queue_t;
  alloc_done: boolean;
  new_k: queue_t;
  parent: queue_t;
  ahead: depth_t;
  want_detect: boolean;
  granted: packet_t;
  release: array [saq_t] of boolean;
  leaving: xfer_t;
begin
  next_cam := cam;
  next_marker := marker;
  committed := false;
  undefine commit_q;
  xoff_q := NSAQ;
  alloc_done := false;

  -- LOOKUP AND COMMIT
  if hdr != 0 then
    undefine pkt;
    pkt.flow := hdr;
    pkt.num := sent[hdr];
    sent[hdr] := sent[hdr] + 1;
    hit := lookup(hdr);
    if COMMIT_AT_LOOKUP then
      committed := true;
      commit_q := hit;
    else
      assert !late[0].valid "late commit pipeline full";
      late[0].valid := true;
      late[0].pkt := pkt;
      late[0].queue := hit;
    endif;
  endif;

  -- MARKERS, against the state at the start of the cycle
  for k: saq_t do
    if cam[k].valid & cam[k].blocked then
      if marker[k].parent != NSAQ then
        assert cam[marker[k].parent].valid "marker parent released";
      endif;
      if !blocked(marker[k].parent) & marker[k].ahead = 0 then
        next_cam[k].blocked := false;
        undefine next_marker[k];
      endif;
    endif;
  endfor;

  -- INTERNAL XOFF AND XON
  if event = 1 | event = 4 then
    xoff_q := exact_entry(PFX_OX);
    if xoff_q != NSAQ then
      next_cam[xoff_q].xoff := true;
    else
      new_k := free_entry();
      if new_k != NSAQ then
        parent := parent_of(PFX_OX);
        ahead := depth[parent];
        if committed & commit_q = parent then ahead := ahead + 1; endif;
        next_cam[new_k].valid := true;
        next_cam[new_k].prefix := PFX_OX;
        next_cam[new_k].xoff := true;
        if ahead = 0 & (!PARENT_UNBLOCKED | !blocked(parent)) then
          next_cam[new_k].blocked := false;
        else
          next_cam[new_k].blocked := true;
          next_marker[new_k].parent := parent;
          next_marker[new_k].ahead := ahead;
        endif;
        alloc_done := true;
      endif;
    endif;
  elsif event = 2 then
    xoff_q := exact_entry(PFX_OX);
    if xoff_q != NSAQ then next_cam[xoff_q].xoff := false; endif;
    xoff_q := NSAQ;
  endif;

  -- DETECTION, one allocation per cycle
  want_detect := detect_pending | event >= 3;
  if want_detect & !alloc_done then
    detect_pending := false;
    if exact_entry(PFX_O) = NSAQ then
      new_k := free_entry();
      if new_k != NSAQ then
        parent := parent_of(PFX_O);
        ahead := depth[parent];
        if committed & commit_q = parent then ahead := ahead + 1; endif;
        next_cam[new_k].valid := true;
        next_cam[new_k].prefix := PFX_O;
        next_cam[new_k].xoff := false;
        if ahead = 0 & (!PARENT_UNBLOCKED | !blocked(parent)) then
          next_cam[new_k].blocked := false;
        else
          next_cam[new_k].blocked := true;
          next_marker[new_k].parent := parent;
          next_marker[new_k].ahead := ahead;
        endif;
      endif;
    endif;
  elsif want_detect then
    detect_pending := true;
  endif;

  -- RELEASE, against the state at the start of the cycle
  for k: saq_t do
    release[k] := cam[k].valid & depth[k] = 0 & !in_transfer(k)
                  & !cam[k].blocked & !cam[k].xoff & xoff_q != k;
    if HIT_WINS_RELEASE & committed & commit_q = k then release[k] := false; endif;
  endfor;

  -- GRANT
  if grant != NSAQ + 1 then
    granted := queue[grant][0];
    pop(grant);
    for k: saq_t do
      if next_cam[k].valid & next_cam[k].blocked then
        if next_marker[k].parent = grant then
          assert next_marker[k].ahead > 0 "parent dequeued past its marker";
          next_marker[k].ahead := next_marker[k].ahead - 1;
        endif;
      endif;
    endfor;
  endif;

  -- LEAVE, per-flow order is checked where packets leave the input
  if leave then
    leaving := xfer[0];
    for i := 0 to NXFER - 2 do
      if i + 1 < nxfer then xfer[i] := xfer[i + 1]; endif;
    endfor;
    nxfer := nxfer - 1;
    undefine xfer[nxfer];
    assert leaving.pkt.num = delivered[leaving.pkt.flow] "flow reordered";
    delivered[leaving.pkt.flow] := delivered[leaving.pkt.flow] + 1;
  endif;

  if grant != NSAQ + 1 then
    xfer[nxfer].pkt := granted;
    xfer[nxfer].owner := grant;
    nxfer := nxfer + 1;
  endif;

  -- LATE COMMIT, two cycles after the lookup
  if !COMMIT_AT_LOOKUP then
    if late[1].valid then
      if late[1].queue != NSAQ & !cam[late[1].queue].valid then
        error "packet committed to a freed entry";
      endif;
      push(late[1].queue, late[1].pkt);
    endif;
    late[1] := late[0];
    late[0].valid := false;
    undefine late[0].pkt;
    undefine late[0].queue;
  endif;

  -- END OF CYCLE
  if committed then push(commit_q, pkt); endif;
  for k: saq_t do
    if release[k] then
      if committed & commit_q = k then
        error "packet committed to a freed entry";
      endif;
      assert depth[k] = 0 "released with packets";
      next_cam[k].valid := false;
      undefine next_cam[k].prefix;
      undefine next_cam[k].blocked;
      undefine next_cam[k].xoff;
      undefine next_marker[k];
    endif;
  endfor;
  cam := next_cam;
  marker := next_marker;
end;
end;

-- PROPERTIES

invariant "a blocked SAQ has a marker"
  forall k: saq_t do
    cam[k].valid & cam[k].blocked -> !isundefined(marker[k].parent)
  end;

liveness "every packet leaves the input"
  delivered[1] = NPF & delivered[2] = NPF;
