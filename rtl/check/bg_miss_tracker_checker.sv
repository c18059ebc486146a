// Assertions on the miss tracker's lookups, walk attachment, fills and walk starts.
module bg_miss_tracker_checker
  import bg_pkg::*;
#(
    parameter int unsigned NUM_WALKERS = 2,
    parameter bit WALKER_PER_HART = 1'b0,
    localparam int unsigned WALKER_INDEX_WIDTH = (NUM_WALKERS > 1) ? $clog2(NUM_WALKERS) : 1
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic  [         NUM_PORTS-1:0]                         pend_valid,
    input logic  [         NUM_PORTS-1:0]                         lookup_request,
    input logic  [         NUM_PORTS-1:0]                         lookup_grant,
    input logic                                                   rsp_valid,
    input logic  [  PORT_INDEX_WIDTH-1:0]                         rsp_port,
    input logic  [         NUM_PORTS-1:0]                         slot_lookup,
    input logic  [         NUM_PORTS-1:0]                         slot_attached,
    input logic  [         NUM_PORTS-1:0][WALKER_INDEX_WIDTH-1:0] slot_walker,
    input logic  [         NUM_PORTS-1:0][       EPOCH_WIDTH-1:0] slot_epoch,
    input logic  [         NUM_PORTS-1:0]                         join_now,
    input logic  [         NUM_PORTS-1:0]                         take_now,
    input logic  [         NUM_PORTS-1:0]                         start_now,
    input logic  [         NUM_PORTS-1:0][WALKER_INDEX_WIDTH-1:0] result_walker,
    input logic  [       NUM_WALKERS-1:0]                         walk_active,
    input logic  [WALKER_INDEX_WIDTH-1:0]                         first_free,
    input logic  [         NUM_PORTS-1:0][WALKER_INDEX_WIDTH-1:0] match_walker,
    input logic  [         NUM_PORTS-1:0]                         fill_valid,
    input logic  [         NUM_PORTS-1:0]                         refill_valid,
    input logic  [       NUM_WALKERS-1:0]                         walk_start,
    input logic  [       NUM_WALKERS-1:0]                         walk_busy,
    input logic  [       NUM_WALKERS-1:0]                         walk_done,
    input logic  [       NUM_WALKERS-1:0]                         walk_held,
    input logic  [       NUM_WALKERS-1:0]                         result_ready,
    input logic  [       NUM_WALKERS-1:0][         VPN_WIDTH-1:0] walk_vpn,
    input satp_t                                                  walk_satp     [NUM_WALKERS],
    input logic  [       NUM_WALKERS-1:0]                         walk_root,
    input logic  [       NUM_WALKERS-1:0][         NUM_HARTS-1:0] walk_harts,
    input logic  [         NUM_PORTS-1:0]                         satp_live,
    input logic  [         NUM_PORTS-1:0]                         pend_satp_left,
    input logic  [         NUM_PORTS-1:0]                         lookup_hit,
    input logic                                                   probe_allowed,
    input logic                                                   probe_hit,
    input logic  [         NUM_HARTS-1:0]                         probe_harts,
    input logic  [  HART_INDEX_WIDTH-1:0]                         probe_hart,
    input logic  [         VPN_WIDTH-1:0]                         probe_vpn,
    input satp_t                                                  probe_satp,
    input logic  [         NUM_HARTS-1:0]                         fence_accept,
    input logic                                                   fence_running,
    input logic  [       EPOCH_WIDTH-1:0]                         current_epoch
);

  logic                        accept_any;
  logic [  NUM_PORTS-1:0]      answered_q;  // filled since the last grant
  logic [NUM_WALKERS-1:0]      started_alone;
  logic [  NUM_PORTS-1:0][1:0] lookups_q;  // grants since the last fill or acceptance
  logic [  NUM_PORTS-1:0]      third_lookup;
  logic                        start_duplicate;
  logic [  NUM_PORTS-1:0]      take_unready;
  logic [  NUM_PORTS-1:0]      tied_start_elsewhere;  // started on another hart's walker
  logic [  NUM_PORTS-1:0]      tied_start_busy;  // started while the own walker is busy
  logic [  NUM_PORTS-1:0]      left_cached;  // left slot served from a cached structure
  logic                        left_probe;
  logic [NUM_WALKERS-1:0][NUM_HARTS-1:0] start_harts_q;  // harts of each walk's start point
  logic [  NUM_PORTS-1:0]      foreign_walk;  // slot served by a walk outside its hart's entry
  logic                        probe_foreign;
  logic [NUM_WALKERS-1:0]      harts_lost;  // walk record differs from the probe's mask

  assign accept_any = |fence_accept;

  // TWO LOOKUPS PER REQUEST
  // A grant in an acceptance cycle still belongs to the interval that the acceptance closes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (accept_any || fill_valid[port]) begin
          lookups_q[port] <= '0;
        end else if (lookup_grant[port] && (lookups_q[port] != 2'd3)) begin
          lookups_q[port] <= lookups_q[port] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      third_lookup[port] = lookup_grant[port] && (lookups_q[port] >= 2'd2);
    end
  end

  // START POINTS
  // Own record of the harts that each walk's start point was cached for, every hart for a walk
  // from the root.
  always_ff @(posedge clk) begin
    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      if (walk_start[walker]) begin
        start_harts_q[walker] <= probe_hit ? probe_harts : '1;
      end
    end
  end

  // NO SECOND WALK FOR ONE KEY
  // A second walk of a key may start only for a slot of a hart outside the harts of the first
  // walk's walk-cache entry, or for a slot whose hart has left its satp beside a walk that
  // started from the walk cache.
  always_comb begin
    start_duplicate = 1'b0;
    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if ((|walk_start) && slot_lookup[port] && (walk_active[walker] || walk_held[walker]) &&
            (walk_vpn[walker] == probe_vpn) && (walk_satp[walker] == probe_satp) &&
            start_harts_q[walker][port/2] && (walk_root[walker] || satp_live[port])) begin
          start_duplicate = 1'b1;
        end
      end
    end
  end

  // TAKEN RESULTS
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      take_unready[port] = take_now[port] && !result_ready[result_walker[port]];
    end
  end

  // SLOTS WHOSE HART LEFT THE SATP
  // No shared-TLB hit, no walk-cache probe, and only walks that started from the root.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      left_cached[port] = (lookup_hit[port] && pend_satp_left[port]) ||
          (!satp_live[port] && join_now[port] && !walk_root[match_walker[port]]) ||
          (!satp_live[port] && take_now[port] && !walk_root[result_walker[port]]);
    end
    left_probe = probe_allowed && ((slot_lookup & satp_live) == '0);
  end

  // WALKS FROM ANOTHER HART'S WALK-CACHE ENTRY
  // A slot never joins or takes a walk whose start point was not cached for its hart, and a
  // probe hit is always an entry of the probing hart.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      foreign_walk[port] = (join_now[port] && !start_harts_q[match_walker[port]][port/2]) ||
          (take_now[port] && !start_harts_q[result_walker[port]][port/2]);
    end
    probe_foreign = probe_allowed && probe_hit && !probe_harts[probe_hart];
    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      harts_lost[walker] = (walk_active[walker] || walk_held[walker]) &&
          (walk_harts[walker] != start_harts_q[walker]);
    end
  end

  // ONE RESULT PER LOOKUP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      answered_q <= (answered_q | fill_valid) & ~lookup_grant;
    end
  end

  function automatic int unsigned start_target(int unsigned port);
    return WALKER_PER_HART ? port / 2 : int'(first_free);
  endfunction

  // TIED WALKERS
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      tied_start_elsewhere[port] = WALKER_PER_HART && start_now[port] &&
          !walk_start[start_target(port)];
      tied_start_busy[port] = WALKER_PER_HART && start_now[port] && walk_busy[start_target(port)];
    end
  end

  // A started walk carries exactly the slot that started it.
  always_comb begin
    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      int unsigned starters;
      starters = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (start_now[port] && (int'(start_target(port)) == walker)) starters++;
      end
      started_alone[walker] = !walk_start[walker] || (starters == 1);
    end
  end

`ifdef FORMAL

  // PREVIOUS CYCLE
  logic                                         past_valid_q;
  logic [NUM_PORTS-1:0]                         lookup_grant_q;
  logic [NUM_PORTS-1:0]                         stay_attached_q;
  logic [NUM_PORTS-1:0]                         detach_q;
  logic [NUM_PORTS-1:0][WALKER_INDEX_WIDTH-1:0] held_walker_q;
  logic [NUM_PORTS-1:0]                         tied_started_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q    <= 1'b0;
      lookup_grant_q  <= '0;
      stay_attached_q <= '0;
      detach_q        <= '0;
      held_walker_q   <= '0;
      tied_started_q  <= '0;
    end else begin
      past_valid_q   <= 1'b1;
      lookup_grant_q <= lookup_grant;
      for (int port = 0; port < NUM_PORTS; port++) begin
        stay_attached_q[port] <= slot_attached[port] && !walk_done[slot_walker[port]] &&
            !accept_any;
        detach_q[port] <= slot_attached[port] && accept_any;
        held_walker_q[port] <= slot_walker[port];
        tied_started_q[port] <= WALKER_PER_HART && start_now[port];
      end
    end
  end

  // SAME PROPERTIES AS IMMEDIATE ASSERTIONS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((lookup_grant & (lookup_grant - 1'b1)) == '0);
      assert ((slot_lookup & (slot_lookup - 1'b1)) == '0);
      assert ((walk_start & (walk_start - 1'b1)) == '0);
      assert (!(|walk_start) || (!fence_running && !accept_any));
      assert ((walk_start & walk_busy) == '0);
      assert (!accept_any || (fill_valid == '0));
      assert ((refill_valid & ~fill_valid) == '0);
      assert ((fill_valid & ~pend_valid) == '0);
      assert ((lookup_grant & ~lookup_request) == '0);
      assert ((lookup_grant & slot_lookup) == '0);
      assert ((fill_valid & answered_q) == '0);
      assert (started_alone == '1);
      assert ((walk_active & ~walk_busy) == '0);
      two_lookups : assert (third_lookup == '0);
      assert (!start_duplicate);
      assert (take_unready == '0);
      assert (tied_start_elsewhere == '0);
      assert (tied_start_busy == '0);
      assert (left_cached == '0);
      assert (!left_probe);
      assert (foreign_walk == '0);
      assert (harts_lost == '0);
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (!slot_attached[port] || walk_active[slot_walker[port]]);
        assert (!slot_attached[port] || walk_busy[slot_walker[port]]);
        assert (!join_now[port] || !walk_done[match_walker[port]]);
        assert (!fill_valid[port] || (slot_epoch[port] == current_epoch));
        assert (!(slot_attached[port] && walk_done[slot_walker[port]] && !accept_any) ||
                fill_valid[port]);
        if (past_valid_q) begin
          assert (!lookup_grant_q[port] ||
                  (slot_lookup[port] && rsp_valid &&
                   (rsp_port == PORT_INDEX_WIDTH'(port))));
          assert (!stay_attached_q[port] ||
                  (slot_attached[port] && (slot_walker[port] == held_walker_q[port])));
          assert (!detach_q[port] || !slot_attached[port]);
          assert (!tied_started_q[port] || (int'(slot_walker[port]) == start_target(port)));
        end
      end
    end
  end

`else

  // LOOKUP
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) $onehot0(lookup_grant));

  a_one_slot_in_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) $onehot0(slot_lookup));

  // WALK START
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) $onehot0(walk_start));

  a_no_start_in_fence :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
      |walk_start |-> !fence_running && !accept_any);

  a_start_attaches_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) started_alone == '1);

  a_no_duplicate_walk :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) !start_duplicate);

  a_left_probe :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) !left_probe);

  a_probe_own_entry :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) !probe_foreign);

  a_walk_record_harts :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) harts_lost == '0);

  a_walk_record_busy :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) (walk_active & ~walk_busy) == '0);

  // ONE RESULT PER LOOKUP
  a_one_fill_per_grant :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) (fill_valid & answered_q) == '0);

  a_start_idle_walker :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) (walk_start & walk_busy) == '0);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    // LOOKUP
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        lookup_grant[port] |-> lookup_request[port]);

    a_one_lookup_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) lookup_grant[port] |-> !slot_lookup[port]);

    a_two_lookups_per_request :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) !third_lookup[port]);

    a_grant_answered :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        lookup_grant[port] |=> slot_lookup[port] && rsp_valid &&
                               rsp_port == PORT_INDEX_WIDTH'(port));

    // ATTACHMENT
    a_attached_walk_recorded :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        slot_attached[port] |-> walk_active[slot_walker[port]]);

    a_attached_walker_busy :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        slot_attached[port] |-> walk_busy[slot_walker[port]]);

    a_no_join_on_done :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        join_now[port] |-> !walk_done[match_walker[port]]);

    a_attached_until_done :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        slot_attached[port] && !walk_done[slot_walker[port]] && !accept_any |=>
        slot_attached[port] && slot_walker[port] == $past(
        slot_walker[port]
    ));

    a_done_answers :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        slot_attached[port] && walk_done[slot_walker[port]] && !accept_any |->
        fill_valid[port]);

    a_fence_detaches :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        slot_attached[port] && accept_any |=> !slot_attached[port]);

    a_take_ready_result :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) !take_unready[port]);

    // TIED WALKERS
    a_tied_start_own_walker :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        !tied_start_elsewhere[port]);

    a_tied_start_walker_free :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) !tied_start_busy[port]);

    if (WALKER_PER_HART) begin : g_tied
      a_tied_slot_walker :
      assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
          start_now[port] |=> int'(slot_walker[port]) == port / 2);
    end

    // FILL
    a_no_fill_on_accept :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) accept_any |-> !fill_valid[port]);

    a_fill_current_epoch :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        fill_valid[port] |-> slot_epoch[port] == current_epoch);

    a_fill_pending :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) fill_valid[port] |-> pend_valid[port]);

    a_refill_with_fill :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) refill_valid[port] |-> fill_valid[port]);

    a_left_uncached :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) !left_cached[port]);

    a_own_start_point :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0)) !foreign_walk[port]);
  end

`endif

endmodule
