-- Cycle model of one IOMMU address channel with its response slice and one invalidation command.

const
  TRANSACTIONS: 4;        -- accepted upstream in index order
  IDS: 2;
  CORE_DEPTH: 2;          -- core port queue and field FIFO
  QUEUE_DEPTH: 2;         -- output queue

type
  trans_t: 0..TRANSACTIONS-1;
  trans_count_t: 0..TRANSACTIONS;   -- TRANSACTIONS is none
  id_t: 0..IDS-1;

  -- Where a transaction is. A handed-off error entry stays at the output
  -- queue head while its error response is in the slice.
  where_t: enum {
    T_FUTURE,     -- not yet accepted upstream
    T_CORE,       -- in the core port queue and the field FIFO
    T_QUEUED,     -- taken, in the output queue
    T_DOWN,       -- issued downstream, no response yet
    T_SLICE,      -- downstream response in the upstream slice
    T_ERROR,      -- error response in the upstream slice
    T_DONE
  };

  trans_rec_t: record
    where: where_t;
    id: id_t;
    faulted: boolean;       -- acceptance error or core fault
    translated: boolean;    -- core response flops hold it, T_CORE only
    stale: boolean;         -- ghost, translation from a PTE read before acceptance
    new: boolean;           -- taken after done while the command holds
  end;

  -- Command: accepted, core done pulsed (cycle D), completed
  phase_t: enum { CMD_IDLE, CMD_CORE, CMD_HOLD, CMD_COMPLETE };

  -- Inputs of one cycle
  accept_in_t: 0..4;      -- 0 none, 1 + 2 * error + id
  answer_in_t: enum { ANSWER_NONE, ANSWER_FRESH, ANSWER_STALE };
  response_in_t: 0..IDS;  -- IDS is none
  command_in_t: enum { CMD_IN_NONE, CMD_IN_STEP, CMD_IN_DONE_OTHERS };

var
  trans: array [trans_t] of trans_rec_t;
  presented: boolean;     -- downstream AxVALID of the output queue head
  phase: phase_t;
  old_left: trans_count_t;
  others_left: boolean;   -- another channel still has old transactions

-- STRUCTURE HELPERS

function count_where(a: where_t; b: where_t): trans_count_t;
var count: trans_count_t;
begin
  count := 0;
  for t: trans_t do
    if trans[t].where = a | trans[t].where = b then
      count := count + 1;
    end;
  end;
  return count;
end;

function first_where(a: where_t; b: where_t): trans_count_t;
begin
  for t: trans_t do
    if trans[t].where = a | trans[t].where = b then
      return t;
    end;
  end;
  return TRANSACTIONS;
end;

function oldest_pending(): trans_count_t;
begin
  for t: trans_t do
    if trans[t].where = T_CORE then
      if !trans[t].translated then
        return t;
      end;
    end;
  end;
  return TRANSACTIONS;
end;

function oldest_down(id: id_t): trans_count_t;
begin
  for t: trans_t do
    if trans[t].where = T_DOWN then
      if trans[t].id = id then
        return t;
      end;
    end;
  end;
  return TRANSACTIONS;
end;

function taken(t: trans_t): boolean;
begin
  return trans[t].where = T_QUEUED | trans[t].where = T_DOWN |
         trans[t].where = T_SLICE | trans[t].where = T_ERROR;
end;

function has_translation(t: trans_t): boolean;
begin
  if trans[t].where = T_CORE then
    return trans[t].translated;
  end;
  return taken(t);
end;

-- Old transactions still open, as the counter should see them
function open_old(): trans_count_t;
var count: trans_count_t;
begin
  count := 0;
  for t: trans_t do
    if taken(t) then
      if !trans[t].new then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- Upstream AxREADY. The core takes a request only when its newest entry is
-- translated, and the field FIFO has the same depth.
function core_ready(): boolean;
var count: trans_count_t;
begin
  count := count_where(T_CORE, T_CORE);
  if count = 1 then
    return trans[first_where(T_CORE, T_CORE)].translated;
  end;
  return count = 0;
end;

-- Downstream RREADY. The slice takes a beat when it is empty or emptied in
-- the same cycle.
function slice_ready(up_ready: boolean): boolean;
begin
  return first_where(T_SLICE, T_ERROR) = TRANSACTIONS | up_ready;
end;

function finished(): boolean;
begin
  return forall t: trans_t do trans[t].where = T_DONE end &
         (phase = CMD_IDLE | phase = CMD_COMPLETE);
end;

procedure clear_trans(t: trans_t; where: where_t);
begin
  trans[t].where := where;
  undefine trans[t].id;
  undefine trans[t].faulted;
  undefine trans[t].translated;
  undefine trans[t].stale;
  undefine trans[t].new;
end;

procedure reset();
begin
  for t: trans_t do
    clear_trans(t, T_FUTURE);
  end;
  presented := false;
  phase := CMD_IDLE;
  undefine old_left;
  undefine others_left;
end;

-- RESET

startstate "reset"
begin
  reset();
end;

-- CLOCK CYCLE

-- Every rule is one clock cycle with freely chosen inputs. Decisions read
-- the state at the start of the cycle and updates happen at the closing
-- edge. Each transaction is one beat, so completion is one handshake.
ruleset accept_in: accept_in_t; answer_in: answer_in_t; down_ready: boolean;
        response_in: response_in_t; up_ready: boolean; command_in: command_in_t do
rule "cycle"
  (accept_in = 0 |
   (first_where(T_FUTURE, T_FUTURE) != TRANSACTIONS &
    (accept_in < 3 | !exists t: trans_t do
                        trans[t].where != T_FUTURE & trans[t].where != T_DONE &
                        trans[t].faulted
                      end))) &
  (response_in = IDS | oldest_down(response_in) != TRANSACTIONS) &
  (command_in = CMD_IN_NONE | phase = CMD_CORE |
   (command_in = CMD_IN_STEP & (phase = CMD_IDLE | (phase = CMD_HOLD & others_left)))) &
  (accept_in = 0 | core_ready()) &
  (response_in = IDS | slice_ready(up_ready)) &
  (answer_in != ANSWER_STALE | (phase = CMD_CORE & command_in = CMD_IN_NONE) |
   (phase = CMD_IDLE & command_in = CMD_IN_STEP))
==>
var queue_count: trans_count_t;
var head: trans_count_t;
var core_head: trans_count_t;
var slice: trans_count_t;
var hold: boolean;
var accept_command: boolean;
var done: boolean;
var complete: boolean;
var take: boolean;
var take_new: boolean;
var bypass: boolean;
var present: boolean;
var handoff: boolean;
var issue: boolean;
var completing: trans_count_t;
var responding: trans_count_t;
var index: trans_count_t;
begin
  -- START OF CYCLE
  queue_count := count_where(T_QUEUED, T_ERROR);
  head := first_where(T_QUEUED, T_ERROR);
  core_head := first_where(T_CORE, T_CORE);
  slice := first_where(T_SLICE, T_ERROR);
  hold := phase = CMD_HOLD;
  accept_command := phase = CMD_IDLE & command_in = CMD_IN_STEP;
  done := phase = CMD_CORE & command_in != CMD_IN_NONE;

  -- Completion once every channel has drained its old transactions. The
  -- hold still applies in this cycle and ends at its closing edge.
  complete := hold & old_left = 0 & !others_left;

  -- UPSTREAM RESPONSE
  completing := TRANSACTIONS;
  if slice != TRANSACTIONS & up_ready then
    completing := slice;
  end;

  -- DOWNSTREAM RESPONSE
  responding := TRANSACTIONS;
  if response_in != IDS then
    responding := oldest_down(response_in);
  end;

  -- TAKE
  -- rsp_ready is high whenever the output queue had room at the start of
  -- the cycle.
  take := core_head != TRANSACTIONS & queue_count < QUEUE_DEPTH;
  if take then
    take := trans[core_head].translated;
  end;
  take_new := hold;

  -- ISSUE
  present := false;
  bypass := false;
  handoff := false;
  if head != TRANSACTIONS then
    if trans[head].where = T_QUEUED & !(trans[head].new & hold) then
      if trans[head].faulted then
        handoff := count_where(T_DOWN, T_SLICE) = 0 & slice = TRANSACTIONS;
      else
        present := true;
      end;
    end;
  elsif take then
    bypass := !trans[core_head].faulted & !(take_new & hold);
    present := bypass;
  end;
  if presented & !present then
    error "presented AxVALID lowered";
  end;
  issue := present & down_ready;

  -- CLOSING EDGE

  -- Upstream handshake
  if completing != TRANSACTIONS then
    for t: trans_t do
      if t < completing & trans[t].where != T_DONE then
        if trans[t].id = trans[completing].id then
          error "response out of acceptance order for its ID";
        end;
      end;
    end;
    if hold then
      if trans[completing].new then
        error "new transaction completed while the command holds";
      end;
      if old_left = 0 then
        error "old count underflow";
      end;
      old_left := old_left - 1;
    end;
    clear_trans(completing, T_DONE);
  end;

  -- Downstream response into the slice
  if responding != TRANSACTIONS then
    trans[responding].where := T_SLICE;
  end;

  -- Queue head issue or error hand-off
  if head != TRANSACTIONS then
    if handoff then
      trans[head].where := T_ERROR;
    elsif issue then
      trans[head].where := T_DOWN;
      presented := false;
    elsif present then
      presented := true;
    end;
  end;

  -- Take, straight downstream on the bypass or into the queue
  if take then
    undefine trans[core_head].translated;
    trans[core_head].new := take_new;
    if bypass & issue then
      trans[core_head].where := T_DOWN;
    else
      trans[core_head].where := T_QUEUED;
      if bypass then
        presented := true;
      end;
    end;
  end;

  -- Upstream acceptance
  if accept_in != 0 then
    index := first_where(T_FUTURE, T_FUTURE);
    trans[index].where := T_CORE;
    trans[index].id := (accept_in - 1) % 2;
    trans[index].faulted := accept_in >= 3;
    trans[index].translated := false;
  end;

  -- Fence acceptance. Every translation held so far was read before it,
  -- and the core sends its untaken translated entries back to pending.
  if accept_command then
    for t: trans_t do
      if has_translation(t) then
        trans[t].stale := true;
      end;
      if trans[t].where = T_CORE then
        if trans[t].translated then
          trans[t].translated := false;
          undefine trans[t].stale;
        end;
      end;
    end;
    phase := CMD_CORE;
  end;

  -- Core answer. It may come from a PTE read before acceptance only if it
  -- is presented no later than the done cycle.
  if answer_in != ANSWER_NONE then
    index := oldest_pending();
    if index != TRANSACTIONS then
      trans[index].translated := true;
      trans[index].stale := answer_in = ANSWER_STALE;
    end;
  end;

  -- Core done (cycle D). After D the core returns nothing stale, so an
  -- untaken stale entry goes back to pending.
  if done then
    for t: trans_t do
      if trans[t].where = T_CORE then
        if trans[t].translated then
          if trans[t].stale then
            trans[t].translated := false;
            undefine trans[t].stale;
          end;
        end;
      end;
    end;
    old_left := open_old();
    others_left := command_in = CMD_IN_DONE_OTHERS;
    phase := CMD_HOLD;
  end;

  -- Other channels drain
  if hold & command_in = CMD_IN_STEP then
    others_left := false;
  end;

  -- Command completion
  if complete then
    for t: trans_t do
      if taken(t) then
        if !trans[t].new then
          error "old transaction open after the command completed";
        end;
        if trans[t].stale then
          error "stale translation open after the command completed";
        end;
      end;
      if has_translation(t) then
        if trans[t].stale then
          error "stale translation in the core after the command completed";
        end;
      end;
    end;
    for t: trans_t do
      if taken(t) then
        trans[t].new := false;
      end;
    end;
    phase := CMD_COMPLETE;
    undefine old_left;
    undefine others_left;
  end;
end;
end;

-- A finished run is quiescent and starts again. Without this rule its
-- last state would stutter and be reported as a deadlock.
rule "restart"
  finished()
==>
begin
  assert !presented "AxVALID with nothing queued";
  reset();
end;

-- INVARIANTS

invariant "output queue within its depth"
  count_where(T_QUEUED, T_ERROR) <= QUEUE_DEPTH;

invariant "core queue within its depth"
  count_where(T_CORE, T_CORE) <= CORE_DEPTH;

invariant "one response in the slice"
  count_where(T_SLICE, T_ERROR) <= 1;

invariant "AxVALID only for a queued translation"
  presented ->
  (first_where(T_QUEUED, T_ERROR) != TRANSACTIONS &
   trans[first_where(T_QUEUED, T_ERROR)].where = T_QUEUED &
   !trans[first_where(T_QUEUED, T_ERROR)].faulted);

invariant "old count matches the old transactions open"
  phase = CMD_HOLD -> old_left = open_old();

invariant "nothing stale after the command completes"
  phase = CMD_COMPLETE ->
  forall t: trans_t do has_translation(t) -> !trans[t].stale end;

invariant "nothing new outside the hold"
  phase != CMD_HOLD -> forall t: trans_t do taken(t) -> !trans[t].new end;

-- COVERS

cover "old entry queued behind a presented one while the command holds"
  phase = CMD_HOLD & presented & count_where(T_QUEUED, T_QUEUED) = 2 &
  forall t: trans_t do taken(t) -> !trans[t].new end;

cover "old error entry waits for the issued count while the command holds"
  phase = CMD_HOLD & exists t: trans_t do
    trans[t].where = T_QUEUED & trans[t].faulted & !trans[t].new
  end & count_where(T_DOWN, T_SLICE) > 0;

cover "new error entry held"
  phase = CMD_HOLD & exists t: trans_t do
    trans[t].where = T_QUEUED & trans[t].faulted & trans[t].new
  end;

cover "stale translation open while the command holds"
  phase = CMD_HOLD & exists t: trans_t do taken(t) & trans[t].stale & !trans[t].new end;

cover "later ID answered first downstream"
  exists t: trans_t do exists u: trans_t do
    t < u & trans[t].where = T_DOWN & trans[u].where = T_SLICE
  end end;

cover "every structure occupied"
  count_where(T_CORE, T_CORE) = 1 & count_where(T_QUEUED, T_QUEUED) = 2 &
  count_where(T_DOWN, T_SLICE) = 1;
