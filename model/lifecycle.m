-- SIZES

const
  SLOTS: 1;
  LINKS: 2;
  BANKS: 2;
  QUEUE: 3;
  READQ: 1;

type
  slot_t: 0..SLOTS-1;
  link_t: 0..LINKS-1;
  bank_t: 0..BANKS-1;
  cfg_t: 0..1;
  entry_t: 0..QUEUE-1;
  depth_t: 0..QUEUE;
  read_depth_t: 0..READQ;

  -- trigger path of one event
  phase_t: enum { COLLECT, WALK, READY, SENT, DONE };

  -- trigger outcome, L1 and L2 folded into one level
  trigger_t: enum { WAITING, ACCEPTED, REJECTED, HANDED };

  slot_state_t: enum { SLOT_FREE, SLOT_FILLING, SLOT_READING };

  event_t: record
    processed: boolean;
    bank: bank_t;
    slotted: boolean;
    slot: slot_t;
    cfg: cfg_t;
    closed: array [link_t] of boolean;
    phase: phase_t;
    trigger: trigger_t;
    cfg_held: boolean;
  end;

  readout_t: record
    slotted: boolean;
    slot: slot_t;
  end;

var
  -- event queue, oldest first
  queue: array [entry_t] of event_t;
  queue_count: depth_t;

  -- front end and back-end banks
  frontend_busy: boolean;
  frontend_owner: entry_t;
  bank_busy: array [bank_t] of boolean;
  bank_owner: array [bank_t] of entry_t;

  -- multievent buffer
  slot_state: array [slot_t] of slot_state_t;
  slot_owner: array [slot_t] of entry_t;
  readq: array [0..READQ-1] of readout_t;
  readq_count: read_depth_t;

  -- configuration banks
  active: cfg_t;
  shadow_locked: boolean;
  cfg_count: array [cfg_t] of depth_t;

  -- environment
  link_owed: array [link_t] of depth_t;

-- QUEUE HELPERS

-- Bank contents are not modelled. Bank 1 masks the last link and bank 0
-- enables every link, so every commit changes the mask.
function link_mask(c: cfg_t; l: link_t): boolean;
begin
  return c = 0 | l != LINKS - 1;
end;

function input_closed(p: entry_t): boolean;
begin
  return forall l: link_t do
    link_mask(queue[p].cfg, l) -> queue[p].closed[l]
  endforall;
end;

function all_links_closed(p: entry_t): boolean;
begin
  return forall l: link_t do queue[p].closed[l] endforall;
end;

function decided(p: entry_t): boolean;
begin
  return queue[p].phase = SENT | queue[p].phase = DONE;
end;

function writes_done(p: entry_t): boolean;
begin
  return input_closed(p) & (!queue[p].processed | queue[p].phase = DONE);
end;

function config_live(p: entry_t): boolean;
begin
  return !(all_links_closed(p) & queue[p].phase = DONE);
end;

-- returns QUEUE when the link has no open event
function oldest_open(l: link_t): depth_t;
begin
  for p: entry_t do
    if p < queue_count then
      if !queue[p].closed[l] then
        return p;
      endif;
    endif;
  endfor;
  return QUEUE;
end;

function open_count(l: link_t): depth_t;
var n: depth_t;
begin
  n := 0;
  for p: entry_t do
    if p < queue_count then
      if !queue[p].closed[l] then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function tagged_count(c: cfg_t): depth_t;
var n: depth_t;
begin
  n := 0;
  for p: entry_t do
    if p < queue_count then
      if queue[p].cfg = c & queue[p].cfg_held then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

procedure advance(p: entry_t);
begin
  if queue[p].phase = COLLECT & input_closed(p) then
    if queue[p].processed then
      if !frontend_busy | frontend_owner != p then
        error "input close for an event the front end does not hold";
      endif;
      queue[p].phase := WALK;
    else
      queue[p].phase := READY;
    endif;
  endif;
end;

procedure clear_entry(p: entry_t);
begin
  undefine queue[p];
end;

-- Remove entry p and move the later entries down, with every reference to them.
procedure remove_entry(p: entry_t);
begin
  for i: entry_t do
    if i >= p & i + 1 < queue_count then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  clear_entry(queue_count - 1);
  queue_count := queue_count - 1;

  for s: slot_t do
    if slot_state[s] = SLOT_FILLING then
      if slot_owner[s] = p then
        error "slot still owned by a freed entry";
      elsif slot_owner[s] > p then
        slot_owner[s] := slot_owner[s] - 1;
      endif;
    endif;
  endfor;

  for b: bank_t do
    if bank_busy[b] then
      if bank_owner[b] = p then
        error "back-end bank still held by a freed entry";
      elsif bank_owner[b] > p then
        bank_owner[b] := bank_owner[b] - 1;
      endif;
    endif;
  endfor;

  if frontend_busy then
    if frontend_owner = p then
      error "front end still held by a freed entry";
    elsif frontend_owner > p then
      frontend_owner := frontend_owner - 1;
    endif;
  endif;
end;

function may_free(p: entry_t): boolean;
begin
  return queue[p].phase = DONE & all_links_closed(p) & !queue[p].cfg_held
    & !queue[p].slotted
    & (queue[p].trigger = REJECTED | queue[p].trigger = HANDED);
end;

-- Bookkeeping that follows at once from the state of an entry: configuration
-- release, slot release on reject and entry free.
procedure settle();
var p: entry_t;
begin
  for i: entry_t do
    if i < queue_count then
      if queue[i].cfg_held & !config_live(i) then
        if cfg_count[queue[i].cfg] = 0 then
          error "configuration count underflow";
        endif;
        cfg_count[queue[i].cfg] := cfg_count[queue[i].cfg] - 1;
        queue[i].cfg_held := false;
      endif;
      if queue[i].trigger = REJECTED & queue[i].slotted & writes_done(i) then
        if slot_state[queue[i].slot] != SLOT_FILLING | slot_owner[queue[i].slot] != i then
          error "reject frees a slot the event does not own";
        endif;
        slot_state[queue[i].slot] := SLOT_FREE;
        undefine slot_owner[queue[i].slot];
        queue[i].slotted := false;
        undefine queue[i].slot;
      endif;
    endif;
  endfor;

  -- youngest first, so the entries still to be visited keep their place
  for k: entry_t do
    p := QUEUE - 1 - k;
    if p < queue_count then
      if may_free(p) then
        remove_entry(p);
      endif;
    endif;
  endfor;
end;

-- PRETRIGGER

rule "pretrigger"
  queue_count < QUEUE
==>
var
  p: entry_t;
  found: boolean;
begin
  p := queue_count;
  queue_count := queue_count + 1;

  -- configuration tag
  queue[p].cfg := active;
  queue[p].cfg_held := true;
  cfg_count[active] := cfg_count[active] + 1;

  -- processed or not
  queue[p].processed := false;
  if !frontend_busy then
    for b: bank_t do
      if !queue[p].processed & !bank_busy[b] then
        queue[p].processed := true;
        queue[p].bank := b;
        bank_busy[b] := true;
        bank_owner[b] := p;
      endif;
    endfor;
  endif;
  if queue[p].processed then
    frontend_busy := true;
    frontend_owner := p;
  endif;

  -- buffer slot, lowest free
  found := false;
  for s: slot_t do
    if !found & slot_state[s] = SLOT_FREE then
      found := true;
      queue[p].slot := s;
      slot_state[s] := SLOT_FILLING;
      slot_owner[s] := p;
    endif;
  endfor;
  queue[p].slotted := found;

  for l: link_t do
    queue[p].closed[l] := false;
    link_owed[l] := link_owed[l] + 1;
  endfor;
  queue[p].phase := COLLECT;
  queue[p].trigger := WAITING;

  -- every link masked closes the input at once
  advance(p);
end;

-- LINKS

ruleset l: link_t do

  -- marker, or the timeout of the oldest open event
  rule "link close"
    link_owed[l] > 0
  ==>
  var p: depth_t;
  begin
    link_owed[l] := link_owed[l] - 1;
    p := oldest_open(l);
    if p = QUEUE then
      error "marker with no open event";
    endif;
    queue[p].closed[l] := true;
    advance(p);
    settle();
  end;

endruleset;

-- TRIGGER PATH

ruleset p: entry_t do

  rule "walk end"
    p < queue_count & queue[p].phase = WALK
  ==>
  begin
    if !frontend_busy | frontend_owner != p then
      error "walk end for an event the front end does not hold";
    endif;
    frontend_busy := false;
    undefine frontend_owner;
    queue[p].phase := READY;
  end;

  -- the oldest undecided event is sent once it is ready
  rule "contribution word"
    p < queue_count & queue[p].phase = READY
    & forall i: entry_t do i < p -> decided(i) endforall
  ==>
  begin
    if queue[p].processed then
      queue[p].phase := SENT;
    else
      queue[p].phase := DONE;
    endif;
    settle();
  end;

  rule "formatter"
    p < queue_count & queue[p].phase = SENT
    & forall i: entry_t do i < p -> queue[i].phase != SENT endforall
  ==>
  var b: bank_t;
  begin
    if queue[p].slotted then
      if slot_state[queue[p].slot] != SLOT_FILLING | slot_owner[queue[p].slot] != p then
        error "track write to a slot the event does not own";
      endif;
    endif;
    b := queue[p].bank;
    if !bank_busy[b] | bank_owner[b] != p then
      error "formatter releases a bank the event does not hold";
    endif;
    bank_busy[b] := false;
    undefine bank_owner[b];
    undefine queue[p].bank;
    queue[p].phase := DONE;
    settle();
  end;

endruleset;

-- STROBES

ruleset p: entry_t; accept: boolean do

  -- A strobe for a later event rejects the older waiting ones, whose strobes
  -- were lost. A strobe for an event not waiting changes nothing, so it has
  -- no rule.
  rule "strobe"
    p < queue_count & queue[p].trigger = WAITING
  ==>
  begin
    for i: entry_t do
      if i < p & queue[i].trigger = WAITING then
        queue[i].trigger := REJECTED;
      endif;
    endfor;
    queue[p].trigger := (accept ? ACCEPTED : REJECTED);
    settle();
  end;

endruleset;

-- BUFFER

ruleset p: entry_t do

  rule "readout handover"
    p < queue_count & queue[p].trigger = ACCEPTED & writes_done(p)
    & readq_count < READQ
    & forall i: entry_t do i < p -> queue[i].trigger != ACCEPTED endforall
  ==>
  begin
    for i: entry_t do
      if i < p & queue[i].trigger != REJECTED & queue[i].trigger != HANDED then
        error "readout handed over ahead of an older event";
      endif;
    endfor;
    readq[readq_count].slotted := queue[p].slotted;
    if queue[p].slotted then
      readq[readq_count].slot := queue[p].slot;
      slot_state[queue[p].slot] := SLOT_READING;
      undefine slot_owner[queue[p].slot];
    else
      undefine readq[readq_count].slot;
    endif;
    readq_count := readq_count + 1;
    queue[p].slotted := false;
    undefine queue[p].slot;
    queue[p].trigger := HANDED;
    settle();
  end;

endruleset;

rule "daq readout"
  readq_count > 0
==>
begin
  if readq[0].slotted then
    if slot_state[readq[0].slot] != SLOT_READING then
      error "readout of a slot not handed over";
    endif;
    slot_state[readq[0].slot] := SLOT_FREE;
  endif;
  for i: 0..READQ-1 do
    if i + 1 < READQ then
      readq[i] := readq[i + 1];
    endif;
  endfor;
  undefine readq[READQ - 1];
  readq_count := readq_count - 1;
end;

-- CONFIGURATION

-- The commit write and the swap are one step here. The cycle model covers the
-- pending commit.
rule "commit"
  !shadow_locked
==>
begin
  active := 1 - active;
  shadow_locked := true;
end;

rule "bank copy"
  shadow_locked & cfg_count[1 - active] = 0
==>
begin
  for p: entry_t do
    if p < queue_count then
      if queue[p].cfg = 1 - active & config_live(p) then
        error "bank copy over a bank in use";
      endif;
    endif;
  endfor;
  shadow_locked := false;
end;

-- RESET

startstate
begin
  for p: entry_t do
    clear_entry(p);
  endfor;
  queue_count := 0;

  frontend_busy := false;
  undefine frontend_owner;
  for b: bank_t do
    bank_busy[b] := false;
    undefine bank_owner[b];
  endfor;

  for s: slot_t do
    slot_state[s] := SLOT_FREE;
    undefine slot_owner[s];
  endfor;
  undefine readq;
  readq_count := 0;

  active := 0;
  shadow_locked := false;
  for c: cfg_t do
    cfg_count[c] := 0;
  endfor;

  for l: link_t do
    link_owed[l] := 0;
  endfor;
end;

-- INVARIANTS

-- A link word changes no state, so the checks of a word on every link are
-- invariants rather than rules.
function word_attributed(l: link_t): boolean;
var p: depth_t;
begin
  p := oldest_open(l);
  if p = QUEUE then
    return true;
  endif;
  if !link_mask(queue[p].cfg, l) then
    return true;
  endif;
  if queue[p].slotted then
    if slot_state[queue[p].slot] != SLOT_FILLING | slot_owner[queue[p].slot] != p then
      return false;
    endif;
  endif;
  if queue[p].processed then
    if queue[p].phase != COLLECT | !frontend_busy | frontend_owner != p then
      return false;
    endif;
  endif;
  return true;
end;

invariant "segment writes go to the event that owns them"
  forall l: link_t do word_attributed(l) endforall;

-- Likewise for a software write, which may come whenever the shadow is
-- unlocked.
invariant "software write to an idle bank"
  !shadow_locked ->
    forall p: entry_t do
      (p < queue_count & queue[p].cfg = 1 - active) -> !config_live(p)
    endforall;


invariant "link attribution"
  forall l: link_t do open_count(l) = link_owed[l] endforall;

invariant "decisions in event order"
  forall i: entry_t do forall j: entry_t do
    (i < j & j < queue_count & decided(j)) -> decided(i)
  endforall endforall;

invariant "slot owned once"
  forall s: slot_t do
    (slot_state[s] = SLOT_FILLING ->
      (slot_owner[s] < queue_count & queue[slot_owner[s]].slotted
       & queue[slot_owner[s]].slot = s))
    & forall p: entry_t do
        (p < queue_count & queue[p].slotted & queue[p].slot = s)
        -> (slot_state[s] = SLOT_FILLING & slot_owner[s] = p)
      endforall
  endforall;

invariant "slot read once"
  forall i: 0..READQ-1 do forall j: 0..READQ-1 do
    (i < j & j < readq_count & readq[i].slotted & readq[j].slotted)
    -> readq[i].slot != readq[j].slot
  endforall endforall;

invariant "bank held by one event"
  forall b: bank_t do
    bank_busy[b] =
      exists p: entry_t do
        p < queue_count & queue[p].processed & queue[p].phase != DONE
        & queue[p].bank = b
      endexists
  endforall;

invariant "front end held by one event"
  frontend_busy =
    exists p: entry_t do
      p < queue_count & queue[p].processed
      & (queue[p].phase = COLLECT | queue[p].phase = WALK)
    endexists;

invariant "configuration count"
  forall c: cfg_t do cfg_count[c] = tagged_count(c) endforall;

invariant "unlocked shadow is idle"
  !shadow_locked ->
    forall p: entry_t do
      (p < queue_count & queue[p].cfg_held) -> queue[p].cfg = active
    endforall;

-- PROGRESS

-- Every step below moves an entry, a slot or the shadow bank forward, so a run
-- without pretriggers or software writes is finite. It ends with every event
-- complete when one of these steps is enabled in every state that is not idle.
function quiet_step_enabled(): boolean;
begin
  return
    (exists l: link_t do link_owed[l] > 0 endexists)
    | (exists p: entry_t do
        p < queue_count
        & (queue[p].phase = WALK
           | (queue[p].phase = READY
              & forall i: entry_t do i < p -> decided(i) endforall)
           | queue[p].phase = SENT
           | queue[p].trigger = WAITING
           | (queue[p].trigger = ACCEPTED & writes_done(p) & readq_count < READQ
              & forall i: entry_t do i < p -> queue[i].trigger != ACCEPTED endforall))
      endexists)
    | readq_count > 0
    | (shadow_locked & cfg_count[1 - active] = 0);
end;

invariant "progress"
  (queue_count = 0 & readq_count = 0 & !shadow_locked) | quiet_step_enabled();
