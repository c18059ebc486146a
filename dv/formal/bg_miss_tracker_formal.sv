// Miss tracker with free ports, an abstract shared TLB and abstract walkers.
module bg_miss_tracker_formal
  import bg_pkg::*;
#(
    parameter int unsigned NUM_WALKERS     = 2,
    parameter bit          WALKER_PER_HART = 1'b0,
    parameter bit          CHECK_BOUNDS    = 1'b0,
    parameter int unsigned GRANT_BOUND     = 4,
    parameter int unsigned WALK_BOUND      = 8,
    parameter int unsigned RELEASE_BOUND   = 4,
    parameter int unsigned FENCE_BOUND     = 8,
    parameter int unsigned FRESH_BOUND     = 8,
    parameter int unsigned QUEUE_STARTS    = 4,
    parameter int unsigned FREE_TOTAL      = 64,
    parameter bit          LOOKUP_LEMMAS   = 1'b0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input satp_t [  NUM_HARTS-1:0]                  satp,
    input logic  [  NUM_PORTS-1:0]                  pend_valid,
    input logic  [  NUM_PORTS-1:0][VADDR_WIDTH-1:0] pend_vaddr,
    input logic  [  NUM_PORTS-1:0][            1:0] pend_access,
    input logic  [  NUM_PORTS-1:0][            1:0] pend_priv,
    input logic  [  NUM_PORTS-1:0]                  pend_sum,
    input logic  [  NUM_PORTS-1:0]                  pend_mxr,
    input satp_t [  NUM_PORTS-1:0]                  pend_satp,
    input logic  [  NUM_PORTS-1:0]                  pend_satp_left,
    input logic  [  NUM_PORTS-1:0]                  grant,
    input logic                                     lookup_hit,
    input leaf_t                                    lookup_leaf,
    input logic  [NUM_WALKERS-1:0]                  walk_end,      // leaf read in this cycle
    input logic  [NUM_WALKERS-1:0]                  walk_release,  // install or stale read over
    input logic  [NUM_WALKERS-1:0][            1:0] walk_fault,
    input leaf_t [NUM_WALKERS-1:0]                  walk_leaf,
    input logic                                     wc_hit,
    input logic  [LEVEL_WIDTH-1:0]                  wc_level,
    input logic  [  PPN_WIDTH-1:0]                  wc_ppn,
    input logic                                     wc_global,
    input logic  [  NUM_HARTS-1:0]                  wc_harts,      // harts of the entry hit
    input logic  [  NUM_HARTS-1:0]                  accept,
    input logic                                     fence_finish
);

  typedef enum logic [1:0] {
    WALKER_IDLE  = 2'd0,
    WALKER_WALK  = 2'd1,
    WALKER_TAIL  = 2'd2,  // leaf held until its shared-TLB write
    WALKER_STALE = 2'd3   // overtaken by a fence, read outstanding
  } walker_phase_e;

  bg_slot_if slot_bus[NUM_PORTS] ();
  bg_lookup_if lookup_bus ();
  bg_wc_probe_if probe_bus ();
  bg_walk_if walk_bus[NUM_WALKERS] ();
  bg_inval_if inval_bus ();

  logic                            accept_any;
  logic          [  NUM_PORTS-1:0] grant_q;
  logic          [  NUM_PORTS-1:0] unanswered_q;  // granted, no fill yet
  logic          [  NUM_PORTS-1:0] fill_valid;
  logic          [NUM_WALKERS-1:0] walker_start;
  walker_phase_e [NUM_WALKERS-1:0] phase_q;
  logic                            running_q;
  logic          [EPOCH_WIDTH-1:0] epoch_q;

  assign accept_any = |accept;

  // RESET IN THE FIRST CYCLE
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  always_comb begin
    if (!initialized_q) assume (!rst_n);
  end

  // PORTS
  // A port keeps its oldest pending entry from the grant until it is filled.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign slot_bus[port].pend_valid  = pend_valid[port];
    assign slot_bus[port].pend_vaddr  = pend_vaddr[port];
    assign slot_bus[port].pend_access = access_e'(pend_access[port]);
    assign slot_bus[port].pend_priv   = priv_e'(pend_priv[port]);
    assign slot_bus[port].pend_sum    = pend_sum[port];
    assign slot_bus[port].pend_mxr    = pend_mxr[port];
    assign slot_bus[port].pend_satp   = pend_satp[port];
    assign slot_bus[port].pend_satp_left = pend_satp_left[port];
    assign fill_valid[port]           = slot_bus[port].fill_valid;

    always_comb begin
      if (unanswered_q[port]) assume (pend_valid[port]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unanswered_q <= '0;
    end else begin
      unanswered_q <= (unanswered_q & ~fill_valid) | grant;
    end
  end

  // SHARED TLB
  // One grant per cycle to a requesting port, answered in the next cycle.
  always_comb begin
    assume ((grant & (grant - 1'b1)) == '0);
    assume ((grant & ~lookup_bus.req_valid) == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) grant_q <= '0;
    else grant_q <= grant;
  end

  always_comb begin
    lookup_bus.rsp_port = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant_q[port]) lookup_bus.rsp_port = PORT_INDEX_WIDTH'(port);
    end
  end

  assign lookup_bus.req_grant   = grant;
  assign lookup_bus.rsp_valid   = |grant_q;
  assign lookup_bus.rsp_hit     = lookup_hit;
  assign lookup_bus.rsp_leaf    = lookup_leaf;

  // WALK CACHE
  assign probe_bus.hit          = wc_hit;
  assign probe_bus.start_level  = wc_level;
  assign probe_bus.start_ppn    = wc_ppn;
  assign probe_bus.start_global = wc_global;
  assign probe_bus.start_harts  = wc_hit ? wc_harts : '1;

  // A hit is always an entry of the probing hart.
  always_comb begin
    if (wc_hit) assume (wc_harts[probe_bus.hart]);
  end

  // WALKERS
  // A walk delivers its leaf once unless a fence overtakes it. Afterwards the walker stays
  // busy for a free number of cycles, holding its leaf for the shared-TLB write or finishing
  // its stale read. A held leaf never carries a fault, as in the walker.
  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
    assign walker_start[walker] = walk_bus[walker].start;
    assign walk_bus[walker].busy = phase_q[walker] != WALKER_IDLE;
    assign walk_bus[walker].stale = phase_q[walker] == WALKER_STALE;
    assign walk_bus[walker].done = (phase_q[walker] == WALKER_WALK) && walk_end[walker] &&
        !accept_any;
    assign walk_bus[walker].held = phase_q[walker] == WALKER_TAIL;
    assign walk_bus[walker].fault = walk_bus[walker].held ? FAULT_NONE :
        fault_e'(walk_fault[walker]);
    assign walk_bus[walker].leaf = walk_leaf[walker];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase_q[walker] <= WALKER_IDLE;
      end else begin
        unique case (phase_q[walker])
          WALKER_IDLE: if (walker_start[walker]) phase_q[walker] <= WALKER_WALK;
          WALKER_WALK: begin
            if (accept_any) begin
              phase_q[walker] <= walk_release[walker] ? WALKER_IDLE : WALKER_STALE;
            end else if (walk_end[walker]) begin
              phase_q[walker] <= walk_release[walker] ? WALKER_IDLE : WALKER_TAIL;
            end
          end
          WALKER_TAIL: begin
            if (accept_any || walk_release[walker]) phase_q[walker] <= WALKER_IDLE;
          end
          // A stale read stays outstanding through a later acceptance.
          default: begin
            if (walk_release[walker]) phase_q[walker] <= WALKER_IDLE;
          end
        endcase
      end
    end
  end

  // FENCES
  // The engine runs from each acceptance until a free finish with no stale walk left.
  always_comb begin
    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      if (fence_finish) assume (phase_q[walker] != WALKER_STALE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      epoch_q   <= '0;
    end else begin
      running_q <= accept_any || (running_q && !fence_finish);
      if (accept_any) epoch_q <= epoch_q + 1'b1;
    end
  end

  assign inval_bus.accept    = accept;
  assign inval_bus.use_vaddr = '0;
  assign inval_bus.use_asid  = '0;
  assign inval_bus.vpn       = '0;
  assign inval_bus.asid      = '0;
  assign inval_bus.epoch     = epoch_q;
  assign inval_bus.running   = running_q;
  assign inval_bus.clear_all = 1'b0;
  assign inval_bus.stlb_done = '0;

  bg_miss_tracker #(
      .NUM_WALKERS    (NUM_WALKERS),
      .WALKER_PER_HART(WALKER_PER_HART)
  ) u_miss_tracker (
      .clk     (clk),
      .rst_n   (rst_n),
      .satp    (satp),
      .slot    (slot_bus),
      .lookup  (lookup_bus),
      .wc_probe(probe_bus),
      .walk    (walk_bus),
      .inval   (inval_bus)
  );

  // LOOKUP LEMMAS
  // Induction lemmas for any number of walkers, with no bound assumed of the neighbours. A slot
  // that retries holds a free walker for itself: fewer slots are queued ahead of it than walkers
  // are free, and no fence runs, so its second lookup starts, joins or takes a walk.
  if (LOOKUP_LEMMAS) begin : g_lookup_lemmas
    logic                                       accepted_q;
    logic        [NUM_PORTS-1:0]                queued;
    logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] order;
    logic        [NUM_PORTS-1:0][          1:0] lookups;
    logic        [NUM_PORTS-1:0][          1:0] state;
    int unsigned                                ahead      [NUM_PORTS];
    logic        [NUM_PORTS-1:0]                retrying;

    always_ff @(posedge clk) accepted_q <= rst_n && accept_any;

    always_comb begin
      order = u_miss_tracker.older_q;
      for (int port = 0; port < NUM_PORTS; port++) begin
        queued[port]  = u_miss_tracker.queued_q[port];
        lookups[port] = u_miss_tracker.u_miss_tracker_checker.lookups_q[port];
        state[port]   = u_miss_tracker.slot_state_q[port];
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        ahead[port] = 0;
        for (int other = 0; other < NUM_PORTS; other++) begin
          if ((other != port) && queued[other] && order[other][port]) ahead[port]++;
        end
        retrying[port] = ((lookups[port] == 2'd1) && (state[port] == 2'd0)) ||
            ((lookups[port] == 2'd2) && (state[port] == 2'd1));
      end
    end

    always_comb begin
      if (rst_n) begin
        for (int walker = 0; walker < NUM_WALKERS; walker++) begin
          assert (u_miss_tracker.walk_active_q[walker] == (phase_q[walker] == WALKER_WALK));
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          assert ((state[port] == 2'd1) == grant_q[port]);
          assert (lookups[port] <= 2'd2);
          if (state[port] == 2'd1) begin
            assert ((u_miss_tracker.slot_epoch_q[port] == epoch_q) || (lookups[port] == 2'd0));
            assert ((lookups[port] != 2'd0) || accepted_q);
          end
          if (state[port][1]) assert (u_miss_tracker.slot_epoch_q[port] == epoch_q);
          if (state[port] == 2'd2) assert (queued[port] && (lookups[port] == 2'd1));
          if (state[port] == 2'd3) begin
            assert (!queued[port]);
            assert (phase_q[u_miss_tracker.slot_walker_q[port]] == WALKER_WALK);
          end
          if (lookups[port] == 2'd2) assert (state[port][0]);
          if (queued[port] && (state[port] != 2'd2)) assert (retrying[port]);
          if (retrying[port]) begin
            assert (queued[port] && !running_q);
            assert (ahead[port] < int'(u_miss_tracker.free_count));
          end
          if (u_miss_tracker.u_miss_tracker_checker.answered_q[port]) begin
            assert ((state[port] == 2'd0) && !queued[port]);
          end
          if (queued[port] || (state[port] != 2'd0)) assert (unanswered_q[port]);
          for (int other = 0; other < NUM_PORTS; other++) begin
            if ((other != port) && queued[port] && queued[other]) begin
              assert (order[port][other] != order[other][port]);
              for (int third = 0; third < NUM_PORTS; third++) begin
                if ((third != port) && (third != other) && queued[third] &&
                    order[port][other] && order[other][third]) begin
                  assert (order[port][third]);
                end
              end
            end
          end
        end
      end
    end
  end

  // STAGE BOUNDS
  // Grants, walks, installs, stale reads and fences each end within their own bound, counted
  // from their start or from the last fence acceptance. The oldest pending entry of a port then
  // goes through three stages, each bounded here, and every count restarts at an acceptance:
  // - fresh: not yet queued for a walker nor attached, at most FRESH_BOUND + 1 cycles
  // - queued: at most QUEUE_STARTS walk starts, and at most FREE_TOTAL + 1 cycles with a walker
  //   free and no fence running
  // - attached: filled when the walk ends, at most WALK_BOUND + 1 cycles
  // With two walkers a slot that is not the oldest can retry, and a slot that is not queued can
  // start a walk while the oldest retries. The queued count then takes only the starts in cycles
  // where the slot is in SLOT_WAIT, and a retrying slot has fewer slots queued ahead of it than
  // free walkers. With the walkers tied to the harts, each hart's two slots see their own walker
  // as the one-walker job sees its walker, so only slots of the same hart count as ahead, and
  // only the own walker's free cycles and starts count. The remaining assertions are induction
  // lemmas.
  if (CHECK_BOUNDS) begin : g_bounds
    localparam int unsigned AGE_WIDTH = 8;
    localparam int unsigned ROUND_BOUND = GRANT_BOUND + 3;  // WAIT, IDLE and LOOKUP of one retry
    localparam bit ONE_WALKER = (NUM_WALKERS == 1) || WALKER_PER_HART;  // per slot
    localparam int unsigned SHARING = WALKER_PER_HART ? NUM_PORTS / NUM_HARTS : NUM_PORTS;

    typedef logic [AGE_WIDTH-1:0] age_t;

    logic [NUM_PORTS-1:0] queued;
    logic [NUM_PORTS-1:0] attached;
    logic [NUM_PORTS-1:0] fresh;
    logic [NUM_PORTS-1:0] oldest;
    logic [NUM_PORTS-1:0] requesting;
    logic [NUM_PORTS-1:0][1:0] lookups;
    logic walker_free;
    logic [NUM_PORTS-1:0] counted;  // a walker free for the slot and no fence running
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0] rival;  // slots that share the slot's walkers
    logic accept_q;
    age_t [NUM_PORTS-1:0] ahead;  // queued slots ahead of this one
    age_t [NUM_PORTS-1:0] grant_wait_q;
    age_t [NUM_WALKERS-1:0] walk_wait_q;
    age_t fence_wait_q;
    age_t [NUM_PORTS-1:0] fresh_wait_q;
    age_t [NUM_PORTS-1:0] attach_wait_q;
    age_t [NUM_PORTS-1:0] queue_starts_q;
    age_t [NUM_PORTS-1:0] free_total_q;
    age_t [NUM_PORTS-1:0] round_free_q;  // counted cycles of the oldest slot's retry

    logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order;  // order[a][b] when a queued ahead of b

    function automatic age_t older(age_t age);
      return (age == '1) ? age : age + 1'b1;
    endfunction

    always_comb begin
      walker_free = 1'b0;
      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        walker_free = walker_free || (phase_q[walker] == WALKER_IDLE);
      end
      order = u_miss_tracker.older_q;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (WALKER_PER_HART) counted[port] = (phase_q[port/2] == WALKER_IDLE) && !running_q;
        else counted[port] = walker_free && !running_q;
        for (int other = 0; other < NUM_PORTS; other++) begin
          rival[port][other] = !WALKER_PER_HART || ((other / 2) == (port / 2));
        end
        queued[port]     = u_miss_tracker.queued_q[port];
        attached[port]   = u_miss_tracker.slot_state_q[port] == 2'd3;
        fresh[port]      = pend_valid[port] && !queued[port] && !attached[port];
        requesting[port] = lookup_bus.req_valid[port];
        lookups[port]    = u_miss_tracker.u_miss_tracker_checker.lookups_q[port];
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        ahead[port] = '0;
        for (int other = 0; other < NUM_PORTS; other++) begin
          if ((other != port) && rival[port][other] && queued[other] && order[other][port]) begin
            ahead[port] = ahead[port] + 1'b1;
          end
        end
        oldest[port] = queued[port] && (ahead[port] == '0);
      end
    end

    // NEIGHBOURS
    always_ff @(posedge clk) begin
      accept_q <= rst_n && accept_any;

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!rst_n || !requesting[port] || grant[port] || accept_any) begin
          grant_wait_q[port] <= '0;
        end else begin
          grant_wait_q[port] <= older(grant_wait_q[port]);
        end
      end

      // Restarts at every phase change, so the count covers the current phase only
      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        if (!rst_n || (phase_q[walker] == WALKER_IDLE) || accept_any ||
            (walk_end[walker] && (phase_q[walker] == WALKER_WALK))) begin
          walk_wait_q[walker] <= '0;
        end else begin
          walk_wait_q[walker] <= older(walk_wait_q[walker]);
        end
      end

      if (!rst_n || !running_q || accept_any) fence_wait_q <= '0;
      else fence_wait_q <= older(fence_wait_q);
    end

    always_comb begin
      if (rst_n) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (requesting[port] && (int'(grant_wait_q[port]) >= GRANT_BOUND)) begin
            assume (grant[port] || accept_any);
          end
        end
        for (int walker = 0; walker < NUM_WALKERS; walker++) begin
          if ((phase_q[walker] == WALKER_WALK) && (int'(walk_wait_q[walker]) >= WALK_BOUND)) begin
            assume (walk_end[walker] || accept_any);
          end
          if (((phase_q[walker] == WALKER_TAIL) || (phase_q[walker] == WALKER_STALE)) &&
              (int'(walk_wait_q[walker]) >= RELEASE_BOUND)) begin
            assume (walk_release[walker] || accept_any);
          end
        end
        if (running_q && (int'(fence_wait_q) >= FENCE_BOUND)) assume (fence_finish || accept_any);
      end
    end

    // STAGE COUNTS
    always_ff @(posedge clk) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!rst_n || !fresh[port] || fill_valid[port] || accept_any) begin
          fresh_wait_q[port] <= '0;
        end else begin
          fresh_wait_q[port] <= older(fresh_wait_q[port]);
        end

        if (!rst_n || !attached[port] || accept_any) attach_wait_q[port] <= '0;
        else attach_wait_q[port] <= older(attach_wait_q[port]);

        if (!rst_n || !queued[port] || accept_any) begin
          queue_starts_q[port] <= '0;
        end else if (WALKER_PER_HART ? walker_start[port/2] :
                     ((|walker_start) && ((NUM_WALKERS == 1) ||
                                          (u_miss_tracker.slot_state_q[port] == 2'd2)))) begin
          queue_starts_q[port] <= older(queue_starts_q[port]);
        end

        if (!rst_n || !queued[port] || accept_any) free_total_q[port] <= '0;
        else if (counted[port]) free_total_q[port] <= older(free_total_q[port]);

        // Only the oldest slot retries while a walker is free, so only its cycles count.
        if (!rst_n || !oldest[port] || accept_any) begin
          round_free_q[port] <= '0;
        end else if (u_miss_tracker.slot_state_q[port] == 2'd2) begin
          round_free_q[port] <= age_t'(counted[port]);
        end else if (counted[port]) begin
          round_free_q[port] <= older(round_free_q[port]);
        end
      end
    end

    // STAGE BOUNDS AND LEMMAS
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_stage
      logic [1:0] state;

      assign state = u_miss_tracker.slot_state_q[port];

      always_comb begin
        if (rst_n) begin
          if (fresh[port]) begin
            bound_fresh : assert (int'(fresh_wait_q[port]) <= FRESH_BOUND);
          end
          if (attached[port]) begin
            bound_attached : assert (int'(attach_wait_q[port]) <= WALK_BOUND);
          end
          if (queued[port]) begin
            bound_queue_starts : assert (int'(queue_starts_q[port]) <= QUEUE_STARTS);
          end
          if (queued[port] && counted[port]) begin
            bound_free_total : assert (int'(free_total_q[port]) <= FREE_TOTAL);
          end

          // Lemmas
          if (requesting[port]) assert (int'(grant_wait_q[port]) <= GRANT_BOUND);
          if (state == 2'd1) begin
            assert ((u_miss_tracker.slot_epoch_q[port] == epoch_q) || accept_q);
            assert (!accept_q || (fresh_wait_q[port] == '0));
          end
          if (state == 2'd2) assert (queued[port]);
          if (u_miss_tracker.u_miss_tracker_checker.answered_q[port]) begin
            assert ((state == 2'd0) && !queued[port]);
          end
          if (state[1]) assert (u_miss_tracker.slot_epoch_q[port] == epoch_q);
          assert (!(queued[port] && attached[port]));
          if (queued[port] || (state != 2'd0)) assert (unanswered_q[port]);
          if (fresh[port] && (state == 2'd0)) begin
            assert (int'(fresh_wait_q[port]) <= int'(grant_wait_q[port]) + 1);
          end
          if (fresh[port] && (state == 2'd1)) begin
            assert (int'(fresh_wait_q[port]) <= GRANT_BOUND + 2);
          end
          if (NUM_WALKERS == 1) begin
            assert (u_miss_tracker.slot_walker_q[port] == '0);
            if (attached[port]) begin
              assert (phase_q[0] == WALKER_WALK);
              assert (attach_wait_q[port] <= walk_wait_q[0]);
            end
            if (queued[port]) begin
              assert (int'(queue_starts_q[port]) + int'(ahead[port]) <= NUM_PORTS - 1);
            end
          end else if (WALKER_PER_HART) begin
            if (attached[port]) begin
              assert (phase_q[u_miss_tracker.slot_walker_q[port]] == WALKER_WALK);
              assert (attach_wait_q[port] <= walk_wait_q[u_miss_tracker.slot_walker_q[port]]);
            end
            if (queued[port]) begin
              assert (int'(queue_starts_q[port]) + int'(ahead[port]) <= SHARING - 1);
            end
          end else begin
            if (attached[port]) begin
              assert (phase_q[u_miss_tracker.slot_walker_q[port]] == WALKER_WALK);
              assert (attach_wait_q[port] <= walk_wait_q[u_miss_tracker.slot_walker_q[port]]);
            end
            if (queued[port]) begin
              assert (int'(queue_starts_q[port]) + int'(ahead[port]) <= NUM_PORTS);
            end
            if (state == 2'd2) begin
              assert (int'(queue_starts_q[port]) + int'(ahead[port]) <= NUM_PORTS - 1);
            end
          end
          if (queued[port] && !oldest[port]) assert (round_free_q[port] == '0);

          // A retry keeps the walker free for the second lookup, which never waits.
          assert (lookups[port] <= 2'd2);
          if (state == 2'd2) assert (lookups[port] == 2'd1);
          if (lookups[port] == 2'd2) assert ((state == 2'd1) || (state == 2'd3));
          if (((lookups[port] == 2'd1) && (state == 2'd0)) ||
              ((lookups[port] == 2'd2) && (state == 2'd1))) begin
            if (ONE_WALKER) begin
              assert (oldest[port] && counted[port]);
            end else begin
              assert (queued[port] && !running_q);
              assert (int'(ahead[port]) < int'(u_miss_tracker.free_count));
            end
          end
          if ((lookups[port] == 2'd0) && (state != 2'd0)) begin
            assert ((state == 2'd1) && accept_q);
          end
          if (oldest[port]) begin
            if (state == 2'd2) assert (round_free_q[port] == '0);
            if (state == 2'd0) begin
              assert (int'(round_free_q[port]) <= int'(grant_wait_q[port]) + 1);
            end
            if (state == 2'd1) assert (int'(round_free_q[port]) <= GRANT_BOUND + 2);
            if (round_free_q[port] != '0) assert (counted[port]);
          end
          if (queued[port]) begin
            for (int other = 0; other < NUM_PORTS; other++) begin
              if (oldest[other] && rival[port][other]) begin
                assert (int'(free_total_q[port]) <=
                        ROUND_BOUND * (SHARING - 1 - int'(ahead[port])) +
                        int'(round_free_q[other]));
              end
            end
          end
          for (int other = 0; other < NUM_PORTS; other++) begin
            if ((other != port) && queued[port] && queued[other]) begin
              assert (order[port][other] != order[other][port]);
              for (int third = 0; third < NUM_PORTS; third++) begin
                if ((third != port) && (third != other) && queued[third] &&
                    order[port][other] && order[other][third]) begin
                  assert (order[port][third]);
                end
              end
            end
          end
        end
      end
    end

    // Reachability of long waits
    always_comb begin
      if (rst_n) begin
        cover (queued[0] && (queue_starts_q[0] == age_t'(NUM_PORTS - 1)));
        cover (queued[3] && (int'(free_total_q[3]) >= 2 * ROUND_BOUND));
        cover (fresh[2] && (int'(fresh_wait_q[2]) == GRANT_BOUND + 2));
      end
    end

    always_comb begin
      if (rst_n) begin
        for (int walker = 0; walker < NUM_WALKERS; walker++) begin
          if (phase_q[walker] == WALKER_WALK) begin
            assert (int'(walk_wait_q[walker]) <= WALK_BOUND);
          end
          assert (u_miss_tracker.walk_active_q[walker] == (phase_q[walker] == WALKER_WALK));
        end
        if (queued != '0) assert (oldest != '0);
      end
    end
  end

endmodule
