// Simulation twins of the unit response-bound proofs, bound into the top level.
module bg_bound_checker
  import bg_pkg::*;
#(
    parameter int unsigned NUM_WALKERS = 2,
    parameter bit WALKER_PER_HART = 1'b0,  // walker d serves only the ports of hart d
    localparam int unsigned WALKER_INDEX_WIDTH = (NUM_WALKERS > 1) ? $clog2(NUM_WALKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // TOP-LEVEL PORTS
    input logic [   NUM_PORTS-1:0] req_valid,
    input logic [   NUM_PORTS-1:0] req_ready,
    input logic [   NUM_PORTS-1:0] rsp_valid,
    input logic [   NUM_PORTS-1:0] rsp_ready,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [AXI_ID_WIDTH-1:0] m_axi_arid,
    input logic                    m_axi_rvalid,
    input logic [AXI_ID_WIDTH-1:0] m_axi_rid,

    // MISS TRACKER
    input logic [NUM_PORTS-1:0]                         pend_valid,
    input logic [NUM_PORTS-1:0]                         fill_valid,
    input logic [NUM_PORTS-1:0]                         lookup_request,
    input logic [NUM_PORTS-1:0]                         lookup_grant,
    input logic [NUM_PORTS-1:0]                         slot_attached,
    input logic [NUM_PORTS-1:0][WALKER_INDEX_WIDTH-1:0] slot_walker,
    input logic [NUM_PORTS-1:0]                         queued,
    input logic [NUM_PORTS-1:0]                         slot_waiting,
    input logic                                         accept_any,
    input logic                                         fence_running,

    // WALKERS AND AR ARBITER
    input logic [NUM_WALKERS-1:0] walk_start,
    input logic [NUM_WALKERS-1:0] walk_busy,
    input logic [NUM_WALKERS-1:0] walk_stale,
    input logic [NUM_WALKERS-1:0] walk_done,
    input logic [NUM_WALKERS-1:0] ar_request,
    input logic [NUM_WALKERS-1:0] ar_take,

    // SHARED TLB
    input logic [NUM_WALKERS-1:0] install_valid,
    input logic [NUM_WALKERS-1:0] install_ready,
    input logic                   grant_scan,
    input logic                   scan_request
);

  // LIMITS OF THE BOUND JOBS
  // The jobs run with one walker. A second walker's urgent install can take two more SRAM
  // cycles ahead of a lookup or of the first walker's install.
  localparam int unsigned WALK_BOUND = 8;
  localparam int unsigned RELEASE_BOUND = 14;
  localparam int unsigned GRANT_BOUND = 10;
  localparam int unsigned INSTALL_BOUND = 14;
  localparam int unsigned FENCE_BOUND = 18;
  localparam int unsigned FRESH_BOUND = 12;
  localparam int unsigned QUEUE_STARTS = 3;
  localparam int unsigned FREE_TOTAL = 51;
  localparam int unsigned OTHER_INSTALLS = 2 * (NUM_WALKERS - 1);

  // Queued stage with the walkers tied to the harts, as in the IOMMU. A slot of hart d waits for
  // walker d only, and only the other slots of hart d can be queued ahead of it (miss_tracker_tied
  // proves the tie, and the miss tracker counts only slots of one hart as queued ahead). Those
  // slots are the ports of the one-walker job with the other hart's slots never starting, so its
  // argument holds per hart: each start on walker d while the slot is queued belongs to one slot
  // ahead, and the free cycles fall in one retry round per slot of the hart.
  localparam int unsigned PORTS_PER_HART = NUM_PORTS / NUM_HARTS;
  localparam int unsigned TIED_QUEUE_STARTS = PORTS_PER_HART - 1;
  localparam int unsigned TIED_FREE_TOTAL = PORTS_PER_HART * (GRANT_BOUND + OTHER_INSTALLS + 3) - 1;

  // Fill window and response bound of port_bound. Tied, the fill comes within the two-walker
  // stage limits of 15 cycles fresh, 30 free while queued, 21 of fences and 10 attached, plus at
  // most two walks on walker d (the one in flight when the slot queued and one start), each 10 +
  // 17 = 27 cycles from start to release. That is 130 cycles, so the port answers within 3 x 129
  // + 4 = 391 cycles. Untied, both builds keep the one-walker figures, the looser ones.
  localparam int unsigned FILL_BOUND = WALKER_PER_HART ? 129 : 188;
  localparam int unsigned RESPONSE_BOUND = 3 * FILL_BOUND + 4;

  // Queued stage of the two-walker job. Walk starts do not depend on timing. The free cycles
  // take at most four retry rounds, each the grant wait of a_grant_bound and three slot cycles,
  // and that grant wait equals the 12 cycles the job assumes at two walkers.
  localparam int unsigned WAIT_STARTS = 4;
  localparam int unsigned WALKERS_FREE_TOTAL = NUM_PORTS * (GRANT_BOUND + OTHER_INSTALLS + 3) - 1;

  // A read counts for at most two cycles from its AR transfer and then only in its R cycle, as
  // if R came within two cycles.
  localparam int unsigned READ_CYCLES = 2;

  localparam int unsigned AGE_WIDTH = 10;

  typedef logic [AGE_WIDTH-1:0] age_t;

  function automatic age_t older(age_t age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  // WALKER CYCLES AS THE JOBS COUNT THEM
  // A cycle is left out while the walker's AR waits behind the other walker or ARREADY, and
  // while its read is out longer than the jobs' memory allows. A first AR that is not taken in
  // the start cycle also leaves out the cycle in which it is taken, because the jobs take it
  // in the start cycle, which no count includes.
  logic [NUM_WALKERS-1:0] walking_q;
  logic [NUM_WALKERS-1:0] late_start_q;
  logic [NUM_WALKERS-1:0] reading_q;
  logic [NUM_WALKERS-1:0][1:0] read_cycles_q;
  logic [NUM_WALKERS-1:0] address_blocked;
  logic [NUM_WALKERS-1:0] read_counted;
  logic [NUM_WALKERS-1:0] walker_counted;
  logic [NUM_WALKERS-1:0] r_beat;
  age_t [NUM_WALKERS-1:0] phase_wait_q;

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
    assign r_beat[walker] = m_axi_rvalid && (m_axi_rid == AXI_ID_WIDTH'(walker));
    assign address_blocked[walker] = (ar_request[walker] && !ar_take[walker]) ||
        (m_axi_arvalid && !m_axi_arready && (m_axi_arid == AXI_ID_WIDTH'(walker)));
    assign read_counted[walker] = reading_q[walker] && !address_blocked[walker] &&
        ((int'(read_cycles_q[walker]) < READ_CYCLES) || r_beat[walker]);
    assign walker_counted[walker] = !address_blocked[walker] && !late_start_q[walker] &&
        (!reading_q[walker] || read_counted[walker]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walking_q[walker]     <= 1'b0;
        late_start_q[walker]  <= 1'b0;
        reading_q[walker]     <= 1'b0;
        read_cycles_q[walker] <= '0;
      end else begin
        if (walk_start[walker]) walking_q[walker] <= 1'b1;
        else if (accept_any || walk_done[walker]) walking_q[walker] <= 1'b0;

        if (walk_start[walker] && !ar_take[walker]) late_start_q[walker] <= 1'b1;
        else if (ar_take[walker] || accept_any) late_start_q[walker] <= 1'b0;

        if (ar_take[walker]) begin
          reading_q[walker]     <= 1'b1;
          read_cycles_q[walker] <= '0;
        end else if (r_beat[walker]) begin
          reading_q[walker] <= 1'b0;
        end else if (read_counted[walker] && (int'(read_cycles_q[walker]) < READ_CYCLES)) begin
          read_cycles_q[walker] <= read_cycles_q[walker] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !walk_busy[walker] || accept_any ||
          (walking_q[walker] && walk_done[walker])) begin
        phase_wait_q[walker] <= '0;
      end else if (walker_counted[walker]) begin
        phase_wait_q[walker] <= older(phase_wait_q[walker]);
      end
    end

    // ptw_bound
    a_walking_busy :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        walking_q[walker] |-> walk_busy[walker]);

    a_walking_live :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        walking_q[walker] |-> !walk_stale[walker]);

    a_done_walking :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        walk_done[walker] |-> walking_q[walker]);

    a_walk_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        walking_q[walker] |-> int'(phase_wait_q[walker]) <= WALK_BOUND);

    a_release_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        walk_busy[walker] && !walking_q[walker] |->
        int'(phase_wait_q[walker]) <= RELEASE_BOUND + OTHER_INSTALLS);
  end

  // SHARED TLB
  // Cycles in which a fence scan takes the SRAM are left out, because the number of sets sets
  // their count.
  age_t [  NUM_PORTS-1:0] grant_wait_q;
  age_t [NUM_WALKERS-1:0] install_wait_q;
  age_t                   fence_wait_q;

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n || !lookup_request[port] || lookup_grant[port] || accept_any) begin
        grant_wait_q[port] <= '0;
      end else if (!grant_scan) begin
        grant_wait_q[port] <= older(grant_wait_q[port]);
      end
    end

    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      if (!rst_n || !install_valid[walker] || install_ready[walker] || accept_any) begin
        install_wait_q[walker] <= '0;
      end else if (!grant_scan) begin
        install_wait_q[walker] <= older(install_wait_q[walker]);
      end
    end

    // Stale reads and pending scan steps are left out.
    if (!rst_n || !fence_running || accept_any) begin
      fence_wait_q <= '0;
    end else if (!scan_request && !(|walk_stale)) begin
      fence_wait_q <= older(fence_wait_q);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_grant
    a_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        lookup_request[port] && int'(grant_wait_q[port]) >= GRANT_BOUND + OTHER_INSTALLS |->
        lookup_grant[port] || accept_any);
  end

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_install
    a_install_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        install_valid[walker] && int'(install_wait_q[walker]) >= INSTALL_BOUND + OTHER_INSTALLS
        |-> install_ready[walker] || accept_any);
  end

  a_fence_bound :
  assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
      fence_running && !accept_any |-> int'(fence_wait_q) <= FENCE_BOUND);

  // MISS TRACKER STAGES
  logic [NUM_PORTS-1:0] fresh;
  age_t [NUM_PORTS-1:0] fresh_wait_q;
  age_t [NUM_PORTS-1:0] attach_wait_q;

  assign fresh = pend_valid & ~queued & ~slot_attached;

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n || !fresh[port] || fill_valid[port] || accept_any) begin
        fresh_wait_q[port] <= '0;
      end else if (!grant_scan) begin
        fresh_wait_q[port] <= older(fresh_wait_q[port]);
      end

      if (!rst_n || !slot_attached[port] || accept_any) begin
        attach_wait_q[port] <= '0;
      end else if (walker_counted[slot_walker[port]]) begin
        attach_wait_q[port] <= older(attach_wait_q[port]);
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_stage
    a_fresh_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        fresh[port] |-> int'(fresh_wait_q[port]) <= FRESH_BOUND + OTHER_INSTALLS);

    a_attached_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        slot_attached[port] |-> int'(attach_wait_q[port]) <= WALK_BOUND);
  end

  // QUEUED STAGE
  // Both jobs count the cycles with a walker free and no fence running. At two walkers a slot that
  // is not the oldest can retry, and a slot that is not queued can start a walk beside the oldest,
  // so that job counts only the walk starts in cycles where the slot waits in SLOT_WAIT.
  if (NUM_WALKERS == 1) begin : g_queue
    logic                 walker_free;
    age_t [NUM_PORTS-1:0] queue_starts_q;
    age_t [NUM_PORTS-1:0] free_total_q;

    assign walker_free = !walk_busy[0];

    always_ff @(posedge clk) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!rst_n || !queued[port] || accept_any) begin
          queue_starts_q[port] <= '0;
          free_total_q[port]   <= '0;
        end else begin
          if (|walk_start) queue_starts_q[port] <= older(queue_starts_q[port]);
          if (walker_free && !fence_running) free_total_q[port] <= older(free_total_q[port]);
        end
      end
    end

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      a_queue_starts_bound :
      assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
          queued[port] |-> int'(queue_starts_q[port]) <= QUEUE_STARTS);

      a_free_total_bound :
      assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
          queued[port] && walker_free && !fence_running |->
          int'(free_total_q[port]) <= FREE_TOTAL);
    end
  end else if (WALKER_PER_HART) begin : g_queue_tied
    logic [NUM_PORTS-1:0] own_free;
    logic [NUM_PORTS-1:0] own_start;
    age_t [NUM_PORTS-1:0] queue_starts_q;
    age_t [NUM_PORTS-1:0] free_total_q;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_own
      assign own_free[port]  = !walk_busy[port/PORTS_PER_HART];
      assign own_start[port] = walk_start[port/PORTS_PER_HART];
    end

    always_ff @(posedge clk) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!rst_n || !queued[port] || accept_any) begin
          queue_starts_q[port] <= '0;
          free_total_q[port]   <= '0;
        end else begin
          if (own_start[port]) queue_starts_q[port] <= older(queue_starts_q[port]);
          if (own_free[port] && !fence_running) free_total_q[port] <= older(free_total_q[port]);
        end
      end
    end

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      a_tied_queue_starts_bound :
      assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
          queued[port] |-> int'(queue_starts_q[port]) <= TIED_QUEUE_STARTS);

      a_tied_free_total_bound :
      assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
          queued[port] && own_free[port] && !fence_running |->
          int'(free_total_q[port]) <= TIED_FREE_TOTAL);
    end
  end else if (NUM_WALKERS == 2) begin : g_queue_walkers
    logic                 walker_free;
    age_t [NUM_PORTS-1:0] wait_starts_q;
    age_t [NUM_PORTS-1:0] free_total_q;

    assign walker_free = !(&walk_busy);

    always_ff @(posedge clk) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!rst_n || !queued[port] || accept_any) begin
          wait_starts_q[port] <= '0;
          free_total_q[port]  <= '0;
        end else begin
          if ((|walk_start) && slot_waiting[port]) begin
            wait_starts_q[port] <= older(wait_starts_q[port]);
          end
          if (walker_free && !fence_running) free_total_q[port] <= older(free_total_q[port]);
        end
      end
    end

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      a_wait_starts_bound :
      assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
          queued[port] |-> int'(wait_starts_q[port]) <= WAIT_STARTS);

      a_walkers_free_total_bound :
      assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
          queued[port] && walker_free && !fence_running |->
          int'(free_total_q[port]) <= WALKERS_FREE_TOTAL);
    end
  end

  // PORT RESPONSES
  // The head request ages from the cycle it becomes the head. Cycles with a response refused
  // and fill waits past the fill window of port_bound are left out. A fence that withdraws a
  // refused response starts the head again, because the proof takes responses at once and so
  // never sees a withdrawal.
  logic [NUM_PORTS-1:0][1:0] held_count_q;
  age_t [NUM_PORTS-1:0]      head_age_q;
  age_t [NUM_PORTS-1:0]      fill_window_q;
  logic [NUM_PORTS-1:0]      request_transfer;
  logic [NUM_PORTS-1:0]      response_transfer;
  logic [NUM_PORTS-1:0]      head_counted;

  assign request_transfer  = req_valid & req_ready;
  assign response_transfer = rsp_valid & rsp_ready;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_response
    assign head_counted[port] = !(rsp_valid[port] && !rsp_ready[port]) &&
        !(pend_valid[port] && (int'(fill_window_q[port]) > FILL_BOUND));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_count_q[port]  <= '0;
        head_age_q[port]    <= '0;
        fill_window_q[port] <= '0;
      end else begin
        held_count_q[port] <= held_count_q[port] + 2'(request_transfer[port]) -
            2'(response_transfer[port]);

        if (response_transfer[port] || (held_count_q[port] == 2'd0) ||
            (accept_any && rsp_valid[port])) begin
          head_age_q[port] <= age_t'(1);
        end else if (head_counted[port]) begin
          head_age_q[port] <= older(head_age_q[port]);
        end

        if (!pend_valid[port] || fill_valid[port] || accept_any) fill_window_q[port] <= '0;
        else fill_window_q[port] <= older(fill_window_q[port]);
      end
    end

    // port_bound
    a_response_held :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        response_transfer[port] |-> held_count_q[port] != 2'd0);

    a_request_room :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        request_transfer[port] |-> held_count_q[port] != 2'd2 || response_transfer[port]);

    a_response_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ($time == 0))
        held_count_q[port] != 2'd0 |-> int'(head_age_q[port]) <= RESPONSE_BOUND);
  end

endmodule
