// Reduced top with a bounded-latency memory, counting response and fence latency.
module bg_top_formal
  import bg_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES = 2,
    parameter int unsigned STLB_SETS = 2,
    parameter int unsigned STLB_WAYS = 2,
    parameter int unsigned WC_ENTRIES = 2,
    parameter int unsigned NUM_WALKERS = 1,
    parameter int unsigned MEMORY_LATENCY = 2,
    parameter bit COVER_TAKE = 1'b0,
    parameter bit COVER_REACH = 1'b0,
    parameter bit SINGLE_RESET = 1'b0
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [     NUM_PORTS-1:0]                  req_valid,
    input logic [     NUM_PORTS-1:0][VADDR_WIDTH-1:0] req_vaddr,
    input logic [     NUM_PORTS-1:0][            1:0] req_access,
    input logic [     NUM_PORTS-1:0][            1:0] req_priv,
    input logic [     NUM_PORTS-1:0]                  req_sum,
    input logic [     NUM_PORTS-1:0]                  req_mxr,
    input logic [     NUM_HARTS-1:0][ SATP_WIDTH-1:0] satp,
    input logic [     NUM_HARTS-1:0]                  fence_valid,
    input logic [     NUM_HARTS-1:0]                  fence_use_vaddr,
    input logic [     NUM_HARTS-1:0][VADDR_WIDTH-1:0] fence_vaddr,
    input logic [     NUM_HARTS-1:0]                  fence_use_asid,
    input logic [     NUM_HARTS-1:0][ ASID_WIDTH-1:0] fence_asid,
    input logic                                       m_axi_rvalid,
    input logic [  AXI_ID_WIDTH-1:0]                  m_axi_rid,
    input logic [AXI_DATA_WIDTH-1:0]                  m_axi_rdata,
    input logic [               1:0]                  m_axi_rresp
);

  // BOUNDS FROM THE INTERFACE NOTE
  localparam int unsigned RESPONSE_BOUND = 3 * 8 * (3 * MEMORY_LATENCY + 20) +
      2 * (2 * STLB_SETS + MEMORY_LATENCY + 8);
  localparam int unsigned GLOBAL_FENCE_BOUND = 4;
  localparam int unsigned ASID_FENCE_BOUND = STLB_SETS + 4;
  localparam int unsigned VADDR_FENCE_BOUND = 2 * STLB_SETS + 4;
  localparam int unsigned AFTER_WALK_BOUND = 4;

  localparam int unsigned AGE_WIDTH = $clog2(RESPONSE_BOUND + 2);
  localparam int unsigned FENCE_AGE_WIDTH = 5;
  localparam int unsigned LATENCY_WIDTH = $clog2(MEMORY_LATENCY + 1);

  typedef logic [AGE_WIDTH-1:0] age_t;
  typedef logic [FENCE_AGE_WIDTH-1:0] fence_age_t;

  logic [     NUM_PORTS-1:0]                  req_ready;
  logic [     NUM_PORTS-1:0]                  rsp_valid;
  logic [     NUM_PORTS-1:0]                  rsp_ready;
  logic [     NUM_PORTS-1:0][PADDR_WIDTH-1:0] rsp_paddr;
  logic [     NUM_PORTS-1:0][            1:0] rsp_fault;
  logic [     NUM_HARTS-1:0]                  fence_ready;
  logic [     NUM_HARTS-1:0]                  fence_done;
  logic                                       m_axi_arvalid;
  logic                                       m_axi_arready;
  logic [  AXI_ID_WIDTH-1:0]                  m_axi_arid;
  logic [AXI_ADDR_WIDTH-1:0]                  m_axi_araddr;
  logic [               7:0]                  m_axi_arlen;
  logic [               2:0]                  m_axi_arsize;
  logic [               1:0]                  m_axi_arburst;
  logic                                       m_axi_arlock;
  logic [               3:0]                  m_axi_arcache;
  logic [               2:0]                  m_axi_arprot;
  logic                                       m_axi_rready;
  logic                                       qaccept_n;
  logic                                       qdeny;
  logic                                       qactive;

  // RESET IN THE FIRST CYCLE
  // SINGLE_RESET holds rst_n high after the first cycle, so no cover trace reaches a late step
  // by resetting the block again. The proofs leave it off and allow a reset in any cycle.
  logic                                       initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  always_comb begin
    if (!initialized_q) assume (!rst_n);
    else if (SINGLE_RESET) assume (rst_n);
  end

  // HART SIDE
  // Responses are always taken. A fence and its operands are held until transferred.
  logic [NUM_HARTS-1:0]                  fence_waiting_q;
  logic [NUM_HARTS-1:0]                  held_use_vaddr_q;
  logic [NUM_HARTS-1:0][VADDR_WIDTH-1:0] held_vaddr_q;
  logic [NUM_HARTS-1:0]                  held_use_asid_q;
  logic [NUM_HARTS-1:0][ ASID_WIDTH-1:0] held_asid_q;
  logic [NUM_HARTS-1:0]                  fence_accept;

  assign rsp_ready    = '1;
  assign fence_accept = fence_valid & fence_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_waiting_q <= '0;
    end else begin
      fence_waiting_q <= fence_valid & ~fence_ready;
    end
    held_use_vaddr_q <= fence_use_vaddr;
    held_vaddr_q     <= fence_vaddr;
    held_use_asid_q  <= fence_use_asid;
    held_asid_q      <= fence_asid;
  end

  always_comb begin
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (rst_n && fence_waiting_q[hart]) begin
        assume (fence_valid[hart]);
        assume (fence_use_vaddr[hart] == held_use_vaddr_q[hart]);
        assume (fence_vaddr[hart] == held_vaddr_q[hart]);
        assume (fence_use_asid[hart] == held_use_asid_q[hart]);
        assume (fence_asid[hart] == held_asid_q[hart]);
      end
    end
  end

  // MEMORY
  // AR is always ready, and the R beat of a read comes at most MEMORY_LATENCY cycles after
  // its AR transfer. The walker index is the ID.
  logic [NUM_WALKERS-1:0]                    read_waiting_q;
  logic [NUM_WALKERS-1:0][LATENCY_WIDTH-1:0] read_age_q;

  assign m_axi_arready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_waiting_q <= '0;
      read_age_q     <= '0;
    end else begin
      for (int id = 0; id < NUM_WALKERS; id++) begin
        if (m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) == id)) begin
          read_waiting_q[id] <= 1'b1;
          read_age_q[id]     <= '0;
        end else if (m_axi_rvalid && (int'(m_axi_rid) == id)) begin
          read_waiting_q[id] <= 1'b0;
        end else if (read_waiting_q[id]) begin
          read_age_q[id] <= read_age_q[id] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (m_axi_rvalid) assume ((int'(m_axi_rid) < NUM_WALKERS) && read_waiting_q[m_axi_rid]);
    for (int id = 0; id < NUM_WALKERS; id++) begin
      if (read_waiting_q[id] && (int'(read_age_q[id]) + 1 >= MEMORY_LATENCY)) begin
        assume (m_axi_rvalid && (int'(m_axi_rid) == id));
      end
    end
  end

  // DESIGN
  bg_tlb_top #(
      .UTLB_ENTRIES(UTLB_ENTRIES),
      .STLB_SETS   (STLB_SETS),
      .STLB_WAYS   (STLB_WAYS),
      .WC_ENTRIES  (WC_ENTRIES),
      .NUM_WALKERS (NUM_WALKERS)
  ) u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_vaddr      (req_vaddr),
      .req_access     (req_access),
      .req_priv       (req_priv),
      .req_sum        (req_sum),
      .req_mxr        (req_mxr),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp_paddr      (rsp_paddr),
      .rsp_fault      (rsp_fault),
      .satp           (satp),
      .fence_valid    (fence_valid),
      .fence_ready    (fence_ready),
      .fence_use_vaddr(fence_use_vaddr),
      .fence_vaddr    (fence_vaddr),
      .fence_use_asid (fence_use_asid),
      .fence_asid     (fence_asid),
      .fence_done     (fence_done),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (1'b1),
      .qreq_n         (1'b1),
      .qaccept_n      (qaccept_n),
      .qdeny          (qdeny),
      .qactive        (qactive)
  );

  // RESPONSE LATENCY
  // Each port holds at most two requests. The age of a request counts from its transfer, and
  // the bound ends with its first cycle of rsp_valid, which is its transfer here.
  logic [NUM_PORTS-1:0][1:0] held_count_q;
  age_t [NUM_PORTS-1:0]      oldest_age_q;
  age_t [NUM_PORTS-1:0]      second_age_q;
  logic [NUM_PORTS-1:0]      request_transfer;
  logic [NUM_PORTS-1:0]      response_transfer;

  assign request_transfer  = req_valid & req_ready;
  assign response_transfer = rsp_valid & rsp_ready;

  function automatic age_t older(age_t age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count_q <= '0;
      oldest_age_q <= '0;
      second_age_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        held_count_q[port] <= held_count_q[port] + 2'(request_transfer[port]) -
            2'(response_transfer[port]);
        if (response_transfer[port]) begin
          oldest_age_q[port] <= (held_count_q[port] == 2'd2) ? older(
              second_age_q[port]
          ) : age_t'(1);
          second_age_q[port] <= age_t'(1);
        end else begin
          oldest_age_q[port] <= (held_count_q[port] == 2'd0) ? age_t'(1) : older(
              oldest_age_q[port]
          );
          second_age_q[port] <= (held_count_q[port] == 2'd2) ? older(
              second_age_q[port]
          ) : age_t'(1);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (!response_transfer[port] || (held_count_q[port] != 2'd0));
        assert (!request_transfer[port] || (held_count_q[port] != 2'd2) || response_transfer[port]);
        assert ((held_count_q[port] == 2'd0) || (int'(oldest_age_q[port]) <= RESPONSE_BOUND));
      end
    end
  end

  // FENCE LATENCY
  // The age since acceptance and the age since a walker was last busy both count from
  // zero in the acceptance cycle. No walk starts while a fence runs, so a busy walker holds
  // a walk that was in flight at the transfer.
  logic       [NUM_HARTS-1:0] fence_pending_q;
  fence_age_t [NUM_HARTS-1:0] fence_age_q;
  fence_age_t [NUM_HARTS-1:0] walk_age_q;
  logic       [NUM_HARTS-1:0] form_vaddr_q;
  logic       [NUM_HARTS-1:0] form_asid_q;
  logic                       walker_busy;

  assign walker_busy = |u_top.walker_busy;

  function automatic fence_age_t fence_older(fence_age_t age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_pending_q <= '0;
      fence_age_q     <= '0;
      walk_age_q      <= '0;
      form_vaddr_q    <= '0;
      form_asid_q     <= '0;
    end else begin
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        if (fence_accept[hart]) begin
          fence_pending_q[hart] <= 1'b1;
          fence_age_q[hart]     <= fence_age_t'(1);
          walk_age_q[hart]      <= fence_age_t'(1);
          form_vaddr_q[hart]    <= fence_use_vaddr[hart];
          form_asid_q[hart]     <= fence_use_asid[hart];
        end else begin
          if (fence_done[hart]) fence_pending_q[hart] <= 1'b0;
          fence_age_q[hart] <= fence_older(fence_age_q[hart]);
          walk_age_q[hart]  <= walker_busy ? fence_age_t'(1) : fence_older(walk_age_q[hart]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        if (fence_pending_q[hart] && (int'(walk_age_q[hart]) > AFTER_WALK_BOUND)) begin
          if (form_vaddr_q[hart]) begin
            assert (int'(fence_age_q[hart]) <= VADDR_FENCE_BOUND);
          end else if (form_asid_q[hart]) begin
            assert (int'(fence_age_q[hart]) <= ASID_FENCE_BOUND);
          end else begin
            assert (int'(fence_age_q[hart]) <= GLOBAL_FENCE_BOUND);
          end
        end
      end
    end
  end

  // TAKEN RESULTS
  // A lookup that misses while a walk with an equal key ends, or while its leaf waits for the
  // shared-TLB write, takes that walk's result. The covers show both for port 0.
  if (COVER_TAKE) begin : g_take
    logic take_at_end;
    logic take_held;

    assign take_at_end = u_top.u_miss_tracker.take_now[0] &&
        u_top.u_miss_tracker.lookup_miss[0] && (|u_top.u_miss_tracker.walk_done);
    assign take_held = u_top.u_miss_tracker.take_now[0] &&
        u_top.u_miss_tracker.lookup_miss[0] && (|u_top.u_miss_tracker.walk_held);

    always_comb begin
      if (rst_n) begin
        cover (take_at_end);
        cover (take_held);
      end
    end
  end

  // REACHED TRAFFIC
  // Observers only, so the covers add no assumption of their own. A full walk reads
  // three PTEs from the satp root, counted at the AR channel. A fill from such a walk is matched
  // to its response by port and physical address.
  if (COVER_REACH) begin : g_reach
    localparam int unsigned LATE_STEP = 24;
    localparam int unsigned FULL_WALK_READS = 3;

    logic [5:0]                            step_q = '0;
    logic [NUM_WALKERS-1:0][1:0]           read_count_q;
    logic [NUM_WALKERS-1:0]                full_walk_q;
    logic [NUM_WALKERS-1:0]                full_walk;
    logic [NUM_PORTS-1:0]                  walk_fill;
    logic [NUM_PORTS-1:0]                  full_fill;
    logic [NUM_PORTS-1:0]                  walk_filled_q;
    logic [NUM_PORTS-1:0]                  full_filled_q;
    logic [NUM_PORTS-1:0][PADDR_WIDTH-1:0] filled_paddr_q;
    logic [NUM_PORTS-1:0]                  walk_delivery;
    logic [NUM_PORTS-1:0]                  full_delivery;
    logic [NUM_PORTS-1:0]                  full_delivered_q;
    logic [NUM_HARTS-1:0]                  fence_raced_q;
    logic [NUM_HARTS-1:0]                  raced_done;
    logic                                  late;

    always_ff @(posedge clk) step_q <= (step_q == '1) ? step_q : step_q + 1'b1;

    assign late = int'(step_q) >= LATE_STEP;

    // Reads of each walk
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_count_q <= '0;
        full_walk_q  <= '0;
      end else begin
        for (int walker = 0; walker < NUM_WALKERS; walker++) begin
          if (u_top.u_miss_tracker.walk_start[walker]) begin
            read_count_q[walker] <= '0;
            full_walk_q[walker]  <= 1'b0;
          end else begin
            if (m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) == walker) &&
                (read_count_q[walker] != '1)) begin
              read_count_q[walker] <= read_count_q[walker] + 1'b1;
            end
            if (u_top.u_miss_tracker.walk_done[walker]) begin
              full_walk_q[walker] <= full_walk[walker];
            end
          end
        end
      end
    end

    for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
      assign full_walk[walker] = u_top.u_miss_tracker.walk_done[walker] ?
          (int'(read_count_q[walker]) == FULL_WALK_READS) :
          (u_top.u_miss_tracker.walk_held[walker] && full_walk_q[walker]);
    end

    // Fills from a walk and their responses
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      assign walk_fill[port] = u_top.u_miss_tracker.fill_valid[port] &&
          u_top.u_miss_tracker.g_result[port].from_walk &&
          (u_top.u_miss_tracker.fill_fault[port] == FAULT_NONE);
      assign full_fill[port] = walk_fill[port] &&
          full_walk[u_top.u_miss_tracker.g_result[port].source_walker];

      assign walk_delivery[port] = walk_filled_q[port] && response_transfer[port] &&
          (rsp_fault[port] == 2'(FAULT_NONE)) && (rsp_paddr[port] == filled_paddr_q[port]);
      assign full_delivery[port] = walk_delivery[port] && full_filled_q[port];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          walk_filled_q[port]    <= 1'b0;
          full_filled_q[port]    <= 1'b0;
          full_delivered_q[port] <= 1'b0;
        end else begin
          if (walk_fill[port]) begin
            walk_filled_q[port] <= 1'b1;
            full_filled_q[port] <= full_fill[port];
          end else if (walk_delivery[port]) begin
            walk_filled_q[port] <= 1'b0;
            full_filled_q[port] <= 1'b0;
          end
          if (full_delivery[port]) full_delivered_q[port] <= 1'b1;
        end
        if (walk_fill[port]) filled_paddr_q[port] <= u_top.u_miss_tracker.fill_paddr[port];
      end
    end

    // Fences that wait for a stale walk
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fence_raced_q <= '0;
      end else begin
        for (int hart = 0; hart < NUM_HARTS; hart++) begin
          if (fence_accept[hart]) begin
            fence_raced_q[hart] <= 1'b0;
          end else if (fence_pending_q[hart] && (|u_top.walker_stale)) begin
            fence_raced_q[hart] <= 1'b1;
          end
        end
      end
    end

    assign raced_done = fence_done & fence_raced_q;

    always_comb begin
      if (rst_n) begin
        cover (full_delivery[0]);
        cover (full_delivery[1]);
        cover (full_delivery[2]);
        cover (full_delivery[3]);
        cover ($countones(full_delivered_q | full_delivery) >= 2);
        cover (raced_done[0]);
        cover (raced_done[1]);
        cover (late && (|walk_delivery));
        cover (late && (|full_delivery));
        cover (late && (|raced_done));
      end
    end
  end

endmodule
