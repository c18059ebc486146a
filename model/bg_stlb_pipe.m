-- Cycle model of one shared-TLB set with two ports, two walkers and their held installs.

const
  PORTS: 2;
  WALKERS: 2;
  WAYS: 2;
  INSTALL_AGE_LIMIT: 2;   -- 8 in the RTL
  SCAN_AGE_LIMIT: 2;
  LOOKUP_LIMIT: 2;        -- per request between two acceptances

type
  port_t: 0..PORTS-1;
  walker_index_t: 0..WALKERS-1;
  way_t: 0..WAYS-1;
  waiter_t: 0..PORTS;     -- PORTS is none

  -- Three 4 KiB pages of one set, a 2 MiB page over X and Z, and a walk
  -- fault on each page
  page_t: enum { PAGE_X, PAGE_Y, PAGE_Z, SUPER, FAULT_X, FAULT_Y, FAULT_Z };
  address_t: enum { ADDRESS_X, ADDRESS_Y, ADDRESS_Z };

  fence_form_t: enum { FENCE_GLOBAL, FENCE_ASID, FENCE_VADDR_X };

  -- Ghost mark pre: read before the running fence was accepted and covered by it
  token_t: record
    page: page_t;
    pre: boolean;
  end;

  way_entry_t: record
    valid: boolean;       -- flop
    token: token_t;       -- SRAM word
  end;

  operation_t: enum { OP_NONE, OP_LOOKUP, OP_INSTALL, OP_SCAN };

  -- Stage 1 lives for one cycle, so it is at most one acceptance old
  stage1_t: record
    operation: operation_t;
    port: port_t;                       -- lookup
    walker: walker_index_t;             -- install
    stale: boolean;                     -- granted in an acceptance cycle
    ways: array [way_t] of way_entry_t; -- valid bits and SRAM word read in stage 0
  end;

  fence_t: record
    running: boolean;     -- accepted and not yet complete
    form: fence_form_t;
    scan: boolean;        -- scan read still to be granted
    wait: 0..SCAN_AGE_LIMIT;
    cleared: boolean;     -- valid bits cleared at the last edge
    applied: boolean;     -- shared TLB has reported done
  end;

  -- One queue entry per port, with its miss-tracker slot
  port_state_t: enum {
    PORT_EMPTY, PORT_REQUEST, PORT_LOOKUP, PORT_WALK, PORT_WAIT, PORT_DONE
  };

  port_entry_t: record
    state: port_state_t;
    address: address_t;
    token: token_t;             -- result, PORT_DONE only
    walker: walker_index_t;     -- attached walk, PORT_WALK only
    kept: boolean;              -- a walker is kept for this lookup
    lookups: 0..LOOKUP_LIMIT;   -- ghost
  end;

  utlb_t: record
    valid: boolean;
    token: token_t;
  end;

  walker_state_t: enum { WALK_IDLE, WALK_READ, WALK_HELD };

  walker_t: record
    state: walker_state_t;
    address: address_t;
    stale: boolean;
    leaf: token_t;                -- held install, WALK_HELD only
    wait: 0..INSTALL_AGE_LIMIT;   -- install age
  end;

  input_request_t: enum { REQUEST_NONE, REQUEST_X, REQUEST_Y, REQUEST_Z };
  input_beat_t: enum { BEAT_NONE, BEAT_PAGE, BEAT_SUPER, BEAT_FAULT };
  input_fence_t: enum { FENCE_NONE, FENCE_IN_GLOBAL, FENCE_IN_ASID, FENCE_IN_VADDR_X };

var
  set: array [way_t] of way_entry_t;
  plru: way_t;            -- next victim
  stage1: stage1_t;
  fence: fence_t;
  port: array [port_t] of port_entry_t;
  utlb: utlb_t;           -- one micro-TLB entry, port 0 only
  walker: array [walker_index_t] of walker_t;
  last_port: port_t;      -- lookup round robin
  first_waiter: waiter_t;
  walkers_built: 1..WALKERS;  -- one in the small build, two in the large

-- MATCH RULES

function page_of(address: address_t): page_t;
begin
  if address = ADDRESS_X then
    return PAGE_X;
  elsif address = ADDRESS_Y then
    return PAGE_Y;
  end;
  return PAGE_Z;
end;

function fault_of(address: address_t): page_t;
begin
  if address = ADDRESS_X then
    return FAULT_X;
  elsif address = ADDRESS_Y then
    return FAULT_Y;
  end;
  return FAULT_Z;
end;

function covers(page: page_t; address: address_t): boolean;
begin
  return page = page_of(address) | (page = SUPER & address != ADDRESS_Y);
end;

function answers(page: page_t; address: address_t): boolean;
begin
  return covers(page, address) | page = fault_of(address);
end;

function is_fault(page: page_t): boolean;
begin
  return page = FAULT_X | page = FAULT_Y | page = FAULT_Z;
end;

function overlaps(a: page_t; b: page_t): boolean;
begin
  return a = b | (a = SUPER & b != PAGE_Y) | (b = SUPER & a != PAGE_Y);
end;

function fence_covers(form: fence_form_t; page: page_t): boolean;
begin
  return form != FENCE_VADDR_X | page = PAGE_X | page = SUPER | page = FAULT_X;
end;

function leaf_of(beat: input_beat_t; address: address_t): page_t;
begin
  if beat = BEAT_SUPER then
    return SUPER;
  elsif beat = BEAT_PAGE then
    return page_of(address);
  end;
  return fault_of(address);
end;

function pending(p: port_t): boolean;
begin
  return port[p].state = PORT_REQUEST | port[p].state = PORT_LOOKUP |
         port[p].state = PORT_WALK | port[p].state = PORT_WAIT;
end;

-- WALKER ALLOCATION

function free_walkers(): 0..WALKERS;
var count: 0..WALKERS;
begin
  count := 0;
  for w: walker_index_t do
    if w < walkers_built & walker[w].state = WALK_IDLE then
      count := count + 1;
    end;
  end;
  return count;
end;

-- Walkers that other ports have a claim on. A kept lookup has one, and so
-- has every waiting port that waited longer. A kept lookup was granted its
-- walker before any port now waiting, and a port that is not waiting is
-- younger than every waiting one.
function claimed(p: port_t): 0..PORTS;
var count: 0..PORTS;
begin
  count := 0;
  for r: port_t do
    if r != p then
      if port[r].kept then
        count := count + 1;
      elsif port[r].state = PORT_WAIT & !port[p].kept &
            (port[p].state != PORT_WAIT | first_waiter = r) then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function start_allowed(p: port_t): boolean;
begin
  return !fence.running & free_walkers() > claimed(p);
end;

-- GHOST CHECK

-- A fence may complete only when nothing it covers that was read before
-- its acceptance can still reach a port. A lookup in stage 1 of an older
-- epoch is discarded, so it does not count.
function survivor(): boolean;
begin
  return
    (exists w: way_t do set[w].valid & set[w].token.pre end) |
    (utlb.valid & utlb.token.pre) |
    (exists p: port_t do
       (port[p].state = PORT_DONE & port[p].token.pre)
     end) |
    (exists w: walker_index_t do
       walker[w].state = WALK_HELD & walker[w].leaf.pre
     end) |
    (stage1.operation = OP_LOOKUP & !stage1.stale &
     exists w: way_t do stage1.ways[w].valid & stage1.ways[w].token.pre end);
end;

procedure clear_marks();
begin
  if stage1.operation = OP_LOOKUP then
    for w: way_t do
      if stage1.ways[w].valid then
        stage1.ways[w].token.pre := false;
      end;
    end;
  end;
end;

procedure mark(var token: token_t; form: fence_form_t);
begin
  if fence_covers(form, token.page) then
    token.pre := true;
  end;
end;

-- STATE HELPERS

procedure invalidate(w: way_t);
begin
  set[w].valid := false;
  undefine set[w].token;
end;

procedure clear_stage1();
begin
  stage1.operation := OP_NONE;
  undefine stage1.port;
  undefine stage1.walker;
  undefine stage1.stale;
  undefine stage1.ways;
end;

procedure clear_port(p: port_t);
begin
  port[p].state := PORT_EMPTY;
  undefine port[p].address;
  undefine port[p].token;
  undefine port[p].walker;
  port[p].kept := false;
  undefine port[p].lookups;
end;

procedure clear_walker(w: walker_index_t);
begin
  walker[w].state := WALK_IDLE;
  undefine walker[w].address;
  walker[w].stale := false;
  undefine walker[w].leaf;
  undefine walker[w].wait;
end;

procedure clear_fence();
begin
  fence.running := false;
  undefine fence.form;
  fence.scan := false;
  fence.wait := 0;
  fence.cleared := false;
  fence.applied := false;
end;

-- Fill and micro-TLB refill. Never called in an acceptance cycle.
procedure fill(p: port_t; token: token_t);
begin
  assert pending(p) "fill into a port with nothing pending";
  assert answers(token.page, port[p].address) "fill with a result for another page";
  port[p].state := PORT_DONE;
  port[p].token := token;
  undefine port[p].walker;
  port[p].kept := false;
  undefine port[p].lookups;
  if p = 0 & !is_fault(token.page) then
    utlb.valid := true;
    utlb.token := token;
  end;
end;

-- RESET

ruleset built: 1..WALKERS do
startstate "reset"
begin
  walkers_built := built;
  for w: way_t do
    invalidate(w);
  end;
  plru := 0;
  clear_stage1();
  clear_fence();
  for p: port_t do
    clear_port(p);
  end;
  utlb.valid := false;
  undefine utlb.token;
  for w: walker_index_t do
    clear_walker(w);
  end;
  last_port := PORTS - 1;
  first_waiter := PORTS;
end;
end;

-- CLOCK CYCLE

-- Every rule is one clock cycle with freely chosen inputs. Decisions read
-- the state at the start of the cycle. Drops act on that state, and a
-- write at the same edge wins over them, as it does in the flops. The AXI
-- R channel carries one last beat per cycle, and to keep the run short one
-- request is transferred and one response taken per cycle.
ruleset new_request: input_request_t; request_port: port_t;
        take_port: waiter_t;
        beat: input_beat_t; beat_walker: walker_index_t;
        fence_in: input_fence_t do
rule "cycle"
  (new_request = REQUEST_NONE -> request_port = 0) &
  (beat = BEAT_NONE -> beat_walker = 0) &
  (fence_in = FENCE_NONE | !fence.running) &
  (take_port = PORTS | port[take_port].state = PORT_DONE) &
  (new_request = REQUEST_NONE | port[request_port].state = PORT_EMPTY |
   take_port = request_port) &
  (beat = BEAT_NONE | walker[beat_walker].state = WALK_READ) &
  (beat != BEAT_SUPER | walker[beat_walker].address != ADDRESS_Y)
==>
var accept: boolean;
var form: fence_form_t;
var stlb_done: boolean;
var stlb_active: boolean;
var complete: boolean;
var request: array [port_t] of input_request_t;
var take: array [port_t] of boolean;
var before: array [port_t] of port_entry_t;
var walker_before: array [walker_index_t] of walker_t;
var done: array [walker_index_t] of boolean;
var offered: array [walker_index_t] of boolean;
var result: array [walker_index_t] of token_t;
var grant: operation_t;
var grant_port: port_t;
var grant_walker: walker_index_t;
var next_stage1: stage1_t;
var hits: 0..WAYS;
var hit_way: way_t;
var target: way_t;
var found: boolean;
var keep: array [way_t] of boolean;
var starter: 0..WALKERS;
var may_start: boolean;
var retry: array [port_t] of boolean;
var q: port_t;
var w: walker_index_t;
begin
  for r: port_t do
    take[r] := take_port = r;
    if r = request_port then
      request[r] := new_request;
    else
      request[r] := REQUEST_NONE;
    end;
  end;

  accept := fence_in != FENCE_NONE;
  if fence_in = FENCE_IN_GLOBAL then
    form := FENCE_GLOBAL;
  elsif fence_in = FENCE_IN_ASID then
    form := FENCE_ASID;
  elsif fence_in = FENCE_IN_VADDR_X then
    form := FENCE_VADDR_X;
  end;

  -- Done is pulsed in the cycle after the clearing edge. A lookup that read
  -- the old valid bits in the clearing cycle is then in stage 1 while the
  -- fence still runs, so it reads as a miss.
  stlb_done := fence.cleared;
  stlb_active := fence.running & !fence.applied;
  complete := fence.running & (fence.applied | stlb_done) &
              !exists v: walker_index_t do
                 walker[v].state = WALK_READ & walker[v].stale
               end;

  -- RESULTS ON OFFER
  -- From the last R beat until the leaf is written, and never in an
  -- acceptance cycle.
  for v: walker_index_t do
    done[v] := beat != BEAT_NONE & beat_walker = v;
    offered[v] := false;
    undefine result[v];
    if walker[v].state = WALK_READ & done[v] then
      result[v].page := leaf_of(beat, walker[v].address);
      result[v].pre := walker[v].stale & fence_covers(fence.form, result[v].page);
      offered[v] := !accept & !walker[v].stale;
    elsif walker[v].state = WALK_HELD then
      result[v] := walker[v].leaf;
      offered[v] := !accept;
    end;
  end;

  -- ALLOCATION FROM THE START OF THE CYCLE
  if stage1.operation = OP_LOOKUP then
    may_start := start_allowed(stage1.port);
  else
    may_start := false;
  end;
  for r: port_t do
    retry[r] := port[r].state = PORT_WAIT & start_allowed(r) &
                !exists v: walker_index_t do
                   walker[v].state != WALK_IDLE & !walker[v].stale &
                   walker[v].address = port[r].address
                 end;
  end;

  -- PORT HANDOVER
  for r: port_t do
    if take[r] then
      clear_port(r);
    end;
  end;
  before := port;
  walker_before := walker;

  -- Micro-TLB drop at acceptance, on the contents at the start of the cycle
  if accept & utlb.valid then
    if fence_covers(form, utlb.token.page) then
      utlb.valid := false;
      undefine utlb.token;
    end;
  end;

  -- STAGE 0 ARBITRATION
  -- A stage 1 install write holds the SRAM. Otherwise an ASID scan goes
  -- first, then an aged vaddr scan, an aged install, a lookup, a vaddr scan
  -- and an install.
  grant := OP_NONE;
  undefine grant_port;
  undefine grant_walker;
  if stage1.operation != OP_INSTALL then
    if fence.scan & fence.form = FENCE_ASID then
      grant := OP_SCAN;
    elsif fence.scan & fence.wait = SCAN_AGE_LIMIT then
      grant := OP_SCAN;
    elsif exists v: walker_index_t do
            walker[v].state = WALK_HELD & walker[v].wait = INSTALL_AGE_LIMIT
          end then
      grant := OP_INSTALL;
      found := false;
      for v: walker_index_t do
        if !found & walker[v].state = WALK_HELD & walker[v].wait = INSTALL_AGE_LIMIT then
          grant_walker := v;
          found := true;
        end;
      end;
    elsif exists r: port_t do port[r].state = PORT_REQUEST end then
      grant := OP_LOOKUP;
      if port[(last_port + 1) % PORTS].state = PORT_REQUEST then
        grant_port := (last_port + 1) % PORTS;
      else
        grant_port := last_port;
      end;
    elsif fence.scan then
      grant := OP_SCAN;
    elsif exists v: walker_index_t do walker[v].state = WALK_HELD end then
      grant := OP_INSTALL;
      found := false;
      for v: walker_index_t do
        if !found & walker[v].state = WALK_HELD then
          grant_walker := v;
          found := true;
        end;
      end;
    end;
  end;

  next_stage1.operation := grant;
  undefine next_stage1.port;
  undefine next_stage1.walker;
  undefine next_stage1.stale;
  undefine next_stage1.ways;
  if grant != OP_NONE then
    next_stage1.stale := false;
    for v: way_t do
      next_stage1.ways[v] := set[v];
    end;
  end;
  if grant = OP_LOOKUP then
    next_stage1.port := grant_port;
  end;
  if grant = OP_INSTALL then
    next_stage1.walker := grant_walker;
  end;

  -- STAGE 1 CLEAR
  if stage1.operation = OP_SCAN then
    for v: way_t do
      if set[v].valid & fence_covers(fence.form, set[v].token.page) then
        invalidate(v);
      end;
    end;
    fence.cleared := true;
  end;

  if stlb_active & fence.form = FENCE_GLOBAL & !fence.cleared then
    for v: way_t do
      invalidate(v);
    end;
    fence.cleared := true;
  end;

  -- STAGE 1 LOOKUP AND MISS
  -- Nothing is filled in an acceptance cycle, and an answer of an older
  -- epoch is dropped. The acceptance sends the slot back to its request.
  if stage1.operation = OP_LOOKUP & !stage1.stale & !accept then
    q := stage1.port;
    assert before[q].state = PORT_LOOKUP "lookup answer with no slot waiting";
    hits := 0;
    for v: way_t do
      if stage1.ways[v].valid & covers(stage1.ways[v].token.page, before[q].address) &
         !(stlb_active & fence_covers(fence.form, stage1.ways[v].token.page)) then
        hits := hits + 1;
        hit_way := v;
      end;
    end;
    assert hits <= 1 "multi-hit in the shared TLB";

    if hits = 1 then
      fill(q, stage1.ways[hit_way].token);
      plru := 1 - hit_way;
    elsif exists v: walker_index_t do
            offered[v] & walker_before[v].address = before[q].address
          end then
      for v: walker_index_t do
        if pending(q) & offered[v] & walker_before[v].address = before[q].address then
          fill(q, result[v]);
        end;
      end;
    elsif exists v: walker_index_t do
            walker_before[v].state = WALK_READ & !walker_before[v].stale &
            walker_before[v].address = before[q].address
          end then
      for v: walker_index_t do
        if walker_before[v].state = WALK_READ & !walker_before[v].stale &
           walker_before[v].address = before[q].address then
          port[q].state := PORT_WALK;
          port[q].walker := v;
        end;
      end;
      port[q].kept := false;
    elsif may_start then
      starter := WALKERS;
      for v: walker_index_t do
        if starter = WALKERS & v < walkers_built & walker[v].state = WALK_IDLE then
          starter := v;
        end;
      end;
      for v: walker_index_t do
        assert !((walker[v].state = WALK_HELD |
                  (walker[v].state = WALK_READ & !walker[v].stale)) &
                 walker[v].address = before[q].address)
          "second walk of a key while one is in flight or held";
      end;
      walker[starter].state := WALK_READ;
      walker[starter].address := before[q].address;
      walker[starter].stale := false;
      port[q].state := PORT_WALK;
      port[q].walker := starter;
      port[q].kept := false;
    else
      assert !before[q].kept "kept lookup found no walker";
      port[q].state := PORT_WAIT;
    end;
  end;

  -- STAGE 1 INSTALL
  -- The walker's held leaf is merged in stage 1, and the write is the
  -- install handshake. Overlapping ways are dropped and the new entry takes
  -- the first of them, else an invalid way, else the PLRU victim.
  if stage1.operation = OP_INSTALL & !stage1.stale & !accept then
    w := stage1.walker;
    assert walker[w].state = WALK_HELD "install write with no held leaf";
    found := false;
    for v: way_t do
      keep[v] := stage1.ways[v].valid;
      if stage1.ways[v].valid & overlaps(stage1.ways[v].token.page, walker[w].leaf.page) then
        keep[v] := false;
        if !found then
          target := v;
          found := true;
        end;
      end;
    end;
    for v: way_t do
      if !found & !stage1.ways[v].valid then
        target := v;
        found := true;
      end;
    end;
    if !found then
      target := plru;
    end;
    for v: way_t do
      if v = target then
        set[v].valid := true;
        set[v].token := walker[w].leaf;
      elsif !keep[v] then
        invalidate(v);
      end;
    end;
    plru := 1 - target;
    clear_walker(w);
  end;

  -- LAST R BEAT
  for v: walker_index_t do
    if done[v] & walker[v].state = WALK_READ then
      if walker[v].stale | accept then
        clear_walker(v);
      else
        for r: port_t do
          if before[r].state = PORT_WALK & before[r].walker = v then
            fill(r, result[v]);
          end;
        end;
        if is_fault(result[v].page) then
          clear_walker(v);
        else
          walker[v].state := WALK_HELD;
          walker[v].leaf := result[v];
          walker[v].wait := 0;
        end;
      end;
    end;
  end;


  -- WAITING SLOTS
  -- A waiting slot takes a result or joins a walk of its key as soon as one
  -- appears. It looks up again only once a walker is kept for it, so that
  -- second lookup cannot end in another wait.
  if !accept then
    for r: port_t do
      if before[r].state = PORT_WAIT then
        for v: walker_index_t do
          if port[r].state = PORT_WAIT & offered[v] &
             walker_before[v].address = before[r].address then
            fill(r, result[v]);
          end;
        end;
        for v: walker_index_t do
          if port[r].state = PORT_WAIT & !done[v] & walker_before[v].state = WALK_READ &
             !walker_before[v].stale & walker_before[v].address = before[r].address then
            port[r].state := PORT_WALK;
            port[r].walker := v;
          end;
        end;
        if port[r].state = PORT_WAIT & retry[r] then
          port[r].state := PORT_REQUEST;
          port[r].kept := true;
        end;
      end;
    end;
  end;

  -- NEW REQUESTS
  for r: port_t do
    if request[r] != REQUEST_NONE then
      assert port[r].state = PORT_EMPTY "request into a full port";
      port[r].state := PORT_REQUEST;
      port[r].lookups := 0;
      if request[r] = REQUEST_X then
        port[r].address := ADDRESS_X;
      elsif request[r] = REQUEST_Y then
        port[r].address := ADDRESS_Y;
      else
        port[r].address := ADDRESS_Z;
      end;
    end;
  end;

  -- LOOKUP GRANT
  if grant = OP_LOOKUP then
    assert port[grant_port].lookups < LOOKUP_LIMIT
      "more than two lookups by one request between two acceptances";
    port[grant_port].state := PORT_LOOKUP;
    port[grant_port].lookups := port[grant_port].lookups + 1;
    last_port := grant_port;
  end;

  -- INSTALL AGE
  for v: walker_index_t do
    if walker[v].state != WALK_HELD then
      undefine walker[v].wait;
    elsif walker_before[v].state != WALK_HELD then
      walker[v].wait := 0;
    elsif grant = OP_INSTALL & grant_walker = v then
      walker[v].wait := 0;
    elsif walker[v].wait < INSTALL_AGE_LIMIT then
      walker[v].wait := walker[v].wait + 1;
    end;
  end;

  -- FENCE
  if complete then
    clear_fence();
  elsif stlb_done then
    assert fence.running "shared TLB done with no fence running";
    fence.scan := false;
    fence.wait := 0;
    fence.cleared := false;
    fence.applied := true;
  elsif fence.scan then
    if grant = OP_SCAN then
      fence.scan := false;
    elsif fence.wait < SCAN_AGE_LIMIT then
      fence.wait := fence.wait + 1;
    end;
  end;

  -- ACCEPTANCE
  -- Translated entries that are not handed over go back to pending, slots
  -- restart, walks in flight go stale and held installs are dropped.
  if accept then
    fence.running := true;
    fence.form := form;
    fence.scan := form != FENCE_GLOBAL;
    fence.wait := 0;
    fence.cleared := false;
    fence.applied := false;

    for r: port_t do
      if before[r].state = PORT_DONE | pending(r) then
        port[r].state := PORT_REQUEST;
        undefine port[r].token;
        undefine port[r].walker;
        port[r].kept := false;
        port[r].lookups := 0;
      end;
    end;

    for v: walker_index_t do
      if walker[v].state = WALK_READ then
        walker[v].stale := true;
      elsif walker[v].state = WALK_HELD then
        clear_walker(v);
      end;
    end;

    -- Ghost marks on everything held after the acceptance edge
    for v: way_t do
      if set[v].valid then
        mark(set[v].token, form);
      end;
      if next_stage1.operation != OP_NONE & next_stage1.ways[v].valid then
        mark(next_stage1.ways[v].token, form);
      end;
    end;
    if utlb.valid then
      mark(utlb.token, form);
    end;
    for r: port_t do
      if port[r].state = PORT_DONE then
        mark(port[r].token, form);
      end;
    end;
    for v: walker_index_t do
      if walker[v].state = WALK_HELD then
        mark(walker[v].leaf, form);
      end;
    end;
    if next_stage1.operation != OP_NONE then
      next_stage1.stale := true;
    end;
  end;

  -- WAIT ORDER
  if first_waiter != PORTS then
    if port[first_waiter].state != PORT_WAIT then
      first_waiter := PORTS;
    end;
  end;
  for r: port_t do
    if first_waiter = PORTS & port[r].state = PORT_WAIT then
      first_waiter := r;
    end;
  end;

  -- STAGE REGISTER
  stage1 := next_stage1;

  if complete then
    assert !survivor() "translation read before the fence survives its completion";
    clear_marks();
  end;
end;
end;

-- INVARIANTS

invariant "no two valid ways overlap"
  forall a: way_t do forall b: way_t do
    (a != b & set[a].valid & set[b].valid) -> !overlaps(set[a].token.page, set[b].token.page)
  end end;

invariant "one live or held walk per key"
  forall a: walker_index_t do forall b: walker_index_t do
    (a != b & walker[a].state != WALK_IDLE & !walker[a].stale &
     walker[b].state != WALK_IDLE & !walker[b].stale) ->
    walker[a].address != walker[b].address
  end end;

invariant "attached slots follow their walk"
  forall r: port_t do
    port[r].state = PORT_WALK ->
    (walker[port[r].walker].state = WALK_READ & !walker[port[r].walker].stale &
     walker[port[r].walker].address = port[r].address)
  end;

invariant "kept lookups are pending"
  forall r: port_t do
    port[r].kept -> (port[r].state = PORT_REQUEST | port[r].state = PORT_LOOKUP)
  end;

-- One property for both, which also keeps the proof short
liveness "requests drain and fences complete"
  !fence.running & forall r: port_t do port[r].state = PORT_EMPTY end;
