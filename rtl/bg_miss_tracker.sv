// Tracks each port's oldest pending miss through the shared TLB and the walkers.
module bg_miss_tracker
  import bg_pkg::*;
#(
    parameter int unsigned NUM_WALKERS = 2,
    parameter bit WALKER_PER_HART = 1'b0  // walker d serves only the ports of hart d
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input satp_t                 [NUM_HARTS-1:0] satp,
          bg_slot_if.tracker                     slot    [  NUM_PORTS],
          bg_lookup_if.tracker                   lookup,
          bg_wc_probe_if.tracker                 wc_probe,
          bg_walk_if.tracker                     walk    [NUM_WALKERS],
          bg_inval_if.member                     inval
);

  localparam int unsigned WALKER_INDEX_WIDTH = (NUM_WALKERS > 1) ? $clog2(NUM_WALKERS) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(NUM_PORTS + 1);
  localparam logic [LEVEL_WIDTH-1:0] ROOT_LEVEL = LEVEL_WIDTH'(2);

  typedef logic [WALKER_INDEX_WIDTH-1:0] walker_index_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  if (WALKER_PER_HART && (NUM_WALKERS != NUM_HARTS)) begin : g_bad_walkers
    $error("bg_miss_tracker: WALKER_PER_HART needs one walker per hart");
  end

  typedef enum logic [1:0] {
    SLOT_IDLE   = 2'd0,  // asks for a lookup while the port has a pending entry
    SLOT_LOOKUP = 2'd1,  // granted last cycle, shared-TLB answer in this cycle
    SLOT_WAIT   = 2'd2,  // missed, no walk to join and no walker it may take
    SLOT_WALK   = 2'd3   // attached to a walk
  } slot_state_e;

  // PORT SIDE, FLATTENED
  logic          [       NUM_PORTS-1:0]                  pend_valid;
  logic          [       NUM_PORTS-1:0][VADDR_WIDTH-1:0] pend_vaddr;
  access_e                                               pend_access    [  NUM_PORTS];
  priv_e                                                 pend_priv      [  NUM_PORTS];
  logic          [       NUM_PORTS-1:0]                  pend_sum;
  logic          [       NUM_PORTS-1:0]                  pend_mxr;
  satp_t                                                 pend_satp      [  NUM_PORTS];
  logic          [       NUM_PORTS-1:0]                  pend_satp_left;

  logic          [       NUM_PORTS-1:0]                  fill_valid;
  logic          [       NUM_PORTS-1:0][PADDR_WIDTH-1:0] fill_paddr;
  fault_e                                                fill_fault     [  NUM_PORTS];
  logic          [       NUM_PORTS-1:0]                  refill_valid;
  leaf_t                                                 refill_leaf    [  NUM_PORTS];

  // WALKER SIDE, FLATTENED
  logic          [     NUM_WALKERS-1:0]                  walk_start;
  logic          [     NUM_WALKERS-1:0]                  walk_busy;
  logic          [     NUM_WALKERS-1:0]                  walk_done;
  logic          [     NUM_WALKERS-1:0]                  walk_held;
  fault_e                                                walk_fault     [NUM_WALKERS];
  leaf_t                                                 walk_leaf      [NUM_WALKERS];
  logic          [     NUM_WALKERS-1:0][  NUM_HARTS-1:0] install_harts;

  // LOOKUP AND FENCE
  logic          [       NUM_PORTS-1:0]                  lookup_request;
  logic          [       NUM_PORTS-1:0]                  lookup_grant;
  logic                                                  rsp_valid;
  logic          [PORT_INDEX_WIDTH-1:0]                  rsp_port;
  logic                                                  rsp_hit;
  logic          [       NUM_HARTS-1:0]                  fence_accept;
  logic                                                  accept_any;
  logic                                                  fence_running;
  logic          [     EPOCH_WIDTH-1:0]                  current_epoch;

  // SLOT REGISTERS
  slot_state_e                                           slot_state_q   [  NUM_PORTS];
  walker_index_t [       NUM_PORTS-1:0]                  slot_walker_q;
  logic          [       NUM_PORTS-1:0][EPOCH_WIDTH-1:0] slot_epoch_q;
  logic          [       NUM_PORTS-1:0][VADDR_WIDTH-1:0] slot_vaddr_q;
  access_e                                               slot_access_q  [  NUM_PORTS];
  priv_e                                                 slot_priv_q    [  NUM_PORTS];
  logic          [       NUM_PORTS-1:0]                  slot_sum_q;
  logic          [       NUM_PORTS-1:0]                  slot_mxr_q;
  satp_t                                                 slot_satp_q    [  NUM_PORTS];

  // Waiting order for walkers. older_q[a][b] is set when slot a queued ahead of slot b.
  logic          [       NUM_PORTS-1:0]                  queued_q;
  logic          [       NUM_PORTS-1:0][  NUM_PORTS-1:0] older_q;

  // WALKS IN FLIGHT
  logic          [     NUM_WALKERS-1:0]                  walk_active_q;
  logic          [     NUM_WALKERS-1:0][  VPN_WIDTH-1:0] walk_vpn_q;
  satp_t                                                 walk_satp_q    [NUM_WALKERS];
  logic          [     NUM_WALKERS-1:0]                  walk_root_q;  // no walk-cache start
  logic          [     NUM_WALKERS-1:0][  NUM_HARTS-1:0] walk_harts_q;  // harts of the start point

  // SLOT DECISIONS
  logic          [       NUM_PORTS-1:0]                  slot_lookup;
  logic          [       NUM_PORTS-1:0]                  slot_waiting;
  logic          [       NUM_PORTS-1:0]                  slot_attached;
  logic          [       NUM_PORTS-1:0]                  epoch_current;
  logic          [       NUM_PORTS-1:0]                  lookup_answer;
  logic          [       NUM_PORTS-1:0]                  lookup_hit;
  logic          [       NUM_PORTS-1:0]                  lookup_miss;
  logic          [       NUM_PORTS-1:0]                  satp_live;
  logic          [       NUM_PORTS-1:0][NUM_WALKERS-1:0] key_equal;
  logic          [       NUM_PORTS-1:0][NUM_WALKERS-1:0] key_match;
  logic          [       NUM_PORTS-1:0][NUM_WALKERS-1:0] key_result;
  logic          [       NUM_PORTS-1:0]                  match_any;
  logic          [       NUM_PORTS-1:0]                  match_live;
  logic          [       NUM_PORTS-1:0]                  match_result;
  walker_index_t [       NUM_PORTS-1:0]                  match_walker;
  walker_index_t [       NUM_PORTS-1:0]                  result_walker;
  count_t                                                older_count    [  NUM_PORTS];
  logic          [       NUM_PORTS-1:0]                  start_allowed;
  logic          [       NUM_PORTS-1:0]                  join_now;
  logic          [       NUM_PORTS-1:0]                  take_ready;
  logic          [       NUM_PORTS-1:0]                  take_now;
  logic          [       NUM_PORTS-1:0]                  start_now;
  logic          [       NUM_PORTS-1:0]                  retry_now;
  logic          [       NUM_PORTS-1:0]                  wait_now;
  logic          [       NUM_PORTS-1:0]                  walk_finished;
  logic          [HART_INDEX_WIDTH-1:0]                  slot_hart      [  NUM_PORTS];

  // WALKER ALLOCATION
  logic          [     NUM_WALKERS-1:0]                  walker_free;
  logic          [     NUM_WALKERS-1:0]                  result_ready;
  count_t                                                free_count;
  count_t                                                own_free_count [  NUM_PORTS];
  walker_index_t                                         first_free;
  walker_index_t [       NUM_PORTS-1:0]                  own_walker;
  walker_index_t                                         start_walker;

  // PROBE SLOT
  logic                                                  probe_allowed;
  logic                                                  start_request;
  logic          [       VPN_WIDTH-1:0]                  probe_vpn;
  satp_t                                                 probe_satp;
  logic          [HART_INDEX_WIDTH-1:0]                  probe_hart;

  // INTERFACE WIRING
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot_wiring
    assign pend_valid[port]        = slot[port].pend_valid;
    assign pend_vaddr[port]        = slot[port].pend_vaddr;
    assign pend_access[port]       = slot[port].pend_access;
    assign pend_priv[port]         = slot[port].pend_priv;
    assign pend_sum[port]          = slot[port].pend_sum;
    assign pend_mxr[port]          = slot[port].pend_mxr;
    assign pend_satp[port]         = slot[port].pend_satp;
    assign pend_satp_left[port]    = slot[port].pend_satp_left;

    assign slot[port].fill_valid   = fill_valid[port];
    assign slot[port].fill_paddr   = fill_paddr[port];
    assign slot[port].fill_fault   = fill_fault[port];
    assign slot[port].refill_valid = refill_valid[port];
    assign slot[port].refill_leaf  = refill_leaf[port];

    assign lookup.req_vpn[port]    = pend_vaddr[port][VADDR_WIDTH-1:PAGE_OFFSET_WIDTH];
    assign lookup.req_asid[port]   = pend_satp[port].asid;
  end

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walk_wiring
    assign walk_busy[walker]          = walk[walker].busy;
    assign walk_done[walker]          = walk[walker].done;
    assign walk_held[walker]          = walk[walker].held;
    assign walk_fault[walker]         = walk[walker].fault;
    assign walk_leaf[walker]          = walk[walker].leaf;

    assign walk[walker].start         = walk_start[walker];
    assign walk[walker].vpn           = probe_vpn;
    assign walk[walker].asid          = probe_satp.asid;
    assign walk[walker].level         = wc_probe.hit ? wc_probe.start_level : ROOT_LEVEL;
    assign walk[walker].ppn           = wc_probe.hit ? wc_probe.start_ppn : probe_satp.ppn;
    assign walk[walker].is_global     = wc_probe.hit && wc_probe.start_global;
    assign walk[walker].install_harts = install_harts[walker];
  end

  assign lookup.req_valid = lookup_request;
  assign lookup_grant     = lookup.req_grant;
  assign rsp_valid        = lookup.rsp_valid;
  assign rsp_port         = lookup.rsp_port;
  assign rsp_hit          = lookup.rsp_hit;

  assign fence_accept     = inval.accept;
  assign accept_any       = |fence_accept;
  assign fence_running    = inval.running;
  assign current_epoch    = inval.epoch;

  assign wc_probe.valid   = probe_allowed;
  assign wc_probe.vpn     = probe_vpn;
  assign wc_probe.asid    = probe_satp.asid;
  assign wc_probe.hart    = probe_hart;

  // WALK RESULTS
  // A walk's result stays on offer from its last R beat until its leaf is written into the
  // shared TLB. The walker holds the leaf and stays busy until then, so its record is intact.
  assign result_ready = (walk_active_q & walk_done) | walk_held;

  // WALKER ALLOCATION
  // The walk record also marks its walker taken, so allocation does not depend on the cycle
  // in which the walker raises busy.
  always_comb begin
    walker_free = ~walk_busy & ~walk_active_q;
    free_count  = '0;
    first_free  = '0;
    for (int walker = NUM_WALKERS - 1; walker >= 0; walker--) begin
      if (walker_free[walker]) begin
        free_count = free_count + 1'b1;
        first_free = walker_index_t'(walker);
      end
    end
  end

  // PER-SLOT STATUS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot_status
    localparam int unsigned HART = port / 2;

    assign slot_hart[port] = HART_INDEX_WIDTH'(HART);
    assign slot_lookup[port] = slot_state_q[port] == SLOT_LOOKUP;
    assign slot_waiting[port] = slot_state_q[port] == SLOT_WAIT;
    assign slot_attached[port] = slot_state_q[port] == SLOT_WALK;
    assign epoch_current[port] = slot_epoch_q[port] == current_epoch;

    // Shared entries only describe the live satp of a hart. A request whose hart has run another
    // satp since the transfer may meet entries of another table under the same ASID, even once
    // the hart is back, so it ignores the hit and shares only walks from the root.
    assign satp_live[port] = !pend_satp_left[port] && (satp[HART] == slot_satp_q[port]);

    assign lookup_answer[port] = slot_lookup[port] && rsp_valid &&
        (rsp_port == PORT_INDEX_WIDTH'(port)) && epoch_current[port];
    assign lookup_hit[port] = lookup_answer[port] && rsp_hit && satp_live[port];
    assign lookup_miss[port] = lookup_answer[port] && !(rsp_hit && satp_live[port]);

    // Walks with an equal key. A walk from a walk-cache entry serves only the harts of that entry.
    for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_key
      assign key_equal[port][walker] =
          (walk_vpn_q[walker] == slot_vaddr_q[port][VADDR_WIDTH-1:PAGE_OFFSET_WIDTH]) &&
          (walk_satp_q[walker] == slot_satp_q[port]) && walk_harts_q[walker][HART] &&
          (walk_root_q[walker] || satp_live[port]);
      assign key_match[port][walker] = key_equal[port][walker] && walk_active_q[walker];
      assign key_result[port][walker] = key_equal[port][walker] && result_ready[walker];
    end

    // A walk that ends in this cycle fans out at this edge, so it is not joined. Its result is
    // taken directly instead.
    always_comb begin
      match_walker[port]  = '0;
      result_walker[port] = '0;
      for (int walker = NUM_WALKERS - 1; walker >= 0; walker--) begin
        if (key_match[port][walker] && !walk_done[walker]) begin
          match_walker[port] = walker_index_t'(walker);
        end
        if (key_result[port][walker]) begin
          result_walker[port] = walker_index_t'(walker);
        end
      end
    end

    assign match_live[port]   = |(key_match[port] & ~walk_done);
    assign match_result[port] = |key_result[port];
    assign match_any[port]    = match_live[port] || match_result[port];

    // Slots queued ahead of this one, all of them for a slot not yet queued
    always_comb begin
      older_count[port] = '0;
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (other != port && queued_q[other] && (!queued_q[port] || older_q[other][port]) &&
            (!WALKER_PER_HART || (slot_hart[other] == slot_hart[port]))) begin
          older_count[port] = older_count[port] + 1'b1;
        end
      end
    end

    // Walker a start of this slot takes
    if (WALKER_PER_HART) begin : g_own_walker
      assign own_walker[port] = walker_index_t'(HART);
      assign own_free_count[port] = count_t'(walker_free[HART]);
    end else begin : g_any_walker
      assign own_walker[port] = first_free;
      assign own_free_count[port] = free_count;
    end

    // Each slot queued ahead keeps one free walker for itself.
    assign start_allowed[port] = !fence_running && !match_any[port] &&
        (older_count[port] < own_free_count[port]);

    // A result with the slot's key is taken even on a hit, which keeps the shared-TLB compare
    // out of the fill select.
    assign take_ready[port] = match_result[port] && (lookup_answer[port] || slot_waiting[port]);
    assign take_now[port] = !accept_any && take_ready[port];
    assign join_now[port] = !accept_any && !match_result[port] && match_live[port] &&
        (lookup_miss[port] || slot_waiting[port]);
    assign start_now[port] = !accept_any && lookup_miss[port] && start_allowed[port];
    // Read only in SLOT_WAIT, where the fence acceptance and a result are tested first. A
    // retry only follows a free walker kept for this slot, so the next lookup never waits.
    assign retry_now[port] = !match_any[port] && start_allowed[port];
    assign wait_now[port] = !accept_any && lookup_miss[port] && !match_any[port] &&
        !start_allowed[port];

    assign walk_finished[port] = slot_attached[port] && walk_done[slot_walker_q[port]];

    assign lookup_request[port] = pend_valid[port] && (slot_state_q[port] == SLOT_IDLE);
  end

  // SLOT STATE
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot_state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_state_q[port]  <= SLOT_IDLE;
        slot_walker_q[port] <= '0;
        slot_epoch_q[port]  <= '0;
      end else begin
        unique case (slot_state_q[port])
          SLOT_IDLE: begin
            // A grant in a fence acceptance cycle still moves on, and the old epoch it
            // captures makes the answer be dropped in the next cycle.
            if (lookup_grant[port]) begin
              slot_state_q[port] <= SLOT_LOOKUP;
              slot_epoch_q[port] <= current_epoch;
            end
          end

          SLOT_LOOKUP: begin
            if (join_now[port]) begin
              slot_state_q[port]  <= SLOT_WALK;
              slot_walker_q[port] <= match_walker[port];
            end else if (start_now[port]) begin
              slot_state_q[port]  <= SLOT_WALK;
              slot_walker_q[port] <= own_walker[port];
            end else if (wait_now[port]) begin
              slot_state_q[port] <= SLOT_WAIT;
            end else begin
              slot_state_q[port] <= SLOT_IDLE;
            end
          end

          SLOT_WAIT: begin
            if (accept_any || take_now[port] || retry_now[port]) begin
              slot_state_q[port] <= SLOT_IDLE;
            end else if (join_now[port]) begin
              slot_state_q[port]  <= SLOT_WALK;
              slot_walker_q[port] <= match_walker[port];
            end
          end

          SLOT_WALK: begin
            if (accept_any || walk_finished[port]) begin
              slot_state_q[port] <= SLOT_IDLE;
            end
          end
        endcase
      end
    end

    // Request fields, loaded at the grant
    always_ff @(posedge clk) begin
      if (lookup_grant[port]) begin
        slot_vaddr_q[port]  <= pend_vaddr[port];
        slot_access_q[port] <= pend_access[port];
        slot_priv_q[port]   <= pend_priv[port];
        slot_sum_q[port]    <= pend_sum[port];
        slot_mxr_q[port]    <= pend_mxr[port];
        slot_satp_q[port]   <= pend_satp[port];
      end
    end
  end

  // WAITING ORDER
  // Only the slot in stage 1 can join the queue, so at most one slot enters per cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      older_q  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (accept_any || fill_valid[port] || join_now[port] || start_now[port]) begin
          queued_q[port] <= 1'b0;
        end else if (wait_now[port] && !queued_q[port]) begin
          queued_q[port] <= 1'b1;
          for (int other = 0; other < NUM_PORTS; other++) begin
            if (other != port) begin
              older_q[other][port] <= 1'b1;
              older_q[port][other] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // PROBE AND WALK START
  // At most one slot is in stage 1, so the fields are an AND-OR of the slot registers.
  always_comb begin
    probe_allowed = 1'b0;
    start_request = 1'b0;
    probe_vpn     = '0;
    probe_satp    = '0;
    probe_hart    = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      probe_allowed = probe_allowed ||
          (lookup_miss[port] && start_allowed[port] && satp_live[port]);
      start_request = start_request || start_now[port];
      probe_vpn     = probe_vpn |
          ({VPN_WIDTH{slot_lookup[port]}} & slot_vaddr_q[port][VADDR_WIDTH-1:PAGE_OFFSET_WIDTH]);
      probe_satp = probe_satp | ({SATP_WIDTH{slot_lookup[port]}} & slot_satp_q[port]);
      probe_hart = probe_hart | ({HART_INDEX_WIDTH{slot_lookup[port]}} & slot_hart[port]);
    end
  end

  if (WALKER_PER_HART) begin : g_start_own_walker
    assign start_walker = walker_index_t'(probe_hart);
  end else begin : g_start_first_free
    assign start_walker = first_free;
  end

  always_comb begin
    walk_start = '0;
    walk_start[start_walker] = start_request;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_q <= '0;
    end else begin
      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        if (accept_any || walk_done[walker]) begin
          walk_active_q[walker] <= 1'b0;
        end else if (walk_start[walker]) begin
          walk_active_q[walker] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      if (walk_start[walker]) begin
        walk_vpn_q[walker]  <= probe_vpn;
        walk_satp_q[walker] <= probe_satp;
        walk_root_q[walker] <= !wc_probe.hit;
        walk_harts_q[walker] <= wc_probe.start_harts;
      end
    end
  end

  // INSTALL GATING
  // A walk caches for every hart of its start point that runs under its satp when the leaf
  // arrives, whether or not that hart has a request attached.
  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_install_harts
    for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_hart
      assign install_harts[walker][hart] = walk_harts_q[walker][hart] &&
          (satp[hart] == walk_satp_q[walker]);
    end
  end

  // RESULTS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_result
    leaf_t         leaf;
    fault_e        walk_result;
    logic          from_walk;
    walker_index_t source_walker;

    assign from_walk = slot_attached[port] || take_ready[port];
    assign source_walker = slot_attached[port] ? slot_walker_q[port] : result_walker[port];
    assign leaf = from_walk ? walk_leaf[source_walker] : lookup.rsp_leaf;
    assign walk_result = walk_fault[source_walker];

    assign fill_valid[port] = !accept_any && epoch_current[port] &&
        (lookup_hit[port] || walk_finished[port] || take_now[port]);
    assign fill_paddr[port] = leaf_paddr(leaf, slot_vaddr_q[port]);
    assign fill_fault[port] = (from_walk && (walk_result != FAULT_NONE)) ? walk_result : perm_check(
        leaf.perm, slot_access_q[port], slot_priv_q[port], slot_sum_q[port], slot_mxr_q[port]
    );

    // A permission fault still refills, because the leaf itself is valid.
    assign refill_valid[port] = fill_valid[port] && (!from_walk || (walk_result == FAULT_NONE));
    assign refill_leaf[port] = leaf;
  end

endmodule
