// Formal harness for the shared TLB with free lookups, installs and fences.
module bg_stlb_formal
  import bg_pkg::*;
#(
    parameter int unsigned SETS          = 2,
    parameter int unsigned WAYS          = 2,
    parameter int unsigned NUM_WALKERS   = 1,
    parameter bit          CHECK_BOUNDS  = 1'b0,
    parameter int unsigned STALE_BOUND   = 4,
    parameter int unsigned GRANT_BOUND   = 16,
    parameter int unsigned INSTALL_BOUND = 16,
    parameter int unsigned FENCE_BOUND   = 16
) (
    input logic clk,
    input logic rst_n,

    // MISS TRACKER
    input logic [NUM_PORTS-1:0]                 lookup_valid,
    input logic [NUM_PORTS-1:0][ VPN_WIDTH-1:0] lookup_vpn,
    input logic [NUM_PORTS-1:0][ASID_WIDTH-1:0] lookup_asid,

    // WALKERS
    input logic  [NUM_WALKERS-1:0]                install_valid,
    input leaf_t [NUM_WALKERS-1:0]                install_leaf,
    input logic  [NUM_WALKERS-1:0][NUM_HARTS-1:0] install_harts,

    // ORDERING ENGINE
    input logic [  NUM_HARTS-1:0]                 fence_accept,
    input logic [  NUM_HARTS-1:0]                 fence_use_vaddr,
    input logic [  NUM_HARTS-1:0]                 fence_use_asid,
    input logic [  NUM_HARTS-1:0][ VPN_WIDTH-1:0] fence_vpn,
    input logic [  NUM_HARTS-1:0][ASID_WIDTH-1:0] fence_asid,
    input logic [EPOCH_WIDTH-1:0]                 epoch,
    input logic                                   stale_walk,
    input logic                                   clear_all
);

  localparam int unsigned INDEX_WIDTH = $clog2(SETS);
  localparam int unsigned WALKER_INDEX_WIDTH = (NUM_WALKERS > 1) ? $clog2(NUM_WALKERS) : 1;
  localparam int unsigned INSTALL_AGE_LIMIT = 8;  // as in the shared TLB

  // SRAM WORD LAYOUT, as in the shared TLB
  typedef struct packed {
    logic [VPN_WIDTH-INDEX_WIDTH-1:0] tag;
    logic [ASID_WIDTH-1:0]            asid;
    logic                             is_global;
    page_size_e                       size;
    logic [PPN_WIDTH-1:0]             ppn;
    perm_t                            perm;
    logic [NUM_HARTS-1:0]             harts;
  } way_t;

  localparam int unsigned WAY_WIDTH = $bits(way_t);

  function automatic leaf_t way_leaf(way_t way, logic [INDEX_WIDTH-1:0] set);
    leaf_t leaf;
    leaf.vpn       = {way.tag, set};
    leaf.asid      = way.asid;
    leaf.is_global = way.is_global;
    leaf.size      = way.size;
    leaf.ppn       = way.ppn;
    leaf.perm      = way.perm;
    return leaf;
  endfunction

  bg_lookup_if lookup ();
  bg_install_if install[NUM_WALKERS] ();
  bg_inval_if inval ();

  logic                   busy;
  logic [NUM_WALKERS-1:0] install_ready;

  assign lookup.req_valid = lookup_valid;
  assign lookup.req_vpn   = lookup_vpn;
  assign lookup.req_asid  = lookup_asid;

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
    assign install[walker].stlb_valid = install_valid[walker];
    assign install[walker].stlb_leaf  = install_leaf[walker];
    assign install[walker].stlb_harts = install_harts[walker];
    assign install[walker].wc_valid   = 1'b0;
    assign install[walker].wc_entry   = '0;
    assign install[walker].wc_harts   = '0;
    assign install_ready[walker]      = install[walker].stlb_ready;
  end

  bg_stlb #(
      .SETS       (SETS),
      .WAYS       (WAYS),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_stlb (
      .clk    (clk),
      .rst_n  (rst_n),
      .lookup (lookup),
      .install(install),
      .inval  (inval),
      .busy   (busy)
  );

  // FENCE ENGINE MODEL
  // A hart's fence runs from acceptance until the shared TLB has reported it and no stale walk
  // is left, as in the ordering engine.
  logic [NUM_HARTS-1:0] running_q;
  logic [NUM_HARTS-1:0] seen_q;
  logic [NUM_HARTS-1:0] complete;
  logic                 previous_accept_q;

  assign complete = running_q & (seen_q | inval.stlb_done) & {NUM_HARTS{!stale_walk}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q         <= '0;
      seen_q            <= '0;
      previous_accept_q <= 1'b0;
    end else begin
      running_q         <= (running_q & ~complete) | fence_accept;
      seen_q            <= (seen_q | (inval.stlb_done & running_q)) & ~complete;
      previous_accept_q <= |fence_accept;
    end
  end

  assign inval.accept    = fence_accept;
  assign inval.use_vaddr = fence_use_vaddr;
  assign inval.use_asid  = fence_use_asid;
  assign inval.vpn       = fence_vpn;
  assign inval.asid      = fence_asid;
  assign inval.epoch     = epoch;
  assign inval.running   = |running_q;
  assign inval.clear_all = clear_all;

  // WALKER RULES
  // A walker raises an install only with a hart in its mask, and holds valid, leaf and mask
  // until the write or a fence acceptance.
  logic  [NUM_WALKERS-1:0]                offer_held_q;
  leaf_t [NUM_WALKERS-1:0]                offer_leaf_q;
  logic  [NUM_WALKERS-1:0][NUM_HARTS-1:0] offer_harts_q;

  always_ff @(posedge clk) begin
    for (int unsigned walker = 0; walker < NUM_WALKERS; walker++) begin
      if (!rst_n || (|fence_accept)) begin
        offer_held_q[walker] <= 1'b0;
      end else begin
        offer_held_q[walker] <= install_valid[walker] && !install_ready[walker];
      end
      offer_leaf_q[walker]  <= install_leaf[walker];
      offer_harts_q[walker] <= install_harts[walker];
    end
  end

  always_comb begin
    for (int unsigned walker = 0; walker < NUM_WALKERS; walker++) begin
      assume (!install_valid[walker] || (install_harts[walker] != '0));
      if (offer_held_q[walker] && !(|fence_accept)) begin
        assume (install_valid[walker]);
        assume (install_leaf[walker] == offer_leaf_q[walker]);
        assume (install_harts[walker] == offer_harts_q[walker]);
      end
    end
  end

  // RESET
  // The harness alone relies on an initial value, to start the trace in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The model's open fences are the ones the checker has seen accepted and not yet reported.
  always_comb begin
    if (rst_n) begin
      assert ((running_q & ~seen_q) == u_stlb.u_stlb_checker.fence_open_q);
      assert ((seen_q & ~running_q) == '0);
    end
  end

  // INDUCTION LEMMAS
  // Facts about state that the unit keeps, stated so that induction need not rediscover them.
  always_comb begin
    if (rst_n) begin
      for (int unsigned set = 0; set < SETS; set++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          if (u_stlb.valid_q[set][way]) begin
            assert (u_stlb.u_sram.memory[set][way*WAY_WIDTH+:WAY_WIDTH] ==
                    u_stlb.u_stlb_checker.shadow_q[set][way]);
          end
        end
      end
      if (u_stlb.s1_valid_q) begin
        assert (u_stlb.u_sram.read_data == u_stlb.u_sram.memory[u_stlb.s1_index_q]);
      end
      // An install in stage 1 was granted from a held offer, which reset its age.
      if (u_stlb.s1_install) begin
        assert (offer_held_q[u_stlb.s1_walker_q]);
        assert (u_stlb.install_age_q[u_stlb.s1_walker_q] == '0);
      end
      // Until its grant an install ages at least as fast as the write bound counts.
      for (int unsigned walker = 0; walker < NUM_WALKERS; walker++) begin
        if (install_valid[walker] &&
            !(u_stlb.s1_install && (u_stlb.s1_walker_q == WALKER_INDEX_WIDTH'(walker)))) begin
          assert (int'(u_stlb.install_age_q[walker]) >=
                  ((int'(u_stlb.u_stlb_checker.install_wait_q[walker]) < INSTALL_AGE_LIMIT) ?
                   int'(u_stlb.u_stlb_checker.install_wait_q[walker]) : INSTALL_AGE_LIMIT));
        end
      end
      for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
        assert ((u_stlb.scan_pending_q[hart] == '0) || u_stlb.fence_active_q[hart]);
      end
      // A tagged way that is still valid waits for the scan of its hart's running fence.
      for (int unsigned set = 0; set < SETS; set++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
            if (u_stlb.valid_q[set][way] && u_stlb.u_stlb_checker.stale_q[set][way][hart]) begin
              assert (u_stlb.fence_active_q[hart]);
              assert (fence_covers(
                  way_leaf(
                      u_stlb.u_stlb_checker.shadow_q[set][way], INDEX_WIDTH'(set)
                  ),
                  u_stlb.fence_use_vaddr_q[hart],
                  u_stlb.fence_use_asid_q[hart],
                  u_stlb.fence_vpn_q[hart],
                  u_stlb.fence_asid_q[hart]
              ));
              assert (u_stlb.scan_pending_q[hart][set] ||
                      (u_stlb.s1_scan && (u_stlb.s1_index_q == INDEX_WIDTH'(set)) &&
                       u_stlb.s1_scan_harts_q[hart]));
            end
          end
        end
      end
    end
  end

  // NEIGHBOUR RULES
  always_comb begin
    // Ordering engine: a hart's fence is accepted only when its last one has completed, and
    // ready drops for a cycle after every acceptance
    assume ((fence_accept & running_q) == '0);
    assume (!(|fence_accept) || !previous_accept_q);

    // Q-Channel: the wake clear comes only when the block is quiescent
    assume (!clear_all || (!busy && (running_q == '0) && !(|fence_accept) &&
                           (lookup_valid == '0) && (install_valid == '0)));
  end

  // SERVICE BOUNDS
  // A walk only turns stale at an acceptance, and it is stale at most STALE_BOUND + 1 cycles
  // after the last acceptance. Then a lookup request is granted and an install taken at most
  // GRANT_BOUND and INSTALL_BOUND cycles after it is raised or after the last acceptance, and
  // the running fences complete at most FENCE_BOUND cycles after the last acceptance.
  if (CHECK_BOUNDS) begin : g_bounds
    localparam int unsigned AGE_WIDTH = 6;

    typedef logic [AGE_WIDTH-1:0] age_t;

    logic                   accept_any;
    age_t                   stale_wait_q;
    age_t [  NUM_PORTS-1:0] grant_wait_q;
    age_t [NUM_WALKERS-1:0] install_wait_q;
    age_t                   fence_wait_q;

    assign accept_any = |fence_accept;

    function automatic age_t older(age_t age);
      return (age == '1) ? age : age + 1'b1;
    endfunction

    always_ff @(posedge clk) begin
      if (!rst_n || accept_any) stale_wait_q <= '0;
      else stale_wait_q <= older(stale_wait_q);

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!rst_n || !lookup_valid[port] || lookup.req_grant[port] || accept_any) begin
          grant_wait_q[port] <= '0;
        end else begin
          grant_wait_q[port] <= older(grant_wait_q[port]);
        end
      end

      if (!rst_n || (running_q == '0) || accept_any) fence_wait_q <= '0;
      else fence_wait_q <= older(fence_wait_q);
    end

    always_comb begin
      if (rst_n) begin
        assume (!stale_walk || (int'(stale_wait_q) <= STALE_BOUND));
        if ((running_q != '0) && (int'(fence_wait_q) >= FENCE_BOUND)) begin
          bound_fence : assert (((running_q & ~complete) == '0) || accept_any);
        end
      end
    end

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_grant
      always_comb begin
        if (rst_n && lookup_valid[port] && (int'(grant_wait_q[port]) >= GRANT_BOUND)) begin
          bound_grant : assert (lookup.req_grant[port] || accept_any);
        end
      end
    end

    for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_install
      always_ff @(posedge clk) begin
        if (!rst_n || !install_valid[walker] || install[walker].stlb_ready || accept_any) begin
          install_wait_q[walker] <= '0;
        end else begin
          install_wait_q[walker] <= older(install_wait_q[walker]);
        end
      end

      always_comb begin
        if (rst_n && install_valid[walker] && (int'(install_wait_q[walker]) >= INSTALL_BOUND)) begin
          bound_install : assert (install[walker].stlb_ready || accept_any);
        end
      end
    end
  end

endmodule
