-- =============================================================================
-- image.m : image bank read-modify-write and bitmap pipeline
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  ENTRIES    : 2;
  MAX_COUNT  : 3;
  MAX_FLIGHT : 2;

type
  entry_t   : 0 .. ENTRIES - 1;
  entry_opt : 0 .. ENTRIES;
  count_t   : 0 .. MAX_COUNT;
  flight_t  : 0 .. MAX_FLIGHT;
  phase_t   : 0 .. 7;

  op_kind_t : enum { ARRIVAL, APPLIED, MISSED, SNAPSHOT, COMMIT };

  op_t : record
    kind  : op_kind_t;
    entry : entry_t;
    snap  : count_t;
  end;

  -- environment choice of one queued operation, 0 for none
  choice_t : 0 .. 3 * ENTRIES + ENTRIES * (MAX_COUNT + 1);

-- =============================================================================
-- State
-- =============================================================================

var
  phase       : phase_t;
  image       : array [entry_t] of count_t;
  flight      : array [entry_t] of flight_t;
  nonempty    : array [entry_t] of boolean;
  at_least_2  : array [entry_t] of boolean;
  write_stage : op_t;
  request_a   : entry_opt;
  request_b   : entry_opt;

-- =============================================================================
-- Helpers
-- =============================================================================

function decode(choice: choice_t): op_t;
var
  op    : op_t;
  index : 0 .. 4 * ENTRIES + ENTRIES * (MAX_COUNT + 1);
begin
  undefine op;
  index := choice - 1;
  op.entry := index % ENTRIES;
  switch index / ENTRIES
  case 0: op.kind := ARRIVAL;
  case 1: op.kind := APPLIED;
  case 2: op.kind := MISSED;
  else
    op.kind := SNAPSHOT;
    op.snap := index / ENTRIES - 3;
  endswitch;
  return op;
end;

-- =============================================================================
-- Bank write stage
-- =============================================================================

procedure write_bank(op: op_t);
var e: entry_t;
begin
  e := op.entry;
  switch op.kind
  case ARRIVAL:
    if image[e] < MAX_COUNT then image[e] := image[e] + 1; endif;
  case APPLIED:
    if flight[e] > 0 then flight[e] := flight[e] - 1; endif;
  case MISSED:
    if flight[e] > 0 then flight[e] := flight[e] - 1; endif;
    if image[e] < MAX_COUNT then image[e] := image[e] + 1; endif;
  case SNAPSHOT:
    if op.snap = MAX_COUNT then
      if image[e] < MAX_COUNT - flight[e] then
        image[e] := MAX_COUNT - flight[e];
      endif;
    elsif op.snap >= flight[e] then
      image[e] := op.snap - flight[e];
    else
      image[e] := 0;
    endif;
  case COMMIT:
    if image[e] = 0 then
      error "commit of an empty VOQ";
    endif;
    image[e] := image[e] - 1;
    if flight[e] < MAX_FLIGHT then flight[e] := flight[e] + 1; endif;
  endswitch;
end;

-- =============================================================================
-- Cycle
-- =============================================================================

procedure step(served: choice_t; pick_a: entry_opt; pick_b: entry_opt);
var
  seen_ne : array [entry_t] of boolean;
  seen_a2 : array [entry_t] of boolean;
  next_ne : array [entry_t] of boolean;
  next_a2 : array [entry_t] of boolean;
  read    : op_t;
  target  : entry_opt;
  e       : entry_t;
begin
  -- write stage, with its refresh seen by this cycle's validation
  seen_ne := nonempty;
  seen_a2 := at_least_2;
  if !isundefined(write_stage.kind) then
    write_bank(write_stage);
    e := write_stage.entry;
    seen_ne[e] := image[e] >= 1;
    seen_a2[e] := image[e] >= 2;
  endif;
  next_ne := seen_ne;
  next_a2 := seen_a2;
  undefine read;

  -- request sampling reads the flops
  if phase = 4 | phase = 0 then
    for x: entry_t do
      if nonempty[x] != (image[x] >= 1) then
        error "nonempty bit wrong at request sampling";
      endif;
    endfor;
  endif;
  if phase = 4 then
    request_a := pick_a;
  endif;
  if phase = 0 then
    request_b := pick_b;
  endif;

  -- validation and commit, engine B in phase 7 and engine A in phase 3
  if phase = 7 | phase = 3 then
    for x: entry_t do
      if seen_ne[x] != (image[x] >= 1) | seen_a2[x] != (image[x] >= 2) then
        error "bitmap wrong at validation";
      endif;
    endfor;
    if phase = 7 then target := request_b; else target := request_a; endif;
    if target != ENTRIES then
      if seen_ne[target] then
        read.kind       := COMMIT;
        read.entry      := target;
        next_ne[target] := seen_a2[target];
      endif;
    endif;
    if phase = 7 then request_b := ENTRIES; else request_a := ENTRIES; endif;
  endif;

  -- window read, phases 4 to 6 and 0 to 2
  if served != 0 then
    read := decode(served);
    if read.kind = ARRIVAL then
      next_a2[read.entry] := seen_ne[read.entry];
      next_ne[read.entry] := true;
    endif;
  endif;

  nonempty    := next_ne;
  at_least_2  := next_a2;
  write_stage := read;
  phase       := (phase + 1) % 8;
end;

-- The queue head of every window cycle is free, so any order of word
-- operations that the queue can deliver is covered.
ruleset served: choice_t; pick: entry_opt do
  rule "cycle"
    (phase = 7 | phase = 3 ? served = 0 : true) &
    (phase = 4 | phase = 0 ? pick = ENTRIES | nonempty[pick] : pick = ENTRIES)
  ==>
  begin
    if phase = 4 then
      step(served, pick, ENTRIES);
    else
      step(served, ENTRIES, pick);
    endif;
  end;
endruleset;

-- =============================================================================
-- Start
-- =============================================================================

startstate "reset"
begin
  undefine write_stage;
  phase     := 4;
  request_a := ENTRIES;
  request_b := ENTRIES;
  for x: entry_t do
    image[x]      := 0;
    flight[x]     := 0;
    nonempty[x]   := false;
    at_least_2[x] := false;
  endfor;
end;
