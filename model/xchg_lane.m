-- SIZES

const
  WRAP: 8;                    -- event numbers are compared modulo WRAP
  HALF: 4;
  NEXT: 0;                    -- number of the next pretrigger
  EDGE_SEGS: 1;
  EDGE_WORDS: 2;              -- edge words of one event at the link ports
  LIST: 2;                    -- collector list
  WIRE: 1;                    -- beats on the lane
  PATH: 2;                    -- edge path from the link ports to the collector
  UPSETS: 1;                  -- resets and lane faults in one run

type
  number_t: 0..WRAP-1;
  settings_t: 0..1;           -- 0 after reset (exchange disabled), 1 as configured
  block_t: enum { SENDER, RECEIVER };
  words_t: 0..EDGE_WORDS;
  forward_t: 0..EDGE_SEGS;
  beats_t: 0..EDGE_SEGS+1;
  list_index_t: 0..LIST-1;
  list_count_t: 0..LIST;
  wire_index_t: 0..WIRE-1;
  wire_count_t: 0..WIRE;
  path_index_t: 0..PATH-1;
  path_count_t: 0..PATH;

  kind_t: enum { HEADER, DATA, MARKER };
  lane_t: enum { BETWEEN, MATCHING, DROPPING };
  item_kind_t: enum { WORD, CLOSE, DEADLINE };
  pretrigger_t: enum { OPENED, NOT_PROCESSED, DROPPED };
  upset_t: enum { PARITY, TO_DATA, TO_HEADER, TO_MARKER, REPEAT };

  beat_t: record
    kind: kind_t;
    number: number_t;         -- header
    count: forward_t;         -- marker
    not_processed: boolean;
    disabled: boolean;
    truncated: boolean;
    deadline: boolean;
    bad_parity: boolean;
    upset: boolean;           -- a fault hit it, or it is the first header after a cut
    event: number_t;          -- event of the sender that sent it
    index: 0..EDGE_SEGS-1;    -- data beat, in forward order
    cfg_id: settings_t;       -- marker, one ID per setting in every block
  end;

  item_t: record
    kind: item_kind_t;
    event: number_t;
    after_deadline: boolean;  -- word
  end;

  entry_t: record
    number: number_t;
    processed: boolean;
    enabled: boolean;         -- output enabled in the event's settings
    settings: settings_t;
    header_sent: boolean;
    closed: boolean;          -- the marker follows the queued beats
    queued: forward_t;
    count: forward_t;
    truncated: boolean;
    deadline: boolean;
  end;

  sender_event_t: record
    busy: boolean;
    number: number_t;
    enabled: boolean;
    links_closed: boolean;
    past_deadline: boolean;
    words: words_t;           -- edge words at the link ports
    closed: boolean;          -- the collector has closed the exchange event
    at_deadline: boolean;     -- closed by the deadline
    forwarded: forward_t;
    cut: words_t;             -- left out past EDGE_SEGS
    late_words: words_t;      -- left out after the deadline
    tracked: words_t;         -- output disabled, tracked as usual
  end;

  await_t: record
    valid: boolean;
    number: number_t;
    settings: settings_t;
    closed: boolean;
    failed: boolean;
    imports: forward_t;
    wrong_index: boolean;
  end;

var
  upsets: 0..UPSETS;
  settings: array [block_t] of settings_t;

  -- sender block
  list: array [list_index_t] of entry_t;
  list_count: list_count_t;
  front: sender_event_t;      -- processed event in the front end
  path: array [path_index_t] of item_t;
  path_count: path_count_t;
  cut_open: boolean;          -- reset while an exchange event was on the lane

  -- lane
  wire: array [wire_index_t] of beat_t;
  wire_count: wire_count_t;

  -- receiver block
  frontend_busy: boolean;
  frontend_number: number_t;
  await: await_t;
  lane: lane_t;
  beats: beats_t;
  tainted: boolean;           -- a fault or reset may explain a receive error
  last_header: number_t;      -- last clean header received

-- NUMBERS

-- Numbers are kept relative to the next pretrigger, which is always NEXT.
-- Every stored number moves down by one at each pretrigger.

function distance(later: number_t; earlier: number_t): number_t;
begin
  return (later + WRAP - earlier) % WRAP;
end;

-- A new pretrigger must stay within HALF of every number still in use, as the
-- 24-bit numbers of the block do within the timeout.
function near(number: number_t): boolean;
begin
  return distance(NEXT, number) < HALF;
end;

function window_ok(): boolean;
begin
  for i: list_index_t do
    if i < list_count then
      if !near(list[i].number) then return false; endif;
    endif;
  endfor;
  for i: wire_index_t do
    if i < wire_count then
      if !near(wire[i].event) then return false; endif;
      if wire[i].kind = HEADER & !wire[i].bad_parity then
        if !near(wire[i].number) then return false; endif;
      endif;
    endif;
  endfor;
  if front.busy then
    if !near(front.number) then return false; endif;
  endif;
  if frontend_busy then
    if !near(frontend_number) then return false; endif;
  endif;
  return true;
end;

-- SENDER

function find_entry(number: number_t): list_count_t;
begin
  for i: list_index_t do
    if i < list_count then
      if list[i].number = number then return i; endif;
    endif;
  endfor;
  return LIST;
end;

procedure clear_front();
begin
  undefine front;
  front.busy := false;
end;

procedure push_item(kind: item_kind_t);
begin
  path[path_count].kind := kind;
  path[path_count].event := front.number;
  if kind = WORD then
    path[path_count].after_deadline := front.past_deadline;
  endif;
  path_count := path_count + 1;
end;

procedure close_collector(at_deadline: boolean);
var e: list_count_t;
begin
  e := find_entry(front.number);
  if e = LIST then
    error "collector closes an event it has no entry for";
  endif;
  front.closed := true;
  front.at_deadline := at_deadline;
  list[e].closed := true;
  list[e].deadline := at_deadline;
end;

procedure take_item(item: item_t);
var e: list_count_t;
begin
  if !front.busy | front.number != item.event then
    error "edge path item for an event not in the front end";
  endif;
  switch item.kind
  case WORD:
    if !front.enabled then
      front.tracked := front.tracked + 1;
    elsif item.after_deadline then
      front.late_words := front.late_words + 1;
    elsif front.closed then
      error "word from before the deadline reaches a closed exchange event";
    elsif front.forwarded = EDGE_SEGS then
      e := find_entry(front.number);
      front.cut := front.cut + 1;
      list[e].truncated := true;
    else
      e := find_entry(front.number);
      front.forwarded := front.forwarded + 1;
      list[e].queued := list[e].queued + 1;
      list[e].count := list[e].count + 1;
    endif;
  case CLOSE:
    if !front.closed then
      close_collector(false);
    endif;
  case DEADLINE:
    if !front.closed then
      close_collector(true);
    endif;
  endswitch;
end;

procedure remove_first();
begin
  for i: list_index_t do
    if i + 1 < list_count then
      list[i] := list[i + 1];
    endif;
  endfor;
  undefine list[list_count - 1];
  list_count := list_count - 1;
end;

procedure push_beat(beat: beat_t);
begin
  wire[wire_count] := beat;
  wire_count := wire_count + 1;
end;

-- RECEIVER

procedure clear_await();
begin
  undefine await;
  await.valid := false;
end;

procedure close_await(failed: boolean);
begin
  if !await.valid | await.closed then
    error "lane closes an event it does not await";
  endif;
  await.closed := true;
  if failed then
    await.failed := true;
  endif;
end;

procedure expect_fault(what: boolean);
begin
  if what & !tainted then
    error "receive error without a fault or reset";
  endif;
end;

procedure receive(beat: beat_t);
var
  d: number_t;
  index: beats_t;
  was_between: boolean;
  failed: boolean;
begin
  if beat.upset then
    tainted := true;
  endif;
  was_between := lane = BETWEEN;

  switch beat.kind
  case HEADER:
    -- header inside an open exchange event
    if lane != BETWEEN then
      expect_fault(true);
      if lane = MATCHING then
        close_await(true);
      endif;
      lane := BETWEEN;
      undefine beats;
    endif;

    if beat.bad_parity then
      lane := DROPPING;
    elsif !await.valid then
      lane := DROPPING;
    elsif await.closed then
      lane := DROPPING;
    else
      d := distance(beat.number, await.number);
      if d = 0 then
        lane := MATCHING;
        beats := 0;
      elsif d < HALF then
        close_await(true);
        lane := DROPPING;
      else
        lane := DROPPING;
      endif;
    endif;

    if !beat.upset & !beat.bad_parity then
      if !isundefined(last_header) then
        if distance(beat.number, last_header) = 0
           | distance(beat.number, last_header) >= HALF then
          error "exchange events out of event order";
        endif;
      endif;
      last_header := beat.number;
      if was_between then
        tainted := false;
      endif;
    endif;

  case DATA:
    if lane = BETWEEN then
      expect_fault(true);
    elsif lane = MATCHING then
      index := beats;
      if beats <= EDGE_SEGS then
        beats := beats + 1;
      endif;
      if beat.bad_parity then
        await.failed := true;
      elsif index >= EDGE_SEGS then
        expect_fault(true);
        await.failed := true;
      else
        -- import
        if beat.event != await.number | !frontend_busy | frontend_number != await.number then
          error "import delivered into another event";
        endif;
        if beat.index != index then
          expect_fault(true);
          await.wrong_index := true;
        endif;
        await.imports := await.imports + 1;
      endif;
    endif;

  case MARKER:
    if lane = BETWEEN then
      expect_fault(true);
    elsif lane = MATCHING then
      if beat.bad_parity then
        close_await(true);
      else
        expect_fault(beat.count != beats);
        failed := beat.count != beats | beat.not_processed | beat.disabled
                  | beat.truncated | beat.deadline | beat.cfg_id != await.settings;
        close_await(failed);
        if !await.failed then
          if beat.event != await.number then
            error "marker of another event closes the awaited event";
          endif;
          if await.imports != beat.count | await.wrong_index then
            error "imports of a clean event differ from the forwarded words";
          endif;
          if beat.cfg_id != await.settings then
            error "event closes clean on different settings in the two blocks";
          endif;
        endif;
      endif;
      lane := BETWEEN;
      undefine beats;
    else
      lane := BETWEEN;
    endif;
  endswitch;
end;

procedure age(var number: number_t);
begin
  number := (number + WRAP - 1) % WRAP;
end;

procedure age_numbers();
begin
  for i: list_index_t do
    if i < list_count then
      age(list[i].number);
    endif;
  endfor;
  for i: wire_index_t do
    if i < wire_count then
      age(wire[i].event);
      if wire[i].kind = HEADER & !wire[i].bad_parity then
        age(wire[i].number);
      endif;
    endif;
  endfor;
  for i: path_index_t do
    if i < path_count then
      age(path[i].event);
    endif;
  endfor;
  if front.busy then
    age(front.number);
  endif;
  if frontend_busy then
    age(frontend_number);
  endif;
  if await.valid then
    age(await.number);
  endif;

  -- forget the last header once every later one must be newer
  if !isundefined(last_header) then
    age(last_header);
    if !near(last_header) then
      undefine last_header;
    endif;
  endif;
end;

-- TRIGGER

ruleset sender_mode: pretrigger_t; receiver_mode: pretrigger_t do
  rule "pretrigger"
    window_ok()
    & (sender_mode != DROPPED -> list_count < LIST)
    & (sender_mode = NOT_PROCESSED -> !front.busy)
    & (receiver_mode = NOT_PROCESSED -> !frontend_busy)
  ==>
  var
    p: list_index_t;
  begin
    -- SENDER BLOCK
    if sender_mode != DROPPED then
      p := list_count;
      list_count := list_count + 1;
      list[p].number := NEXT;
      list[p].processed := sender_mode = OPENED & !front.busy;
      list[p].settings := settings[SENDER];
      list[p].enabled := settings[SENDER] != 0;
      list[p].header_sent := false;
      list[p].closed := !(list[p].processed & list[p].enabled);
      list[p].queued := 0;
      list[p].count := 0;
      list[p].truncated := false;
      list[p].deadline := false;
      if list[p].processed then
        front.busy := true;
        front.number := NEXT;
        front.enabled := list[p].enabled;
        front.links_closed := false;
        front.past_deadline := false;
        front.words := 0;
        front.closed := !front.enabled;
        front.at_deadline := false;
        front.forwarded := 0;
        front.cut := 0;
        front.late_words := 0;
        front.tracked := 0;
      endif;
    endif;

    -- RECEIVER BLOCK
    if receiver_mode = OPENED & !frontend_busy then
      frontend_busy := true;
      frontend_number := NEXT;
      if settings[RECEIVER] != 0 then
        await.valid := true;
        await.number := NEXT;
        await.settings := settings[RECEIVER];
        await.closed := false;
        await.failed := false;
        await.imports := 0;
        await.wrong_index := false;
      endif;
    endif;

    age_numbers();
  end;
endruleset;

-- SENDER LINKS

rule "edge word"
  front.busy & !front.links_closed & front.words < EDGE_WORDS & path_count < PATH
==>
begin
  front.words := front.words + 1;
  push_item(WORD);
end;

rule "links close"
  front.busy & !front.links_closed & path_count < PATH
==>
begin
  front.links_closed := true;
  push_item(CLOSE);
end;

-- The deadline travels the edge path behind the words from before it.
rule "deadline"
  front.busy & !front.links_closed & !front.past_deadline & path_count < PATH
==>
begin
  front.past_deadline := true;
  push_item(DEADLINE);
end;

rule "edge path"
  path_count > 0
==>
begin
  take_item(path[0]);
  for i: path_index_t do
    if i + 1 < path_count then
      path[i] := path[i + 1];
    endif;
  endfor;
  undefine path[path_count - 1];
  path_count := path_count - 1;
end;

-- The walk outlasts the edge path, so the next processed event finds it empty.
rule "sender walk ends"
  front.busy & front.links_closed & path_count = 0
==>
begin
  clear_front();
end;

-- COLLECTOR

rule "lane beat"
  list_count > 0 & wire_count < WIRE
  & (!list[0].header_sent | list[0].queued > 0 | list[0].closed)
==>
var beat: beat_t;
begin
  undefine beat;
  beat.bad_parity := false;
  beat.upset := false;
  beat.event := list[0].number;
  if !list[0].header_sent then
    beat.kind := HEADER;
    beat.number := list[0].number;
    beat.upset := cut_open;
    cut_open := false;
    list[0].header_sent := true;
    push_beat(beat);
  elsif list[0].queued > 0 then
    beat.kind := DATA;
    beat.index := list[0].count - list[0].queued;
    list[0].queued := list[0].queued - 1;
    push_beat(beat);
  else
    beat.kind := MARKER;
    beat.count := list[0].count;
    beat.not_processed := !list[0].processed;
    beat.disabled := !list[0].enabled;
    beat.truncated := list[0].truncated;
    beat.deadline := list[0].deadline;
    beat.cfg_id := list[0].settings;
    push_beat(beat);
    remove_first();
  endif;
end;

rule "sender reset"
  upsets > 0
==>
begin
  upsets := upsets - 1;
  if list_count > 0 then
    if list[0].header_sent then
      cut_open := true;
    endif;
  endif;
  undefine list;
  list_count := 0;
  clear_front();
  undefine path;
  path_count := 0;
  settings[SENDER] := 0;
end;

-- LANE FAULTS

ruleset i: wire_index_t; upset: upset_t do
  rule "lane fault"
    upsets > 0 & i < wire_count & !wire[i].upset
    & (upset = TO_DATA -> wire[i].kind != DATA)
    & (upset = TO_HEADER -> wire[i].kind != HEADER)
    & (upset = TO_MARKER -> wire[i].kind != MARKER)
    & (upset = REPEAT -> wire[i].kind = HEADER)
  ==>
  var beat: beat_t;
  begin
    upsets := upsets - 1;
    if upset = REPEAT then
      -- the receiver takes the header twice
      receive(wire[i]);
      wire[i].upset := true;
    else
      beat := wire[i];
      if upset != PARITY then
        undefine beat;
        beat.event := wire[i].event;
        switch upset
        case TO_DATA:
          beat.kind := DATA;
        case TO_HEADER:
          beat.kind := HEADER;
        case TO_MARKER:
          beat.kind := MARKER;
        endswitch;
      endif;
      beat.bad_parity := true;
      beat.upset := true;
      wire[i] := beat;
    endif;
  end;
endruleset;

-- RECEIVER

rule "receive"
  wire_count > 0
==>
begin
  receive(wire[0]);
  for i: wire_index_t do
    if i + 1 < wire_count then
      wire[i] := wire[i + 1];
    endif;
  endfor;
  undefine wire[wire_count - 1];
  wire_count := wire_count - 1;
end;

rule "timeout"
  await.valid & !await.closed
==>
begin
  close_await(true);
  if lane = MATCHING then
    lane := DROPPING;
    undefine beats;
  endif;
end;

rule "receiver walk ends"
  frontend_busy & (!await.valid | await.closed)
==>
begin
  frontend_busy := false;
  undefine frontend_number;
  clear_await();
end;

rule "receiver reset"
  upsets > 0
==>
begin
  upsets := upsets - 1;
  frontend_busy := false;
  undefine frontend_number;
  clear_await();
  lane := BETWEEN;
  undefine beats;
  tainted := true;
  settings[RECEIVER] := 0;
end;

-- RESET

-- Each block starts with its side of the lane enabled or disabled.
ruleset output_enabled: boolean; input_enabled: boolean do
startstate
begin
  upsets := UPSETS;
  settings[SENDER] := (output_enabled ? 1 : 0);
  settings[RECEIVER] := (input_enabled ? 1 : 0);

  undefine list;
  list_count := 0;
  clear_front();
  undefine path;
  path_count := 0;
  cut_open := false;

  undefine wire;
  wire_count := 0;

  frontend_busy := false;
  undefine frontend_number;
  clear_await();
  lane := BETWEEN;
  undefine beats;
  tainted := false;
  undefine last_header;
end;
endruleset;

-- INVARIANTS

function path_words(): words_t;
var n: words_t;
begin
  n := 0;
  for i: path_index_t do
    if i < path_count then
      if path[i].kind = WORD then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function entry_truncated(): boolean;
var e: list_count_t;
begin
  e := find_entry(front.number);
  return e = LIST | list[e].truncated;
end;

invariant "matching lane belongs to the awaited event"
  lane = MATCHING -> (await.valid & !await.closed);

invariant "awaited event is in the front end"
  await.valid -> (frontend_busy & frontend_number = await.number);

-- XR-1 on the sender: every edge word of an enabled output is forwarded or
-- left out of tracking, and every word left out is flagged at the marker.
invariant "withheld words are those not forwarded"
  front.busy ->
    ((front.enabled ->
       (front.forwarded + front.cut + front.late_words + path_words() = front.words
        & front.tracked = 0
        & (front.cut > 0 -> entry_truncated())
        & (front.late_words > 0 -> front.at_deadline)))
     & (!front.enabled ->
       (front.forwarded = 0 & front.cut = 0 & front.late_words = 0)));

-- PROGRESS

liveness "everything drains"
  list_count = 0 & wire_count = 0 & path_count = 0 & !front.busy & !frontend_busy;
