-- SIZES

const
  WRAP: 8;
  HALF: 4;
  NEXT: 0;                    -- number of the next pretrigger
  EDGE_SEGS: 1;
  TIMEOUT: 3;                 -- timeout cycle after the pretrigger, XCHG_DEADLINE + D_MAX
  STAGES: 6;                  -- check register, transform 2, projection 2, import queue
  LAST: STAGES - 1;
  CLOSE_LATENCY: 8;           -- from the closing port cycle to xin_close at the sequencer

type
  number_t: 0..WRAP-1;
  count_t: 0..EDGE_SEGS;
  beats_t: 0..EDGE_SEGS+1;
  age_t: 0..TIMEOUT+CLOSE_LATENCY+1;

  kind_t: enum { NONE, HEADER, DATA, MARKER };
  lane_t: enum { BETWEEN, MATCHING, DROPPING };
  close_t: enum { OPEN, BY_MARKER, BY_ERROR, MISSING, TIMED_OUT };
  phase_t: enum { FREE, COLLECT, START, WALK };

  beat_t: record
    kind: kind_t;
    number: number_t;         -- header
    count: count_t;           -- marker
    bad_parity: boolean;
  end;

  view_t: record              -- the awaited event as one lane sees it
    valid: boolean;
    number: number_t;
    closed: boolean;
  end;

  state_t: record
    lane: lane_t;
    beats: beats_t;
  end;

  outcome_t: record
    import: boolean;
    index: count_t;
    close: close_t;
  end;

  token_t: record
    import: boolean;
    close: boolean;
    event: number_t;
  end;

var
  -- pretrigger stage 1
  open_valid: boolean;
  open_processed: boolean;
  open_awaited: boolean;      -- processed and the input enabled
  open_number: number_t;

  -- receiver lane
  input: beat_t;
  awaited: view_t;
  timer: 0..TIMEOUT;
  check: state_t;
  pipe: array [0..LAST] of token_t;
  xin_close: boolean;
  xin_event: number_t;

  -- sequencer
  phase: phase_t;
  event: number_t;
  awaits: boolean;
  input_closed: boolean;
  age: age_t;

  -- reference lane at the port
  ref_view: view_t;
  ref_timer: 0..TIMEOUT;
  ref_state: state_t;
  expected: outcome_t;

-- NUMBERS

function distance(later: number_t; earlier: number_t): number_t;
begin
  return (later + WRAP - earlier) % WRAP;
end;

function near(number: number_t): boolean;
begin
  return distance(NEXT, number) < HALF - 1;
end;

procedure age_number(var number: number_t);
begin
  number := (number + WRAP - 1) % WRAP;
end;

function window_ok(): boolean;
begin
  if open_valid then
    if !near(open_number) then return false; endif;
  endif;
  if input.kind = HEADER then
    if !near(input.number) then return false; endif;
  endif;
  if awaited.valid then
    if !near(awaited.number) then return false; endif;
  endif;
  if ref_view.valid then
    if !near(ref_view.number) then return false; endif;
  endif;
  if phase != FREE then
    if !near(event) then return false; endif;
  endif;
  for s: 0..LAST do
    if pipe[s].import | pipe[s].close then
      if !near(pipe[s].event) then return false; endif;
    endif;
  endfor;
  if xin_close then
    if !near(xin_event) then return false; endif;
  endif;
  return true;
end;

procedure age_numbers();
begin
  if open_valid then age_number(open_number); endif;
  if input.kind = HEADER then age_number(input.number); endif;
  if awaited.valid then age_number(awaited.number); endif;
  if ref_view.valid then age_number(ref_view.number); endif;
  if phase != FREE then age_number(event); endif;
  for s: 0..LAST do
    if pipe[s].import | pipe[s].close then
      age_number(pipe[s].event);
    endif;
  endfor;
  if xin_close then age_number(xin_event); endif;
end;

-- LANE RULES

procedure close_view(var view: view_t; var out: outcome_t; how: close_t);
begin
  if !view.valid | view.closed | out.close != OPEN then
    error "lane closes an event it does not await";
  endif;
  view.closed := true;
  out.close := how;
end;

-- The receiving rules of the specification, shared by the reference at the
-- port and by the check stage.
procedure take_beat(beat: beat_t; var state: state_t; var view: view_t; var out: outcome_t);
var d: number_t;
begin
  switch beat.kind
  case NONE:

  case HEADER:
    if state.lane != BETWEEN then
      if state.lane = MATCHING then
        close_view(view, out, BY_ERROR);
      endif;
      state.lane := BETWEEN;
      undefine state.beats;
    endif;
    if beat.bad_parity | !view.valid then
      state.lane := DROPPING;
    elsif view.closed then
      state.lane := DROPPING;
    else
      d := distance(beat.number, view.number);
      if d = 0 then
        state.lane := MATCHING;
        state.beats := 0;
      elsif d < HALF then
        close_view(view, out, MISSING);
        state.lane := DROPPING;
      else
        state.lane := DROPPING;
      endif;
    endif;

  case DATA:
    if state.lane = MATCHING then
      if !beat.bad_parity & state.beats < EDGE_SEGS then
        out.import := true;
        out.index := state.beats;
      endif;
      if state.beats <= EDGE_SEGS then
        state.beats := state.beats + 1;
      endif;
    endif;

  case MARKER:
    if state.lane = MATCHING then
      if beat.bad_parity | beat.count != state.beats then
        close_view(view, out, BY_ERROR);
      else
        close_view(view, out, BY_MARKER);
      endif;
    endif;
    if state.lane != BETWEEN then
      state.lane := BETWEEN;
      undefine state.beats;
    endif;
  endswitch;
end;

procedure time_out(var state: state_t; var view: view_t; var out: outcome_t);
begin
  close_view(view, out, TIMED_OUT);
  if state.lane = MATCHING then
    state.lane := DROPPING;
    undefine state.beats;
  endif;
end;

procedure clear_outcome(var out: outcome_t);
begin
  out.import := false;
  undefine out.index;
  out.close := OPEN;
end;

procedure clear_token(var token: token_t);
begin
  token.import := false;
  token.close := false;
  undefine token.event;
end;

-- CLOCK CYCLE

-- One rule firing is one clock edge. The parameters are the inputs of the
-- cycle: the beat at the port, a pretrigger with the enable bit of the input
-- in the event's bank, and the end of the walk.
ruleset kind: kind_t; number: number_t; count: count_t; bad: boolean;
        pretrigger: boolean; enabled: boolean; walk_end: boolean do
  rule "cycle"
    (kind != HEADER -> number = NEXT)
    & (kind = HEADER -> near(number))
    & (kind != MARKER -> count = 0)
    & (kind = NONE -> !bad)
    & (!pretrigger -> !enabled)
    & (pretrigger -> window_ok())
    & (walk_end -> phase = WALK)
  ==>
  var
    beat: beat_t;
    processed: boolean;
    port: outcome_t;
    out: outcome_t;
    view: view_t;
    token: token_t;
    queue_busy: boolean;
    report: boolean;
    report_event: number_t;
  begin
    undefine beat;
    beat.kind := kind;
    if kind = HEADER then beat.number := number; endif;
    if kind = MARKER then beat.count := count; endif;
    if kind != NONE then beat.bad_parity := bad; endif;

    -- An event still in stage 1 holds the front end.
    processed := pretrigger & phase = FREE & !(open_valid & open_processed);

    -- REFERENCE AT THE PORT
    if processed & enabled then
      if ref_view.valid then
        error "reference awaits two events";
      endif;
      ref_view.valid := true;
      ref_view.number := NEXT;
      ref_view.closed := false;
      ref_timer := TIMEOUT;
    endif;
    clear_outcome(port);
    take_beat(beat, ref_state, ref_view, port);
    if ref_view.valid & !ref_view.closed & ref_timer = 0 then
      time_out(ref_state, ref_view, port);
    endif;
    if ref_view.valid & !ref_view.closed then
      ref_timer := ref_timer - 1;
    else
      undefine ref_view;
      ref_view.valid := false;
      undefine ref_timer;
    endif;

    -- CHECK STAGE
    -- ev_open writes the awaited register at the end of this cycle, so the
    -- check stage takes the event from it, for a header sent in the cycle of
    -- its own pretrigger.
    view := awaited;
    if open_valid & open_awaited then
      if awaited.valid then
        error "awaited event replaced before it closed";
      endif;
      view.valid := true;
      view.number := open_number;
      view.closed := false;
      timer := TIMEOUT;
    endif;
    clear_outcome(out);
    -- The timer counts to the port cycle of the beat in this stage, so a
    -- marker at the port in the timeout cycle still closes the event.
    take_beat(input, check, view, out);
    if view.valid & !view.closed & timer = 0 then
      time_out(check, view, out);
    endif;
    if out.import != expected.import | out.close != expected.close then
      error "check stage differs from the port rules";
    endif;
    if out.import then
      if out.index != expected.index then
        error "import numbered differently from the port rules";
      endif;
    endif;

    -- DATAPATH
    -- The close travels behind the last import, so xin_close never overtakes it.
    queue_busy := pipe[LAST].import;
    report := pipe[LAST].close;
    if report then
      report_event := pipe[LAST].event;
    endif;
    if pipe[LAST].import then
      if phase != COLLECT & phase != START then
        error "import reaches the sorter after fe_start";
      endif;
      if pipe[LAST].event != event then
        error "import delivered into another event";
      endif;
    endif;
    for k: 0..LAST do
      if LAST - k > 0 then
        pipe[LAST - k] := pipe[LAST - k - 1];
      endif;
    endfor;
    clear_token(token);
    if out.import then
      token.import := true;
    endif;
    if out.close != OPEN then
      token.close := true;
    endif;
    if out.import | out.close != OPEN then
      token.event := view.number;
    endif;
    pipe[0] := token;

    -- SEQUENCER
    if xin_close then
      if phase != COLLECT then
        error "xin_close while no event collects";
      elsif !awaits | input_closed | xin_event != event then
        error "xin_close for an event the sequencer does not await";
      endif;
      input_closed := true;
    endif;
    if phase = WALK & walk_end then
      phase := FREE;
      undefine event;
      undefine awaits;
      undefine input_closed;
      undefine age;
    elsif phase = START & !queue_busy then
      phase := WALK;
      undefine age;
    elsif phase = COLLECT & input_closed then
      phase := START;
    endif;
    if phase = COLLECT | phase = START then
      if age <= TIMEOUT + CLOSE_LATENCY then
        age := age + 1;
      endif;
    endif;

    -- LANE CLOSE
    xin_close := report;
    if report then
      xin_event := report_event;
    else
      undefine xin_event;
    endif;

    -- AWAITED EVENT
    if view.valid & view.closed then
      undefine view;
      view.valid := false;
      undefine timer;
    elsif view.valid & timer > 0 then
      timer := timer - 1;
    endif;
    if open_valid & open_processed then
      if phase != FREE then
        error "processed event opens on a busy front end";
      endif;
      phase := COLLECT;
      event := open_number;
      awaits := open_awaited;
      input_closed := !open_awaited;
      age := 2;
    endif;
    awaited := view;

    -- REGISTERS
    input := beat;
    expected := port;
    open_valid := pretrigger;
    if pretrigger then
      open_processed := processed;
      open_awaited := processed & enabled;
      open_number := NEXT;
      age_numbers();
    else
      undefine open_processed;
      undefine open_awaited;
      undefine open_number;
    endif;
  end;
endruleset;

-- RESET

startstate
begin
  open_valid := false;
  undefine open_processed;
  undefine open_awaited;
  undefine open_number;

  undefine input;
  input.kind := NONE;
  undefine awaited;
  awaited.valid := false;
  undefine timer;
  check.lane := BETWEEN;
  undefine check.beats;
  for s: 0..LAST do
    clear_token(pipe[s]);
  endfor;
  xin_close := false;
  undefine xin_event;

  phase := FREE;
  undefine event;
  undefine awaits;
  undefine input_closed;
  undefine age;

  undefine ref_view;
  ref_view.valid := false;
  undefine ref_timer;
  ref_state.lane := BETWEEN;
  undefine ref_state.beats;
  clear_outcome(expected);
end;

-- INVARIANTS

invariant "awaited event closes within its bound"
  (phase = COLLECT & awaits & !input_closed) -> age <= TIMEOUT + CLOSE_LATENCY;

-- PROGRESS

liveness "front end frees"
  phase = FREE;
