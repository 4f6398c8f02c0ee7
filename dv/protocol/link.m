-- =============================================================================
-- link.m : control link, history ring and credit protocol
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  CLASSES    : 2;
  SEQ        : 8;
  RTT        : 1;
  LOSS_RUN   : 3;
  MAX_CELLS  : 2;
  CAPACITY   : 1;
  FC_MOD     : 2;
  AUDIT_MIN  : 4;
  QUEUE_OPS  : 10;
  WINDOW     : 6;
  WINDOW_RES : 4;
  HALF       : 3;
  STALL_MAX  : 4;

type
  class_t    : 0 .. CLASSES - 1;
  class_opt  : 0 .. CLASSES;
  seq_t      : 0 .. SEQ - 1;
  count_t    : 0 .. 7;
  flight_t   : 0 .. 15;
  fc_t       : 0 .. FC_MOD - 1;
  qindex_t   : 0 .. QUEUE_OPS - 1;
  qcount_t   : 0 .. QUEUE_OPS;
  credit_t   : 0 .. CAPACITY;
  timer_t    : 0 .. AUDIT_MIN;
  pipe_t     : 0 .. RTT - 1;
  engine_t   : 0 .. 1;

  mode_t     : enum { IQ64, CIOQ2 };
  op_kind_t  : enum { RESOLVE, SNAPSHOT, ARRIVAL };
  outcome_t  : enum { APPLIED, MISSED, AMBIGUOUS };

  grant_t : record
    valid : boolean;
    cls   : class_t;
  end;

  grants_t : array [engine_t] of grant_t;

  ring_entry_t : record
    grant   : grants_t;
    applied : boolean;
  end;

  ingress_t : record
    seq    : seq_t;
    count  : 0 .. 2;
    arr    : array [0 .. 1] of class_t;
    snap   : count_t;
    status : array [0 .. 2] of boolean;
    fc     : fc_t;
    empty  : boolean;
  end;

  op_t : record
    kind    : op_kind_t;
    pos     : seq_t;
    outcome : outcome_t;
    cls     : class_t;
    snap    : count_t;
    later   : count_t;
  end;

  entry_t : record
    image  : count_t;
    flight : flight_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  mode        : mode_t;
  slot        : seq_t;

  -- block
  bank        : array [class_t] of entry_t;
  next_pos    : seq_t;
  queue       : array [qindex_t] of op_t;
  queue_count : qcount_t;
  ring        : array [seq_t] of ring_entry_t;
  delay_a     : grant_t;
  request_b   : grant_t;
  grant_word  : grants_t;

  -- credits
  credit      : array [class_t] of credit_t;
  ret_pending : array [class_t] of 0 .. 7;
  ret_now     : array [class_t] of 0 .. 7;
  fc_seen     : array [class_t] of fc_t;
  audit       : array [class_t] of boolean;
  baseline    : array [class_t] of boolean;
  audit_timer : array [class_t] of timer_t;
  audit_ended : array [class_t] of boolean;

  -- line card and egress
  occupancy   : array [class_t] of count_t;
  status      : array [0 .. 2] of boolean;
  pipe        : array [pipe_t] of ingress_t;
  egress      : array [class_t] of count_t;
  fc_card     : array [class_t] of fc_t;

  -- ghosts
  loss_run    : 0 .. LOSS_RUN;
  stall       : 0 .. STALL_MAX;
  undercount  : array [class_t] of count_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function seq_add(a: seq_t; b: 0 .. 2 * SEQ): seq_t;
begin
  return (a + b) % SEQ;
end;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ - b) % SEQ;
end;

function fc_diff(a: fc_t; b: fc_t): fc_t;
begin
  return (a + FC_MOD - b) % FC_MOD;
end;

function engines(): 1 .. 2;
begin
  if mode = CIOQ2 then return 2; else return 1; endif;
end;

function cells(): 0 .. 4 * MAX_CELLS;
var total: 0 .. 4 * MAX_CELLS;
begin
  total := 0;
  for c: class_t do
    total := total + occupancy[c] + egress[c];
  endfor;
  return total;
end;

function op_cost(op: op_t): 1 .. 2;
begin
  if op.kind = RESOLVE & mode = CIOQ2 then return 2; else return 1; endif;
end;

-- Class of the pair as lps_req presents it. With one weighted class the
-- deficit never changes the choice, so no deficit is held.
procedure select_class(var request: grant_t);
begin
  undefine request;
  request.valid := false;
  for c: class_t do
    if !request.valid & bank[c].image >= 1 &
       (mode = IQ64 | (credit[c] > 0 & !audit[c])) then
      request.valid := true;
      request.cls   := c;
    endif;
  endfor;
end;

procedure commit(var request: grant_t);
var c: class_t;
begin
  if request.valid then
    c := request.cls;
    if bank[c].image >= 1 & (mode = IQ64 | credit[c] > 0) then
      bank[c].image  := bank[c].image - 1;
      bank[c].flight := bank[c].flight + 1;
      if mode = CIOQ2 then
        credit[c] := credit[c] - 1;
      endif;
    else
      undefine request;
      request.valid := false;
    endif;
  endif;
end;

-- A class waits legitimately while its credits sit in the egress buffer or
-- in an audit, so only a class with every credit back counts as backlogged.
function backlogged(): boolean;
begin
  return exists c: class_t do
    occupancy[c] > 0 &
    (mode = IQ64 | (!audit[c] & egress[c] = 0 & fc_card[c] = fc_seen[c]))
  endexists;
end;

procedure start_audit(c: class_t);
begin
  audit[c]       := true;
  baseline[c]    := false;
  audit_timer[c] := 0;
  credit[c]      := 0;
end;

-- =============================================================================
-- Operation window
-- =============================================================================

procedure serve(op: op_t);
var c: class_t;
begin
  switch op.kind
  case RESOLVE:
    if isundefined(ring[op.pos].applied) then
      error "resolution of a ring position that holds no departed word";
    endif;
    for e: engine_t do
      if ring[op.pos].grant[e].valid then
        c := ring[op.pos].grant[e].cls;
        if bank[c].flight = 0 then
          error "resolution with no grant in flight";
        endif;
        bank[c].flight := bank[c].flight - 1;
        switch op.outcome
        case APPLIED:
          if !ring[op.pos].applied then
            error "grant resolved as applied that the card never applied";
          endif;
        case MISSED:
          if ring[op.pos].applied then
            error "grant resolved as missed that the card applied";
          endif;
          bank[c].image := bank[c].image + 1;
          if mode = CIOQ2 then
            ret_now[c] := ret_now[c] + 1;
          endif;
        case AMBIGUOUS:
          if !ring[op.pos].applied then
            undercount[c] := undercount[c] + 1;
          endif;
          if mode = CIOQ2 then
            start_audit(c);
          endif;
        endswitch;
      endif;
    endfor;
    undefine ring[op.pos];

  case SNAPSHOT:
    c := op.cls;
    if op.snap >= bank[c].flight then
      bank[c].image := op.snap - bank[c].flight;
    else
      bank[c].image := 0;
    endif;
    undercount[c] := op.later;

  case ARRIVAL:
    bank[op.cls].image := bank[op.cls].image + 1;
  endswitch;
end;

procedure pop();
begin
  for i: qindex_t do
    if i < QUEUE_OPS - 1 then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  undefine queue[QUEUE_OPS - 1];
  queue_count := queue_count - 1;
end;

-- Serve queue head while it fits. An operation that does not fit the
-- remaining budget waits, so a CIOQ2 resolution never straddles the split.
procedure window(budget: 0 .. WINDOW; var used: 0 .. WINDOW;
                 var resolutions: 0 .. WINDOW_RES);
var stop: boolean;
begin
  stop := false;
  while !stop & queue_count > 0 do
    if used + op_cost(queue[0]) > budget then
      stop := true;
    elsif queue[0].kind = RESOLVE & resolutions = WINDOW_RES then
      stop := true;
    else
      used := used + op_cost(queue[0]);
      if queue[0].kind = RESOLVE then
        resolutions := resolutions + 1;
      endif;
      serve(queue[0]);
      pop();
    endif;
  endwhile;
end;

procedure push(op: op_t);
begin
  if queue_count = QUEUE_OPS then
    error "operation queue overflow";
  endif;
  queue[queue_count] := op;
  queue_count := queue_count + 1;
end;

-- =============================================================================
-- Word sampling
-- =============================================================================

procedure sample_word(word: ingress_t);
var
  op       : op_t;
  position : seq_t;
  age      : seq_t;
  k        : class_t;
begin
  if word.seq != seq_diff(slot, RTT) then
    error "good word with an unexpected seq";
  endif;

  -- resolutions
  position := next_pos;
  while position != seq_add(word.seq, 1) do
    undefine op;
    op.kind := RESOLVE;
    op.pos  := position;
    age     := seq_diff(word.seq, position);
    if age <= 2 then
      if word.status[age] then
        op.outcome := APPLIED;
      else
        op.outcome := MISSED;
      endif;
    else
      op.outcome := AMBIGUOUS;
    endif;
    push(op);
    position := seq_add(position, 1);
  endwhile;
  next_pos := seq_add(word.seq, 1);

  -- snapshot
  undefine op;
  op.kind := SNAPSHOT;
  op.cls  := word.seq % CLASSES;
  op.snap := word.snap;
  op.later := 0;
  push(op);

  -- arrivals
  for i: 0 .. 1 do
    if i < word.count then
      undefine op;
      op.kind := ARRIVAL;
      op.cls  := word.arr[i];
      push(op);
    endif;
  endfor;

  -- egress count
  if mode = CIOQ2 then
    k := word.seq % CLASSES;
    if audit[k] & !baseline[k] then
      fc_seen[k]  := word.fc;
      baseline[k] := true;
    else
      ret_now[k] := ret_now[k] + fc_diff(word.fc, fc_seen[k]);
      fc_seen[k] := word.fc;
    endif;
    if audit[k] & audit_timer[k] = AUDIT_MIN & word.empty then
      audit[k]       := false;
      audit_ended[k] := true;
      credit[k]      := CAPACITY;
      undefine baseline[k];
      undefine audit_timer[k];
    endif;
  endif;
end;

-- Returns of the previous slot, added after engine A has sampled
procedure add_returns();
begin
  for c: class_t do
    if !audit[c] then
      if credit[c] + ret_pending[c] > CAPACITY then
        error "credit returns above the capacity";
      endif;
      credit[c] := credit[c] + ret_pending[c];
    endif;
    ret_pending[c] := 0;
  endfor;
end;

-- =============================================================================
-- Line card
-- =============================================================================

procedure card(lost: boolean; first: class_opt; second: class_opt);
var
  word : ingress_t;
  c    : class_t;
begin
  -- apply the grant word of this slot
  if !lost then
    for e: engine_t do
      if grant_word[e].valid then
        c := grant_word[e].cls;
        if occupancy[c] = 0 then
          error "phantom grant";
        endif;
        occupancy[c] := occupancy[c] - 1;
        if mode = CIOQ2 then
          egress[c] := egress[c] + 1;
        endif;
      endif;
    endfor;
  endif;
  ring[slot].applied := !lost;
  status[2] := status[1];
  status[1] := status[0];
  status[0] := !lost;

  -- ingress word of this slot
  undefine word;
  word.seq    := slot;
  word.snap   := occupancy[slot % CLASSES];
  word.status := status;
  word.count  := 0;
  if first != CLASSES then
    word.arr[0]         := first;
    word.count          := 1;
    occupancy[first]    := occupancy[first] + 1;
    if second != CLASSES then
      word.arr[1]       := second;
      word.count        := 2;
      occupancy[second] := occupancy[second] + 1;
    endif;
  endif;
  if mode = CIOQ2 then
    word.fc    := fc_card[slot % CLASSES];
    word.empty := egress[slot % CLASSES] = 0;
  endif;

  for i: pipe_t do
    if i < RTT - 1 then
      pipe[i] := pipe[i + 1];
    endif;
  endfor;
  pipe[RTT - 1] := word;
end;

-- =============================================================================
-- Canonical form
-- =============================================================================

-- Shift every sequence number by a multiple of CLASSES and every egress count
-- by its last seen value. Both are symmetries of the protocol, and the shift
-- keeps the state space from growing with SEQ and FC_MOD.
procedure normalize();
var
  shift : seq_t;
  old   : array [seq_t] of ring_entry_t;
  fc    : fc_t;
  c     : class_t;
begin
  shift := slot - slot % CLASSES;
  if shift != 0 then
    old := ring;
    for p: seq_t do
      ring[p] := old[seq_add(p, shift)];
    endfor;
    slot     := seq_diff(slot, shift);
    next_pos := seq_diff(next_pos, shift);
    for i: qindex_t do
      if i < queue_count & queue[i].kind = RESOLVE then
        queue[i].pos := seq_diff(queue[i].pos, shift);
      endif;
    endfor;
    for i: pipe_t do
      pipe[i].seq := seq_diff(pipe[i].seq, shift);
    endfor;
  endif;

  if mode = CIOQ2 then
    for k: class_t do
      fc := fc_seen[k];
      fc_seen[k] := 0;
      fc_card[k] := fc_diff(fc_card[k], fc);
      for i: pipe_t do
        if pipe[i].seq % CLASSES = k then
          pipe[i].fc := fc_diff(pipe[i].fc, fc);
        endif;
      endfor;
    endfor;
  endif;
end;

-- =============================================================================
-- Slot
-- =============================================================================

ruleset
  ingress_lost : boolean;
  grant_lost   : boolean;
  first        : class_opt;
  second       : class_opt;
  freed        : class_opt
do
  rule "slot"
    (!ingress_lost | loss_run < LOSS_RUN) &
    (first != CLASSES | second = CLASSES) &
    cells() + (first != CLASSES ? 1 : 0) + (second != CLASSES ? 1 : 0)
      <= MAX_CELLS &
    (freed = CLASSES | (mode = CIOQ2 & egress[freed] > 0))
  ==>
  var
    request_a   : grant_t;
    next_word   : grants_t;
    used        : 0 .. WINDOW;
    resolutions : 0 .. WINDOW_RES;
    word        : ingress_t;
  begin
    -- sample the ingress word
    word := pipe[0];
    if ingress_lost then
      loss_run := loss_run + 1;
      for i: 0 .. 1 do
        if i < word.count then
          undercount[word.arr[i]] := undercount[word.arr[i]] + 1;
          for j: qindex_t do
            if j < queue_count & queue[j].kind = SNAPSHOT &
               queue[j].cls = word.arr[i] then
              queue[j].later := queue[j].later + 1;
            endif;
          endfor;
        endif;
      endfor;
    else
      loss_run := 0;
      sample_word(word);
    endif;
    if mode = CIOQ2 then
      for c: class_t do
        if audit[c] & audit_timer[c] < AUDIT_MIN then
          audit_timer[c] := audit_timer[c] + 1;
        endif;
      endfor;
    endif;

    -- engine A samples, then the returns of the last slot are added
    select_class(request_a);
    if mode = CIOQ2 then
      add_returns();
    endif;

    -- window, with engine B between its halves
    used        := 0;
    resolutions := 0;
    undefine next_word;
    next_word[1].valid := false;
    if mode = CIOQ2 then
      window(HALF, used, resolutions);
      commit(request_b);
      next_word[1] := request_b;
      select_class(request_b);
    endif;
    window(WINDOW, used, resolutions);
    commit(request_a);

    -- Progress is counted over loss-free slots only. A loss on every
    -- rotation of one snapshot position starves its VOQ for good.
    if request_a.valid | next_word[1].valid | !backlogged() |
       ingress_lost | grant_lost then
      stall := 0;
    elsif stall = STALL_MAX then
      error "backlogged pair not granted";
    else
      stall := stall + 1;
    endif;
    -- Drop the returns of a class whose audit ended in this slot, because the
    -- capacity written at the end already counts them.
    if mode = CIOQ2 then
      for c: class_t do
        if audit_ended[c] then
          ret_pending[c] := 0;
        else
          ret_pending[c] := ret_now[c];
        endif;
        ret_now[c]     := 0;
        audit_ended[c] := false;
      endfor;
    endif;

    -- line card and egress
    if freed != CLASSES then
      egress[freed]  := egress[freed] - 1;
      fc_card[freed] := (fc_card[freed] + 1) % FC_MOD;
    endif;
    card(grant_lost, first, second);

    -- grant word of the next slot, written to the ring before it departs
    next_word[0] := delay_a;
    delay_a      := request_a;
    grant_word   := next_word;
    slot         := seq_add(slot, 1);
    if !isundefined(ring[slot].applied) then
      error "ring position rewritten before it was resolved";
    endif;
    ring[slot].grant   := grant_word;
    ring[slot].applied := false;
    normalize();
  end;
endruleset;

-- =============================================================================
-- Start
-- =============================================================================

-- Link up at slot 0, with the words of the slots before it already resolved
ruleset start_mode : mode_t do
  startstate "up"
  begin
    undefine queue;
    undefine ring;
    undefine pipe;
    undefine baseline;
    undefine audit_timer;

    mode        := start_mode;
    slot        := 0;
    next_pos    := seq_diff(0, RTT);
    queue_count := 0;
    loss_run    := 0;
    stall       := 0;
    status[0]   := false;
    status[1]   := false;
    status[2]   := false;

    for c: class_t do
      bank[c].image  := 0;
      bank[c].flight := 0;
      occupancy[c]   := 0;
      undercount[c]  := 0;
      credit[c]      := CAPACITY;
      ret_pending[c] := 0;
      ret_now[c]     := 0;
      fc_seen[c]     := 0;
      audit[c]       := false;
      audit_ended[c] := false;
      egress[c]      := 0;
      fc_card[c]     := 0;
    endfor;

    undefine delay_a;
    delay_a.valid := false;
    undefine request_b;
    request_b.valid := false;
    for e: engine_t do
      undefine grant_word[e];
      grant_word[e].valid := false;
    endfor;

    for p: 0 .. RTT do
      ring[seq_diff(0, p)].grant   := grant_word;
      ring[seq_diff(0, p)].applied := p > 0;
    endfor;
    for i: pipe_t do
      pipe[i].seq       := seq_diff(0, RTT - i);
      pipe[i].count     := 0;
      pipe[i].snap      := 0;
      pipe[i].status[0] := true;
      pipe[i].status[1] := true;
      pipe[i].status[2] := true;
      if start_mode = CIOQ2 then
        pipe[i].fc    := 0;
        pipe[i].empty := true;
      endif;
    endfor;
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

function pending(c: class_t): 0 .. 15;
var total: 0 .. 15;
begin
  total := 0;
  if delay_a.valid & delay_a.cls = c then total := total + 1; endif;
  for p: seq_t do
    if !isundefined(ring[p].applied) & !ring[p].applied then
      for e: engine_t do
        if ring[p].grant[e].valid & ring[p].grant[e].cls = c then
          total := total + 1;
        endif;
      endfor;
    endif;
  endfor;
  return total;
end;

function unserved(c: class_t): 0 .. 15;
var total: 0 .. 15;
begin
  total := 0;
  for i: qindex_t do
    if i < queue_count & queue[i].kind = ARRIVAL & queue[i].cls = c then
      total := total + 1;
    endif;
  endfor;
  for i: pipe_t do
    for j: 0 .. 1 do
      if j < pipe[i].count & pipe[i].arr[j] = c then
        total := total + 1;
      endif;
    endfor;
  endfor;
  return total;
end;

invariant "image exact apart from recorded loss"
  forall c: class_t do
    bank[c].image + undercount[c] + unserved(c) + pending(c) = occupancy[c]
  endforall;

invariant "credits conserved"
  mode = CIOQ2 ->
  forall c: class_t do
    audit[c] ? credit[c] = 0
             : credit[c] + ret_pending[c] + pending(c) + egress[c] +
               fc_diff(fc_card[c], fc_seen[c]) = CAPACITY
  endforall;

