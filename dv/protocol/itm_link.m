-- =============================================================================
-- itm_link.m : card control link against the scheduler link
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  VOQS           : 2;
  GRANTS         : 2;
  SEQ            : 8;
  DELAY          : 3;
  RTT_LIMIT      : DELAY + 1;
  HOLD           : 2;
  UP_THRESHOLD   : 2;
  DOWN_THRESHOLD : 2;
  DOWN_WINDOW    : 3;
  AGE_FORCE      : 6;
  RETRY          : RTT_LIMIT + 1;
  LOCK_LOSS      : 2;
  WITHHOLD       : 8;
  RECORDS        : 2;
  MAX_CELLS      : 2;
  FAULTS         : 3;
  STEADY         : 19;

type
  voq_t       : 0 .. VOQS - 1;
  voq_opt     : 0 .. VOQS;
  engine_t    : 0 .. GRANTS - 1;
  engine_opt  : 0 .. GRANTS;
  seq_t       : 0 .. SEQ - 1;
  span_t      : 0 .. SEQ;
  count_t     : 0 .. MAX_CELLS;
  flight_t    : 0 .. SEQ;
  rtt_t       : 0 .. RTT_LIMIT;
  row_index_t : 0 .. DELAY - 2;
  window_t    : 0 .. DOWN_WINDOW;

  link_t : enum { LINK_DOWN, LINK_TRAIN, LINK_MARKER, LINK_UP };
  fate_t : enum { SENT, ACCEPTED, REJECTED, TAKEN, NOT_TAKEN };
  cell_t : enum { NO_CELL, REAL_CELL, NULL_CELL };

  grants_t : array [engine_t] of voq_opt;

  -- grant word on the wire, rtt is the ghost crossbar offset of its grants
  grant_word_t : record
    seq    : seq_t;
    marker : boolean;
    grant  : grants_t;
    rtt    : rtt_t;
  end;

  -- delay line row, seq and rtt are ghosts of the word for the cell check
  row_t : record
    rc       : seq_t;
    accepted : boolean;
    echo     : boolean;
    grant    : grants_t;
    status   : array [0 .. 2] of boolean;
    seq      : seq_t;
    rtt      : rtt_t;
  end;

  ingress_t : record
    sent     : boolean;
    seq      : seq_t;
    count    : 0 .. 2;
    arr      : array [0 .. 1] of voq_t;
    snap     : count_t;
    status   : array [0 .. 2] of boolean;
    echo     : boolean;
    cell     : array [engine_t] of cell_t;
    cell_seq : seq_t;
    cell_rtt : rtt_t;
  end;

  ring_entry_t : record
    grant : grants_t;
    fate  : array [engine_t] of fate_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  slot         : seq_t;

  -- scheduler link and image
  link         : link_t;
  hold         : 0 .. HOLD;
  train        : 0 .. UP_THRESHOLD;
  last_good    : seq_t;
  want_marker  : boolean;
  marker_age   : 0 .. RETRY - 1;
  rtt          : rtt_t;
  bad          : 0 .. DOWN_THRESHOLD;
  bad_age      : window_t;
  down_window  : window_t;
  image        : array [voq_t] of count_t;
  flight       : array [voq_t] of flight_t;
  ring         : array [seq_t] of ring_entry_t;
  unresolved   : span_t;
  grant_out    : grant_word_t;

  -- grant link
  slipped      : boolean;
  wire         : grant_word_t;

  -- card
  rc           : seq_t;
  locked       : boolean;
  ever_locked  : boolean;
  error_run    : 0 .. LOCK_LOSS - 1;
  withhold     : 0 .. WITHHOLD;
  history      : array [0 .. 1] of boolean;
  line         : array [row_index_t] of row_t;
  pending      : array [voq_t] of count_t;
  fetched      : array [voq_t] of count_t;
  occupancy    : array [voq_t] of count_t;
  records      : array [0 .. RECORDS - 1] of voq_t;
  record_count : 0 .. RECORDS;
  ingress_out  : ingress_t;

  -- ghosts
  faults       : 0 .. FAULTS;
  quiet        : 0 .. STEADY;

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

function cells(): 0 .. 2 * MAX_CELLS + RECORDS;
var total: 0 .. 2 * MAX_CELLS + RECORDS;
begin
  total := record_count;
  for v: voq_t do
    total := total + occupancy[v];
  endfor;
  return total;
end;

-- Grants of the live ring still to take a cell, and arrivals sent but not
-- yet served. The image plus both equals the occupancy when it is exact.
function owed(v: voq_t): 0 .. GRANTS * SEQ + 2;
var total: 0 .. GRANTS * SEQ + 2;
begin
  total := 0;
  for p: seq_t do
    for e: engine_t do
      if !isundefined(ring[p].grant[e]) & ring[p].grant[e] = v &
         ring[p].fate[e] != TAKEN then
        total := total + 1;
      endif;
    endfor;
  endfor;
  if ingress_out.sent then
    for i: 0 .. 1 do
      if i < ingress_out.count & ingress_out.arr[i] = v then
        total := total + 1;
      endif;
    endfor;
  endif;
  return total;
end;

procedure fetch();
begin
  for v: voq_t do
    while fetched[v] < pending[v] & fetched[v] < occupancy[v] do
      fetched[v] := fetched[v] + 1;
    endwhile;
  endfor;
end;

procedure set_fate(word_seq: seq_t; e: engine_t; v: voq_t;
                   before: fate_t; after: fate_t);
begin
  if !isundefined(ring[word_seq].grant[e]) then
    if ring[word_seq].grant[e] != v | ring[word_seq].fate[e] != before then
      error "ring entry does not match the word the card holds";
    endif;
    ring[word_seq].fate[e] := after;
  endif;
end;

-- Fate of every grant of a word that the card saw or lost
procedure set_fates(word: grant_word_t; before: fate_t; after: fate_t);
begin
  for e: engine_t do
    if word.grant[e] != VOQS then
      set_fate(word.seq, e, word.grant[e], before, after);
    endif;
  endfor;
end;

-- =============================================================================
-- Scheduler
-- =============================================================================

procedure link_down();
begin
  link       := LINK_DOWN;
  hold       := HOLD;
  bad        := 0;
  unresolved := 0;
  undefine bad_age;
  undefine rtt;
  undefine ring;
  for v: voq_t do
    image[v]  := 0;
    flight[v] := 0;
  endfor;
end;

procedure resolve(word: ingress_t);
var
  x      : seq_t;
  p      : seq_t;
  age    : seq_t;
  v      : voq_t;
  span   : span_t;
  missed : boolean;
begin
  x    := seq_diff(slot, unresolved - 1);
  span := seq_diff(word.seq, x) + 1;
  if span > unresolved then
    error "ingress word covers a position that has not departed";
  endif;

  for k: 0 .. SEQ - 1 do
    if k < span then
      p   := seq_add(x, k);
      age := seq_diff(word.seq, p);
      for e: engine_t do
        if ring[p].grant[e] != VOQS then
          v := ring[p].grant[e];
          if flight[v] = 0 then
            error "resolution with no grant in flight";
          endif;
          if ring[p].fate[e] = SENT | ring[p].fate[e] = ACCEPTED then
            error "resolution of a grant that the card has not processed";
          endif;
          flight[v] := flight[v] - 1;
          missed := false;
          if age <= 2 then
            missed := !word.status[age];
            if missed & ring[p].fate[e] != REJECTED then
              error "grant resolved as missed that the card accepted";
            endif;
            if !missed & ring[p].fate[e] = REJECTED then
              error "grant resolved as applied that the card rejected";
            endif;
          endif;
          cover "ambiguous resolution" age > 2;
          if missed then
            cover "missed resolution" true;
            image[v] := image[v] + 1;
          endif;
        endif;
      endfor;
      undefine ring[p];
    endif;
  endfor;
  unresolved := unresolved - span;
end;

procedure apply_word(word: ingress_t);
var v: voq_t;
begin
  resolve(word);

  -- snapshot
  v := word.seq % VOQS;
  if word.snap < flight[v] then
    error "snapshot below the grants in flight";
  endif;
  image[v] := word.snap - flight[v];

  -- arrivals
  for i: 0 .. 1 do
    if i < word.count then
      image[word.arr[i]] := image[word.arr[i]] + 1;
    endif;
  endfor;
end;

procedure scheduler_sample(present: boolean; word: ingress_t);
var
  good : boolean;
  echo : boolean;
  q    : seq_t;
begin
  switch link
  case LINK_DOWN:
    if hold > 0 then
      hold := hold - 1;
    else
      link  := LINK_TRAIN;
      train := 0;
    endif;
  else
  endswitch;

  switch link
  case LINK_TRAIN:
    good := present;
    if present then
      good := !word.echo;
    endif;
    if !good then
      train := 0;
    elsif train > 0 & word.seq = seq_add(last_good, 1) then
      train := train + 1;
    else
      train := 1;
    endif;
    if good then
      last_good := word.seq;
    else
      undefine last_good;
    endif;
    if train = UP_THRESHOLD then
      link        := LINK_MARKER;
      want_marker := true;
      undefine train;
      undefine last_good;
    endif;

  case LINK_MARKER:
    q    := seq_diff(slot, marker_age);
    echo := false;
    if present then
      echo := word.echo & word.seq = q;
    endif;
    if echo & marker_age > RTT_LIMIT then
      link_down();
      undefine marker_age;
    elsif echo then
      link       := LINK_UP;
      rtt        := marker_age;
      unresolved := rtt + 1;
      for k: 0 .. SEQ - 1 do
        if k <= rtt then
          for e: engine_t do
            ring[seq_add(q, k)].grant[e] := VOQS;
          endfor;
        endif;
      endfor;
      bad := 0;
      undefine bad_age;
      undefine marker_age;
      apply_word(word);
    elsif marker_age = RETRY - 1 then
      want_marker := true;
    endif;

  case LINK_UP:
    -- bad-word window
    if bad > 0 then
      if bad_age + 1 >= down_window then
        bad := 0;
        undefine bad_age;
      else
        bad_age := bad_age + 1;
      endif;
    endif;

    if present then
      if word.echo then
        error "marker echo in LINK_UP";
      endif;
      if word.seq != seq_diff(slot, rtt) then
        error "ingress word with an unexpected seq in LINK_UP";
      endif;
      apply_word(word);
    else
      if bad = 0 then
        bad_age := 0;
      endif;
      bad := bad + 1;
      if bad = DOWN_THRESHOLD then
        link_down();
      endif;
    endif;

    -- ring age
    if link = LINK_UP & unresolved >= AGE_FORCE + 1 then
      cover "forced down by the ring age" true;
      link_down();
    endif;
  else
  endswitch;
end;

-- Build the grant word of the next slot and commit its grants. Grant A
-- takes the first VOQ with a count, and grant B is a free choice.
procedure scheduler_build(second: voq_opt);
var
  next   : seq_t;
  choice : grants_t;
begin
  next := seq_add(slot, 1);
  undefine grant_out;
  grant_out.seq    := next;
  grant_out.marker := false;
  for e: engine_t do
    grant_out.grant[e] := VOQS;
  endfor;

  if want_marker then
    grant_out.marker := true;
    want_marker      := false;
    marker_age       := 0;
  elsif link = LINK_MARKER then
    marker_age := marker_age + 1;
  endif;

  if link = LINK_UP then
    for e: engine_t do
      choice[e] := VOQS;
    endfor;
    for u: voq_t do
      if choice[0] = VOQS & image[u] >= 1 then choice[0] := u; endif;
    endfor;
    if choice[0] != VOQS then
      image[choice[0]] := image[choice[0]] - 1;
    endif;
    if second != VOQS & GRANTS > 1 then
      if image[second] >= 1 then
        choice[GRANTS - 1] := second;
        image[second]      := image[second] - 1;
      endif;
    endif;

    if !isundefined(ring[next].grant[0]) then
      error "ring position rewritten before it was resolved";
    endif;
    unresolved := unresolved + 1;
    for e: engine_t do
      ring[next].grant[e] := choice[e];
      if choice[e] != VOQS then
        flight[choice[e]]  := flight[choice[e]] + 1;
        ring[next].fate[e] := SENT;
        grant_out.grant[e] := choice[e];
        grant_out.rtt      := rtt;
      endif;
    endfor;
  endif;
end;

-- =============================================================================
-- Card
-- =============================================================================

-- Receipt checks, lock and the delay line write (phases 0 and 2)
procedure card_receive(present: boolean; lost: boolean; word: grant_word_t;
                       holding: boolean);
var
  row      : row_t;
  accepted : boolean;
  granted  : boolean;
  v        : voq_t;
begin
  undefine row;
  accepted := false;
  granted  := false;
  row.echo := false;

  if present & !lost & !holding then
    if word.marker then
      accepted    := true;
      locked      := true;
      ever_locked := true;
      rc          := word.seq;
      error_run   := 0;
      history[0]  := false;
      history[1]  := false;
      row.echo    := true;
    elsif !locked | word.seq = rc then
      accepted  := true;
      error_run := 0;
    elsif error_run + 1 = LOCK_LOSS then
      locked    := false;
      error_run := 0;
      withhold  := WITHHOLD;
    else
      error_run := error_run + 1;
    endif;
  endif;

  row.rc       := rc;
  row.accepted := accepted;
  if ever_locked then
    row.status[0] := accepted;
    row.status[1] := history[0];
    row.status[2] := history[1];
    history[1]    := history[0];
    history[0]    := accepted;
  else
    for k: 0 .. 2 do row.status[k] := false; endfor;
  endif;

  -- pending grants (phase 2)
  for e: engine_t do
    row.grant[e] := VOQS;
    if accepted & word.grant[e] != VOQS then
      if !locked then
        error "grant accepted while the card is unlocked";
      endif;
      v            := word.grant[e];
      granted      := true;
      row.grant[e] := v;
      pending[v]   := pending[v] + 1;
      cover "two grants pending on one VOQ" pending[v] = 2;
    endif;
  endfor;
  if granted then
    row.seq := word.seq;
    row.rtt := word.rtt;
    set_fates(word, SENT, ACCEPTED);
    fetch();
  elsif present then
    set_fates(word, SENT, REJECTED);
  endif;

  line[DELAY - 2] := row;
end;

-- Departure, snapshot, records and the ingress word of the next slot
procedure card_process(row: row_t; late: engine_opt; var late_used: boolean);
var
  v    : voq_t;
  word : ingress_t;
begin
  undefine word;

  -- departures, grant A in phase 3 and grant B in phase 4
  for e: engine_t do
    word.cell[e] := NO_CELL;
    if row.grant[e] != VOQS then
      v := row.grant[e];
      pending[v]    := pending[v] - 1;
      word.cell_seq := row.seq;
      word.cell_rtt := row.rtt;
      if occupancy[v] = 0 then
        error "phantom grant";
      elsif fetched[v] = 0 | late = e then
        late_used    := late_used | late = e;
        word.cell[e] := NULL_CELL;
        set_fate(row.seq, e, v, ACCEPTED, NOT_TAKEN);
      else
        occupancy[v] := occupancy[v] - 1;
        fetched[v]   := fetched[v] - 1;
        word.cell[e] := REAL_CELL;
        set_fate(row.seq, e, v, ACCEPTED, TAKEN);
      endif;
    endif;
  endfor;

  -- snapshot, then records of a word that is sent (phase 5)
  word.sent  := withhold = 0;
  word.count := 0;
  if word.sent then
    word.seq    := row.rc;
    word.status := row.status;
    word.echo   := row.echo;
    word.snap   := occupancy[row.rc % VOQS];
    while word.count < 2 & record_count > 0 do
      v := records[0];
      word.arr[word.count] := v;
      word.count           := word.count + 1;
      occupancy[v]         := occupancy[v] + 1;
      if record_count > 1 then
        records[0] := records[1];
      endif;
      undefine records[record_count - 1];
      record_count         := record_count - 1;
    endwhile;
  endif;
  fetch();

  ingress_out := word;
end;

-- =============================================================================
-- Canonical form
-- =============================================================================

-- Shift every sequence number by a multiple of VOQS, which keeps the
-- snapshot rotation and removes SEQ from the state count.
procedure normalize();
var
  shift : seq_t;
  old   : array [seq_t] of ring_entry_t;
begin
  shift := slot - slot % VOQS;
  if shift != 0 then
    old := ring;
    for p: seq_t do
      ring[p] := old[seq_add(p, shift)];
    endfor;
    slot := seq_diff(slot, shift);
    rc   := seq_diff(rc, shift);
    grant_out.seq := seq_diff(grant_out.seq, shift);
    if slipped then
      wire.seq := seq_diff(wire.seq, shift);
    endif;
    if !isundefined(last_good) then
      last_good := seq_diff(last_good, shift);
    endif;
    for i: row_index_t do
      line[i].rc := seq_diff(line[i].rc, shift);
      if !isundefined(line[i].seq) then
        line[i].seq := seq_diff(line[i].seq, shift);
      endif;
    endfor;
    if ingress_out.sent then
      ingress_out.seq := seq_diff(ingress_out.seq, shift);
    endif;
    if !isundefined(ingress_out.cell_seq) then
      ingress_out.cell_seq := seq_diff(ingress_out.cell_seq, shift);
    endif;
  endif;
end;

-- =============================================================================
-- Slot
-- =============================================================================

ruleset
  ingress_lost : boolean;
  grant_lost   : boolean;
  slip         : boolean;
  late         : engine_opt;
  written      : voq_opt;
  second       : voq_opt
do
  rule "slot"
    (faults < FAULTS | (!ingress_lost & !grant_lost & !slip & late = GRANTS)) &
    (!ingress_lost | ingress_out.sent) &
    (!grant_lost | !slip) &
    (late = GRANTS | (line[0].grant[late] != VOQS &
                      fetched[line[0].grant[late]] > 0)) &
    (second = VOQS | link = LINK_UP | link = LINK_MARKER) &
    (written = VOQS | (record_count < RECORDS & cells() < MAX_CELLS))
  ==>
  var
    holding   : boolean;
    present   : boolean;
    received  : grant_word_t;
    row       : row_t;
    late_used : boolean;
    fault     : boolean;
    elapsed   : seq_t;
  begin
    -- cell check at the crossbar
    for e: engine_t do
      if ingress_out.cell[e] != NO_CELL then
        elapsed := seq_diff(slot, ingress_out.cell_seq);
        if elapsed != ingress_out.cell_rtt then
          error "cell meets the crossbar configuration of another grant";
        endif;
      endif;
    endfor;

    -- scheduler samples the ingress word
    scheduler_sample(ingress_out.sent & !ingress_lost, ingress_out);

    -- grant link. A slip delays the words by one slot from here on, and
    -- a second slip ends the delay, so one word arrives late and the
    -- word of this slot is lost.
    undefine received;
    present := true;
    if slip & !slipped then
      slipped := true;
      present := false;
      wire    := grant_out;
    elsif slip then
      slipped  := false;
      received := wire;
      undefine wire;
      set_fates(grant_out, SENT, REJECTED);
    elsif slipped then
      received := wire;
      wire     := grant_out;
    else
      received := grant_out;
    endif;

    -- card, with the withhold counted from the slot after the last error
    holding := withhold > 0;
    if holding then
      withhold := withhold - 1;
    endif;
    row := line[0];
    for i: row_index_t do
      if i < DELAY - 2 then line[i] := line[i + 1]; endif;
    endfor;
    card_receive(present, grant_lost, received, holding);

    if written != VOQS then
      records[record_count] := written;
      record_count := record_count + 1;
    endif;
    late_used := false;
    card_process(row, late, late_used);
    rc := seq_add(rc, 1);

    -- scheduler builds the next grant word
    scheduler_build(second);
    slot := seq_add(slot, 1);

    -- settling after the last fault
    fault := ingress_lost | grant_lost | slip | late_used;
    if fault then
      faults := faults + 1;
      quiet  := 0;
    elsif faults = FAULTS & quiet < STEADY then
      quiet := quiet + 1;
    endif;
    normalize();
  end;
endruleset;

-- No further faults from here on, so the settling bound starts
rule "faults stop"
  faults < FAULTS
==>
begin
  faults := FAULTS;
  quiet  := 0;
end;

-- =============================================================================
-- Start
-- =============================================================================

-- A down window of 0 never counts two bad words, so the ring age is then
-- the only way down while the card withholds its words.
ruleset window_choice : 0 .. 1 do
  startstate "reset"
  begin
    undefine ring;
    undefine grant_out;
    undefine wire;
    undefine line;
    undefine records;
    undefine ingress_out;

    slot         := 0;
    link         := LINK_DOWN;
    hold         := HOLD;
    undefine train;
    undefine last_good;
    want_marker  := false;
    undefine marker_age;
    undefine rtt;
    bad          := 0;
    undefine bad_age;
    down_window  := window_choice * DOWN_WINDOW;
    unresolved   := 0;
    for v: voq_t do
      image[v]     := 0;
      flight[v]    := 0;
      pending[v]   := 0;
      fetched[v]   := 0;
      occupancy[v] := 0;
    endfor;
    grant_out.seq    := 0;
    grant_out.marker := false;
    for e: engine_t do
      grant_out.grant[e] := VOQS;
    endfor;

    slipped      := false;
    rc           := 0;
    locked       := false;
    ever_locked  := false;
    error_run    := 0;
    withhold     := 0;
    undefine history;
    record_count := 0;

    -- rows written before the card was enabled hold no word
    for i: row_index_t do
      line[i].rc       := seq_diff(0, DELAY - 1 - i);
      line[i].accepted := false;
      line[i].echo     := false;
      for e: engine_t do line[i].grant[e] := VOQS; endfor;
      for k: 0 .. 2 do line[i].status[k] := false; endfor;
    endfor;
    ingress_out.sent  := true;
    ingress_out.seq   := seq_diff(0, DELAY);
    ingress_out.count := 0;
    ingress_out.snap  := 0;
    ingress_out.echo  := false;
    for e: engine_t do ingress_out.cell[e] := NO_CELL; endfor;
    for k: 0 .. 2 do ingress_out.status[k] := false; endfor;

    faults := 0;
    quiet  := 0;
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "image never above the occupancy"
  forall v: voq_t do
    image[v] + owed(v) <= occupancy[v]
  endforall;

invariant "link up after the faults stop"
  quiet = STEADY -> link = LINK_UP;

invariant "image exact after the faults stop"
  quiet = STEADY ->
  forall v: voq_t do
    image[v] + owed(v) = occupancy[v]
  endforall;

cover "real cell" ingress_out.cell[0] = REAL_CELL;
cover "null cell" ingress_out.cell[0] = NULL_CELL;
cover "two cells in one word"
  ingress_out.cell[0] = REAL_CELL & ingress_out.cell[1] = REAL_CELL;
cover "withhold" withhold = 1;
cover "lock lost while up" withhold = WITHHOLD & link = LINK_UP;
cover "up after slip" slipped & link = LINK_UP;
cover "up on the slipped RTT after the slip ended"
  !slipped & link = LINK_UP & rtt = RTT_LIMIT;
cover "grant after slip" slipped & ingress_out.cell[0] = REAL_CELL;
cover "two records" ingress_out.count = 2;
cover "quiet" quiet = STEADY;
