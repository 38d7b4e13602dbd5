-- SIZES

const
  QUEUE: 4;

type
  cfg_t: 0..1;
  bank_t: 0..1;
  count_t: 0..QUEUE;
  release_t: 0..2;                    -- none, or the bank an event releases
  apb_t: enum { APB_IDLE, APB_WRITE, APB_COMMIT };
  lock_t: enum { UNLOCKED, LOCKED, COPY };

var
  -- pretrigger pipeline, stage 1
  open_valid: boolean;
  open_cfg: cfg_t;
  open_processed: boolean;

  -- release pipeline, one register per source
  release_q: array [0..1] of release_t;

  -- commit point
  active: cfg_t;
  commit_pending: boolean;
  lock: lock_t;
  cfg_count: array [cfg_t] of count_t;
  apb: apb_t;

  -- trigger path resources
  frontend_busy: boolean;
  bank_busy: array [bank_t] of boolean;

  -- reference state
  live: array [cfg_t] of count_t;     -- events tagged with each bank
  frontend_users: 0..2;
  bank_users: array [bank_t] of 0..2;
  quiet: boolean;

-- HELPERS

function live_total(): count_t;
begin
  return live[0] + live[1];
end;

function any_bank_free(): boolean;
begin
  return !bank_busy[0] | !bank_busy[1];
end;

-- CLOCK CYCLE

-- One rule firing is one clock edge. The parameters are the inputs sampled in
-- that cycle: a pretrigger, up to two events whose last reader finishes, the
-- end of the front-end walk, a formatter release, and a new APB request.
ruleset pretrigger: boolean; first: release_t; second: release_t;
        walk_end: boolean; formatter: release_t; request: apb_t do
  rule "cycle"
    (pretrigger -> (!quiet & live_total() < QUEUE))
    & (first != 0 -> live[first - 1] > 0)
    & (second != 0 -> live[second - 1] > (first = second ? 1 : 0))
    & (walk_end -> frontend_users > 0)
    & (formatter != 0 -> bank_users[formatter - 1] > 0)
    & ((request != APB_IDLE) -> (!quiet & apb = APB_IDLE))
  ==>
  var
    take: boolean;
    tag: cfg_t;
    next_count: array [cfg_t] of count_t;
    sample_processed: boolean;
    b: bank_t;
    found: boolean;
  begin
    -- COMMIT POINT
    take := commit_pending & lock = UNLOCKED;
    tag := active;
    -- An event still in stage 1 has not yet taken the front end, so it counts as busy.
    sample_processed := !frontend_busy & !(open_valid & open_processed) & any_bank_free();

    -- BANK COPY
    if lock = COPY then
      if live[1 - active] > 0 then
        error "bank copy over a bank in use";
      endif;
    endif;

    -- APB
    if apb = APB_WRITE & !commit_pending & lock = UNLOCKED then
      if live[1 - active] > 0 then
        error "software write to a bank in use";
      endif;
      apb := APB_IDLE;
    elsif apb = APB_COMMIT & !commit_pending then
      commit_pending := true;
      apb := APB_IDLE;
    endif;
    if request != APB_IDLE then
      apb := request;
    endif;

    -- COUNTERS
    for c: cfg_t do
      next_count[c] := cfg_count[c];
      if open_valid & open_cfg = c then
        next_count[c] := next_count[c] + 1;
      endif;
      for k: 0..1 do
        if release_q[k] = c + 1 then
          if next_count[c] = 0 then
            error "configuration count underflow";
          endif;
          next_count[c] := next_count[c] - 1;
        endif;
      endfor;
    endfor;

    -- LOCK
    -- Compare the next count, because an event opened in the cycle of the swap
    -- reaches the old bank's counter one cycle later.
    if take then
      lock := LOCKED;
    elsif lock = LOCKED & next_count[1 - active] = 0 then
      lock := COPY;
    elsif lock = COPY then
      lock := UNLOCKED;
    endif;
    if take then
      active := 1 - active;
      commit_pending := false;
    endif;
    cfg_count := next_count;

    -- TRIGGER PATH ALLOCATION
    if open_valid & open_processed then
      if frontend_busy then
        error "front end given to two events";
      endif;
      frontend_busy := true;
      found := false;
      for k: bank_t do
        if !found & !bank_busy[k] then
          found := true;
          b := k;
        endif;
      endfor;
      if !found then
        error "processed event finds no back-end bank";
      endif;
      bank_busy[b] := true;
      frontend_users := frontend_users + 1;
      bank_users[b] := bank_users[b] + 1;
    endif;
    if walk_end then
      frontend_busy := false;
      frontend_users := frontend_users - 1;
    endif;
    if formatter != 0 then
      bank_busy[formatter - 1] := false;
      bank_users[formatter - 1] := bank_users[formatter - 1] - 1;
    endif;

    -- PRETRIGGER STAGE 0
    open_valid := pretrigger;
    if pretrigger then
      open_cfg := tag;
      open_processed := sample_processed;
      live[open_cfg] := live[open_cfg] + 1;
    else
      undefine open_cfg;
      undefine open_processed;
    endif;

    -- RELEASES
    release_q[0] := first;
    release_q[1] := second;
    if first != 0 then
      live[first - 1] := live[first - 1] - 1;
    endif;
    if second != 0 then
      live[second - 1] := live[second - 1] - 1;
    endif;
  end;
endruleset;

rule "go quiet"
  !quiet
==>
begin
  quiet := true;
end;

-- RESET

startstate
begin
  open_valid := false;
  undefine open_cfg;
  undefine open_processed;
  release_q[0] := 0;
  release_q[1] := 0;
  active := 0;
  commit_pending := false;
  lock := UNLOCKED;
  cfg_count[0] := 0;
  cfg_count[1] := 0;
  apb := APB_IDLE;
  frontend_busy := false;
  bank_busy[0] := false;
  bank_busy[1] := false;
  live[0] := 0;
  live[1] := 0;
  frontend_users := 0;
  bank_users[0] := 0;
  bank_users[1] := 0;
  quiet := false;
end;

-- INVARIANTS

invariant "count matches tagged events"
  forall c: cfg_t do
    cfg_count[c]
      + ((open_valid & open_cfg = c) ? 1 : 0)
      - ((release_q[0] = c + 1) ? 1 : 0)
      - ((release_q[1] = c + 1) ? 1 : 0)
    = live[c]
  endforall;

invariant "one event on the front end"
  frontend_users <= 1;

invariant "one event per back-end bank"
  bank_users[0] <= 1 & bank_users[1] <= 1;

invariant "unlocked shadow is idle"
  lock = UNLOCKED -> live[1 - active] = 0;

-- PROGRESS

liveness "commit completes when quiet"
  quiet & live_total() = 0 & !commit_pending & lock = UNLOCKED
  & apb = APB_IDLE & !open_valid;
