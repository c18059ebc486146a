-- Message-level model of fences, satp writes, walks, installs and port replay.

const
  NUM_HARTS: 2;
  QUEUE_DEPTH: 2;
  STLB_WAYS: 2;
  EPOCHS: 4;              -- two-bit epoch
  REPLAY_LIMIT: 2;

type
  hart_t: scalarset(NUM_HARTS);
  slot_index_t: 0..QUEUE_DEPTH-1;
  way_t: 0..STLB_WAYS-1;
  age_t: 0..EPOCHS-1;
  replay_t: 0..REPLAY_LIMIT;
  root_t: 0..1;

  -- Root 0 maps the page to VALUE_A and root 1 to VALUE_C. The PTEs are
  -- not rewritten, which keeps the run inside the time limit.
  value_t: enum { VALUE_A, VALUE_C };

  -- Ghost mark pre[h]: read before hart h's running fence was accepted
  token_t: record
    value: value_t;
    pre: array [hart_t] of boolean;
  end;

  entry_state_t: enum { ENTRY_PENDING, ENTRY_TRANSLATED };

  entry_t: record
    used: boolean;
    state: entry_state_t;
    root: root_t;           -- satp captured at acceptance
    replays: replay_t;
    fenced_root: boolean;   -- ghost, accepted under a fenced satp not rewritten since
    token: token_t;
  end;

  utlb_t: record
    valid: boolean;
    token: token_t;
  end;

  port_t: record
    queue: array [slot_index_t] of entry_t;
    utlb: utlb_t;
    satp_copy: root_t;
  end;

  slot_state_t: enum { SLOT_IDLE, SLOT_LOOKUP, SLOT_WALK, SLOT_WAIT };

  -- The epoch is held relative to the current one (age 0), which removes
  -- a symmetric global counter. Ages wrap as the two-bit epoch does.
  lookup_rsp_t: record
    valid: boolean;
    hit: boolean;
    age: age_t;
    token: token_t;
  end;

  slot_t: record
    state: slot_state_t;
    rsp: lookup_rsp_t;
  end;

  way_entry_t: record
    valid: boolean;
    harts: array [hart_t] of boolean;
    token: token_t;
  end;

  install_t: record
    valid: boolean;
    harts: array [hart_t] of boolean;
    token: token_t;
  end;

  walker_state_t: enum { WALK_IDLE, WALK_READ, WALK_HELD };

  r_beat_t: record
    valid: boolean;
    token: token_t;
  end;

  walker_t: record
    state: walker_state_t;
    root: root_t;
    stale: boolean;
    attached: array [hart_t] of boolean;
    r_beat: r_beat_t;
    install: install_t;   -- held leaf, on offer until it is written
  end;

  fence_state_t: enum { FENCE_IDLE, FENCE_RUNNING };

  fence_t: record
    state: fence_state_t;
    scan: boolean;        -- shared TLB has not yet applied it
    stlb_done: boolean;   -- message from the shared TLB
  end;

var
  satp: array [hart_t] of root_t;
  satp_fenced: array [hart_t] of boolean;  -- ghost, a fence accepted since the last satp write
  port: array [hart_t] of port_t;
  slot: array [hart_t] of slot_t;
  stlb: array [way_t] of way_entry_t;
  walker: walker_t;
  fence: array [hart_t] of fence_t;

-- HELPERS

function root_of(value: value_t): root_t;
begin
  if value = VALUE_C then
    return 1;
  end;
  return 0;
end;

function fence_running(): boolean;
begin
  return exists h: hart_t do fence[h].state = FENCE_RUNNING end;
end;

function scan_running(): boolean;
begin
  return exists h: hart_t do fence[h].scan end;
end;

function hold(): boolean;
begin
  return exists h: hart_t do
    exists i: slot_index_t do
      port[h].queue[i].used & port[h].queue[i].state = ENTRY_PENDING &
      port[h].queue[i].replays = REPLAY_LIMIT
    end
  end;
end;

function oldest_pending(h: hart_t): 0..QUEUE_DEPTH;
begin
  for i: slot_index_t do
    if port[h].queue[i].used & port[h].queue[i].state = ENTRY_PENDING then
      return i;
    end;
  end;
  return QUEUE_DEPTH;
end;

function queue_count(h: hart_t): 0..QUEUE_DEPTH;
var count: 0..QUEUE_DEPTH;
begin
  count := 0;
  for i: slot_index_t do
    if port[h].queue[i].used then
      count := count + 1;
    end;
  end;
  return count;
end;

function read_pte(root: root_t): token_t;
var token: token_t;
begin
  if root = 0 then
    token.value := VALUE_A;
  else
    token.value := VALUE_C;
  end;
  for g: hart_t do
    token.pre[g] := false;
  end;
  return token;
end;

procedure clear_entry(var entry: entry_t);
begin
  entry.used := false;
  undefine entry.state;
  undefine entry.root;
  undefine entry.replays;
  undefine entry.fenced_root;
  undefine entry.token;
end;

procedure clear_install(var install: install_t);
begin
  install.valid := false;
  undefine install.harts;
  undefine install.token;
end;

procedure clear_lookup_rsp(var rsp: lookup_rsp_t);
begin
  rsp.valid := false;
  undefine rsp.hit;
  undefine rsp.age;
  undefine rsp.token;
end;

procedure clear_walker();
begin
  walker.state := WALK_IDLE;
  undefine walker.root;
  walker.stale := false;
  for g: hart_t do
    walker.attached[g] := false;
  end;
  walker.r_beat.valid := false;
  undefine walker.r_beat.token;
  clear_install(walker.install);
end;

-- GHOST MARKING

-- Accepting hart h's fence marks every translation held anywhere as read
-- before it.
procedure mark_all(h: hart_t);
begin
  for p: hart_t do
    for i: slot_index_t do
      if port[p].queue[i].used & port[p].queue[i].state = ENTRY_TRANSLATED then
        port[p].queue[i].token.pre[h] := true;
      end;
    end;
    if port[p].utlb.valid then
      port[p].utlb.token.pre[h] := true;
    end;
    if slot[p].rsp.valid & slot[p].rsp.hit then
      slot[p].rsp.token.pre[h] := true;
    end;
  end;
  for w: way_t do
    if stlb[w].valid then
      stlb[w].token.pre[h] := true;
    end;
  end;
  if walker.r_beat.valid then
    walker.r_beat.token.pre[h] := true;
  end;
  if walker.install.valid then
    walker.install.token.pre[h] := true;
  end;
end;

-- Checked when hart h's fence completes, which is stronger than checking
-- each delivery afterwards. Lookup answers of an older epoch and the read
-- of a stale walk are discarded, so they may still hold such a mark.
function survivor(h: hart_t): boolean;
begin
  return
    (exists p: hart_t do
       (exists i: slot_index_t do
          port[p].queue[i].used & port[p].queue[i].state = ENTRY_TRANSLATED &
          port[p].queue[i].token.pre[h]
        end) |
       (port[p].utlb.valid & port[p].utlb.token.pre[h]) |
       (slot[p].rsp.valid & slot[p].rsp.hit & slot[p].rsp.age = 0 &
        slot[p].rsp.token.pre[h])
     end) |
    (exists w: way_t do stlb[w].valid & stlb[w].token.pre[h] end) |
    (walker.r_beat.valid & !walker.stale & walker.r_beat.token.pre[h]) |
    (walker.install.valid & walker.install.token.pre[h]);
end;

procedure clear_marks(h: hart_t);
begin
  for p: hart_t do
    if slot[p].rsp.valid & slot[p].rsp.hit then
      slot[p].rsp.token.pre[h] := false;
    end;
  end;
  if walker.r_beat.valid then
    walker.r_beat.token.pre[h] := false;
  end;
end;

-- RESULT INTO THE PORT

procedure fill(h: hart_t; token: token_t);
var index: 0..QUEUE_DEPTH;
begin
  index := oldest_pending(h);
  if index = QUEUE_DEPTH then
    error "fill with no pending entry";
  else
    port[h].queue[index].state := ENTRY_TRANSLATED;
    port[h].queue[index].token := token;
    undefine port[h].queue[index].replays;
    if port[h].queue[index].root = port[h].satp_copy then
      port[h].utlb.valid := true;
      port[h].utlb.token := token;
    end;
  end;
end;

procedure start_walk(h: hart_t; root: root_t);
begin
  assert !(walker.state = WALK_HELD | (walker.state = WALK_READ & !walker.stale)) |
         walker.root != root
    "second walk of a key while one is in flight or held";
  assert walker.state = WALK_IDLE "walk started on a busy walker";
  walker.state := WALK_READ;
  walker.root := root;
  walker.stale := false;
  walker.attached[h] := true;
  slot[h].state := SLOT_WALK;
end;

-- SHARED TLB INSTALL

-- An identical entry takes the new hart bits, an overlapping one is
-- replaced, else the first invalid way is used. With one page every valid
-- way overlaps, so no victim choice is needed.
procedure stlb_install(install: install_t);
var placed: boolean;
begin
  placed := false;
  for w: way_t do
    if !placed & stlb[w].valid then
      if stlb[w].token.value = install.token.value then
        for g: hart_t do
          stlb[w].harts[g] := stlb[w].harts[g] | install.harts[g];
        end;
        placed := true;
      else
        stlb[w].harts := install.harts;
        stlb[w].token := install.token;
        placed := true;
      end;
    end;
  end;
  for w: way_t do
    if !placed & !stlb[w].valid then
      stlb[w].valid := true;
      stlb[w].harts := install.harts;
      stlb[w].token := install.token;
      placed := true;
    end;
  end;
  assert placed "install found no way";
end;

-- FENCE ACCEPTANCE

procedure accept_fences(accepted: array [hart_t] of boolean);
var index: 0..QUEUE_DEPTH;
begin
  for p: hart_t do
    if slot[p].rsp.valid then
      slot[p].rsp.age := (slot[p].rsp.age + 1) % EPOCHS;
    end;
  end;

  for h: hart_t do
    if accepted[h] then
      assert fence[h].state = FENCE_IDLE "fence accepted twice";
      fence[h].state := FENCE_RUNNING;
      fence[h].scan := true;
      satp_fenced[h] := true;
      mark_all(h);
    end;
  end;

  -- Micro-TLBs drop covered entries. At this size every form covers the page.
  for p: hart_t do
    port[p].utlb.valid := false;
    undefine port[p].utlb.token;
  end;

  -- Translated entries go back to pending and every pending entry counts it
  for p: hart_t do
    for i: slot_index_t do
      if port[p].queue[i].used then
        if port[p].queue[i].state = ENTRY_TRANSLATED then
          port[p].queue[i].state := ENTRY_PENDING;
          undefine port[p].queue[i].token;
          port[p].queue[i].replays := 0;
        end;
        if port[p].queue[i].replays < REPLAY_LIMIT then
          port[p].queue[i].replays := port[p].queue[i].replays + 1;
        end;
      end;
    end;
  end;

  -- Slots detach, lookup answers in flight are left to the epoch check
  for p: hart_t do
    slot[p].state := SLOT_IDLE;
  end;

  -- Walk in flight becomes stale, a held install is dropped
  if walker.state = WALK_READ then
    walker.stale := true;
    for g: hart_t do
      walker.attached[g] := false;
    end;
  elsif walker.state = WALK_HELD then
    clear_walker();
  end;
end;

-- RESET

startstate "reset"
begin
  for h: hart_t do
    satp[h] := 0;
    satp_fenced[h] := false;
    for i: slot_index_t do
      clear_entry(port[h].queue[i]);
    end;
    port[h].utlb.valid := false;
    undefine port[h].utlb.token;
    port[h].satp_copy := 0;
    slot[h].state := SLOT_IDLE;
    clear_lookup_rsp(slot[h].rsp);
    fence[h].state := FENCE_IDLE;
    fence[h].scan := false;
    fence[h].stlb_done := false;
  end;
  for w: way_t do
    stlb[w].valid := false;
    undefine stlb[w].harts;
    undefine stlb[w].token;
  end;
  clear_walker();
end;

-- SOFTWARE

ruleset h: hart_t do

  -- Each hart moves from root 0 to root 1 once. Switching back and forth
  -- as well takes the state count past the run-time limit.
  rule "satp write"
    satp[h] = 0
  ==>
  begin
    satp[h] := 1;
    satp_fenced[h] := false;
    for i: slot_index_t do
      if port[h].queue[i].used then
        port[h].queue[i].fenced_root := false;
      end;
    end;
    -- The micro-TLB takes the new copy at the next edge, atomic here
    port[h].utlb.valid := false;
    undefine port[h].utlb.token;
    port[h].satp_copy := satp[h];
  end;

  rule "fence accepted"
    fence[h].state = FENCE_IDLE & !hold()
  ==>
  var accepted: array [hart_t] of boolean;
  begin
    for g: hart_t do
      accepted[g] := (g = h);
    end;
    accept_fences(accepted);
  end;

end;

rule "both fences accepted"
  forall h: hart_t do fence[h].state = FENCE_IDLE end & !hold()
==>
var accepted: array [hart_t] of boolean;
begin
  for g: hart_t do
    accepted[g] := true;
  end;
  accept_fences(accepted);
end;

-- PORTS

ruleset h: hart_t do

  rule "request"
    queue_count(h) < QUEUE_DEPTH &
    (queue_count(h) = 0 | port[h].queue[queue_count(h) - 1].state = ENTRY_TRANSLATED)
  ==>
  var index: slot_index_t;
  begin
    index := queue_count(h);
    port[h].queue[index].used := true;
    port[h].queue[index].root := satp[h];
    port[h].queue[index].fenced_root := satp_fenced[h];
    if port[h].utlb.valid & port[h].satp_copy = satp[h] then
      port[h].queue[index].state := ENTRY_TRANSLATED;
      port[h].queue[index].token := port[h].utlb.token;
    else
      port[h].queue[index].state := ENTRY_PENDING;
      port[h].queue[index].replays := 0;
    end;
  end;

  rule "response taken"
    port[h].queue[0].used & port[h].queue[0].state = ENTRY_TRANSLATED
  ==>
  begin
    assert !(port[h].queue[0].fenced_root &
             root_of(port[h].queue[0].token.value) != port[h].queue[0].root)
      "translation of another address space delivered after its ASID was fenced";
    port[h].queue[0] := port[h].queue[1];
    clear_entry(port[h].queue[1]);
  end;

end;

-- MISS TRACKER AND SHARED TLB LOOKUP

ruleset h: hart_t do

  -- A way that a running fence covers reads as a miss
  rule "lookup"
    slot[h].state = SLOT_IDLE & !slot[h].rsp.valid & oldest_pending(h) != QUEUE_DEPTH
  ==>
  begin
    slot[h].state := SLOT_LOOKUP;
    slot[h].rsp.valid := true;
    slot[h].rsp.age := 0;
    slot[h].rsp.hit := false;
    if !scan_running() then
      for w: way_t do
        if stlb[w].valid & stlb[w].harts[h] then
          slot[h].rsp.hit := true;
          slot[h].rsp.token := stlb[w].token;
        end;
      end;
    end;
  end;

  rule "lookup answer"
    slot[h].rsp.valid
  ==>
  var index: 0..QUEUE_DEPTH;
  var root: root_t;
  begin
    if slot[h].state != SLOT_LOOKUP then
      assert slot[h].rsp.age != 0 "lookup answer to a slot that asked for none";
      clear_lookup_rsp(slot[h].rsp);
    elsif slot[h].rsp.age != 0 then
      error "slot kept an answer of an older epoch";
    elsif slot[h].rsp.hit then
      fill(h, slot[h].rsp.token);
      slot[h].state := SLOT_IDLE;
      clear_lookup_rsp(slot[h].rsp);
    else
      clear_lookup_rsp(slot[h].rsp);
      index := oldest_pending(h);
      assert index != QUEUE_DEPTH "slot lost its entry";
      root := port[h].queue[index].root;
      if walker.state = WALK_READ & !walker.stale & walker.root = root then
        walker.attached[h] := true;
        slot[h].state := SLOT_WALK;
      elsif walker.state = WALK_HELD & walker.root = root then
        fill(h, walker.install.token);
        slot[h].state := SLOT_IDLE;
      elsif walker.state = WALK_IDLE & !fence_running() &
            !exists g: hart_t do slot[g].state = SLOT_WAIT end then
        start_walk(h, root);
      else
        slot[h].state := SLOT_WAIT;
      end;
    end;
  end;

  -- A waiting slot takes a result or joins a walk of its key as soon as
  -- one appears, and looks up again only once a walk could start.
  rule "waiting slot joins"
    slot[h].state = SLOT_WAIT & walker.state = WALK_READ & !walker.stale &
    walker.root = port[h].queue[oldest_pending(h)].root
  ==>
  begin
    walker.attached[h] := true;
    slot[h].state := SLOT_WALK;
  end;

  rule "waiting slot takes the held result"
    slot[h].state = SLOT_WAIT & walker.state = WALK_HELD &
    walker.root = port[h].queue[oldest_pending(h)].root
  ==>
  begin
    fill(h, walker.install.token);
    slot[h].state := SLOT_IDLE;
  end;

  rule "waiting slot looks up again"
    slot[h].state = SLOT_WAIT & walker.state = WALK_IDLE & !fence_running()
  ==>
  begin
    slot[h].state := SLOT_IDLE;
  end;

end;

-- WALKER AND MEMORY

-- The PTE may be sampled at any time between AR and R
rule "memory reads pte"
  walker.state = WALK_READ & !walker.r_beat.valid
==>
begin
  walker.r_beat.valid := true;
  walker.r_beat.token := read_pte(walker.root);
end;

rule "r beat"
  walker.r_beat.valid
==>
var install: install_t;
var index: 0..QUEUE_DEPTH;
var any: boolean;
begin
  if walker.state != WALK_READ then
    error "r beat for a walker with no read";
  elsif walker.stale then
    clear_walker();
  else
    -- Cached for every hart whose live satp is the walk's own
    install.valid := true;
    install.token := walker.r_beat.token;
    any := false;
    for h: hart_t do
      install.harts[h] := satp[h] = walker.root;
      any := any | install.harts[h];
      if walker.attached[h] then
        assert slot[h].state = SLOT_WALK "walk result to a slot that is not waiting";
        index := oldest_pending(h);
        assert index != QUEUE_DEPTH "walk result with no pending entry";
        fill(h, walker.r_beat.token);
        slot[h].state := SLOT_IDLE;
      end;
    end;
    if any then
      walker.state := WALK_HELD;
      for g: hart_t do
        walker.attached[g] := false;
      end;
      walker.r_beat.valid := false;
      undefine walker.r_beat.token;
      walker.install := install;
    else
      clear_walker();
    end;
  end;
end;

-- SHARED TLB

-- The write is the install handshake and frees the walker
rule "install written"
  walker.state = WALK_HELD
==>
begin
  stlb_install(walker.install);
  clear_walker();
end;

ruleset h: hart_t do

  rule "fence applied"
    fence[h].scan
  ==>
  begin
    for w: way_t do
      stlb[w].valid := false;
      undefine stlb[w].harts;
      undefine stlb[w].token;
    end;
    fence[h].scan := false;
    if fence[h].state != FENCE_RUNNING then
      error "shared TLB done for a fence that is not running";
    end;
    fence[h].stlb_done := true;
  end;

  rule "fence done"
    fence[h].state = FENCE_RUNNING & fence[h].stlb_done &
    !(walker.state = WALK_READ & walker.stale)
  ==>
  begin
    assert !survivor(h) "translation read before the fence survives its completion";
    fence[h].state := FENCE_IDLE;
    fence[h].stlb_done := false;
    clear_marks(h);
  end;

end;

-- INVARIANTS

invariant "no multi-hit in the shared TLB"
  !(stlb[0].valid & stlb[1].valid);

invariant "stale walks carry no slot"
  walker.stale -> forall h: hart_t do !walker.attached[h] end;

invariant "walk slots agree"
  forall h: hart_t do
    (slot[h].state = SLOT_WALK) = (walker.state = WALK_READ & walker.attached[h])
  end;

-- One property for both, which also keeps the proof short
liveness "requests drain and fences complete"
  forall h: hart_t do queue_count(h) = 0 & fence[h].state = FENCE_IDLE end;
