// Walkers, walk cache and AXI read port with a free miss tracker, fences and memory.
module bg_walk_formal
  import bg_pkg::*;
#(
    parameter int unsigned NUM_WALKERS    = 2,
    parameter int unsigned WC_ENTRIES     = 4,
    parameter bit          CHECK_BOUNDS   = 1'b0,
    parameter int unsigned ADDRESS_BOUND  = 0,
    parameter int unsigned MEMORY_LATENCY = 2,
    parameter int unsigned INSTALL_BOUND  = 4,
    parameter int unsigned WALK_BOUND     = 16,
    parameter int unsigned RELEASE_BOUND  = 8
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [     NUM_WALKERS-1:0]                 start,
    input logic [       VPN_WIDTH-1:0]                 start_vpn,
    input logic [      ASID_WIDTH-1:0]                 start_asid,
    input logic [HART_INDEX_WIDTH-1:0]                 start_hart,
    input logic [       PPN_WIDTH-1:0]                 root_ppn,
    input logic [     NUM_WALKERS-1:0][ NUM_HARTS-1:0] install_harts,
    input logic [     NUM_WALKERS-1:0]                 stlb_ready,
    input logic [       NUM_HARTS-1:0]                 accept,
    input logic [       NUM_HARTS-1:0]                 use_vaddr,
    input logic [       NUM_HARTS-1:0]                 use_asid,
    input logic [       NUM_HARTS-1:0][ VPN_WIDTH-1:0] fence_vpn,
    input logic [       NUM_HARTS-1:0][ASID_WIDTH-1:0] fence_asid,
    input logic                                        clear_all,
    input logic                                        m_axi_arready,
    input logic                                        m_axi_rvalid,
    input logic [    AXI_ID_WIDTH-1:0]                 m_axi_rid,
    input logic [  AXI_DATA_WIDTH-1:0]                 m_axi_rdata,
    input logic [                 1:0]                 m_axi_rresp,
    input logic                                        m_axi_rlast
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_WIDTH;
  localparam logic [LEVEL_WIDTH-1:0] ROOT_LEVEL = 2'd2;

  bg_wc_probe_if probe_bus ();
  bg_walk_if walk_bus[NUM_WALKERS] ();
  bg_install_if install_bus[NUM_WALKERS] ();
  bg_axi_rd_if axi_bus[NUM_WALKERS] ();
  bg_inval_if inval_bus ();

  logic                      m_axi_arvalid;
  logic [  AXI_ID_WIDTH-1:0] m_axi_arid;
  logic [AXI_ADDR_WIDTH-1:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic                      m_axi_arlock;
  logic [               3:0] m_axi_arcache;
  logic [               2:0] m_axi_arprot;
  logic                      m_axi_rready;
  logic [   NUM_WALKERS-1:0] walker_busy;
  logic [       NUM_IDS-1:0] memory_outstanding_q;

  // RESET IN THE FIRST CYCLE
  logic                      initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  always_comb begin
    if (!initialized_q) assume (!rst_n);
  end

  // MISS TRACKER SIDE
  // One walk starts per cycle, on an idle walker and outside a fence acceptance, from the
  // walk-cache probe made in the same cycle.
  always_comb begin
    assume ((start & (start - 1'b1)) == '0);
    assume ((start & walker_busy) == '0);
    if (|accept) assume (start == '0);
  end

  assign probe_bus.valid = |start;
  assign probe_bus.vpn   = start_vpn;
  assign probe_bus.asid  = start_asid;
  assign probe_bus.hart  = start_hart;

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
    assign walk_bus[walker].start         = start[walker];
    assign walk_bus[walker].vpn           = start_vpn;
    assign walk_bus[walker].asid          = start_asid;
    assign walk_bus[walker].level         = probe_bus.hit ? probe_bus.start_level : ROOT_LEVEL;
    assign walk_bus[walker].ppn           = probe_bus.hit ? probe_bus.start_ppn : root_ppn;
    assign walk_bus[walker].is_global     = probe_bus.hit && probe_bus.start_global;
    assign walk_bus[walker].install_harts = install_harts[walker];
    assign install_bus[walker].stlb_ready = stlb_ready[walker];
    assign walker_busy[walker]            = walk_bus[walker].busy;

    bg_ptw #(
        .WALKER_INDEX(walker)
    ) u_ptw (
        .clk    (clk),
        .rst_n  (rst_n),
        .walk   (walk_bus[walker]),
        .install(install_bus[walker]),
        .axi    (axi_bus[walker]),
        .inval  (inval_bus)
    );
  end

  // FENCES
  assign inval_bus.accept    = accept;
  assign inval_bus.use_vaddr = use_vaddr;
  assign inval_bus.use_asid  = use_asid;
  assign inval_bus.vpn       = fence_vpn;
  assign inval_bus.asid      = fence_asid;
  assign inval_bus.epoch     = '0;
  assign inval_bus.running   = 1'b0;
  assign inval_bus.clear_all = clear_all;
  assign inval_bus.stlb_done = '0;

  // MEMORY
  // R beats come only for an ID with a read on the bus, each one last.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      memory_outstanding_q <= '0;
    end else begin
      for (int unsigned id = 0; id < NUM_IDS; id++) begin
        if (m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) == id)) begin
          memory_outstanding_q[id] <= 1'b1;
        end else if (m_axi_rvalid && (int'(m_axi_rid) == id)) begin
          memory_outstanding_q[id] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (m_axi_rvalid) assume (memory_outstanding_q[m_axi_rid] && m_axi_rlast);
  end

  // INDUCTION HELPERS
  // A walker's read is in the AR register or at the memory, never both, for as long as the
  // walker counts it outstanding.
  logic [NUM_WALKERS-1:0] walker_reading;

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_reading
    assign walker_reading[walker] = g_walker[walker].u_ptw.state_q.read_outstanding;
  end

  always_comb begin
    if (rst_n) begin
      assert (u_axi_rd.u_axi_rd_checker.issued_q == NUM_IDS'(walker_reading));
      assert (u_axi_rd.u_axi_rd_checker.outstanding_q == memory_outstanding_q);
      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        assert (walker_reading[walker] == (memory_outstanding_q[walker] ||
                (m_axi_arvalid && (int'(m_axi_arid) == walker))));
        assert (!(memory_outstanding_q[walker] && m_axi_arvalid && (int'(m_axi_arid) == walker)));
      end
    end
  end

  // UNITS
  bg_walk_cache #(
      .ENTRIES    (WC_ENTRIES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_walk_cache (
      .clk    (clk),
      .rst_n  (rst_n),
      .probe  (probe_bus),
      .install(install_bus),
      .inval  (inval_bus)
  );

  bg_axi_rd #(
      .NUM_WALKERS(NUM_WALKERS)
  ) u_axi_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .walker       (axi_bus),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // WALK BOUNDS
  // ARREADY comes within ADDRESS_BOUND cycles of ARVALID, the R beat of a read within
  // MEMORY_LATENCY cycles of its AR transfer, and the shared TLB takes an install within
  // INSTALL_BOUND cycles. A walk then delivers its leaf at most WALK_BOUND + 1 cycles after its
  // start unless a fence overtakes it, and the walker stays busy for at most RELEASE_BOUND + 1
  // cycles after the leaf or after the last acceptance. Both counts restart at every acceptance.
  if (CHECK_BOUNDS) begin : g_bounds
    localparam int unsigned AGE_WIDTH = $clog2(WALK_BOUND + RELEASE_BOUND + 2);

    typedef logic [AGE_WIDTH-1:0] age_t;

    logic                   accept_any;
    age_t                   address_wait_q;
    logic [    NUM_IDS-1:0] read_waiting_q;
    age_t [    NUM_IDS-1:0] read_age_q;
    age_t [NUM_WALKERS-1:0] install_wait_q;
    logic [NUM_WALKERS-1:0] walking_q;  // started, leaf not yet delivered
    age_t [NUM_WALKERS-1:0] phase_wait_q;

    assign accept_any = |accept;

    function automatic age_t older(age_t age);
      return (age == '1) ? age : age + 1'b1;
    endfunction

    // Memory
    always_ff @(posedge clk) begin
      if (!rst_n || !m_axi_arvalid || m_axi_arready) address_wait_q <= '0;
      else address_wait_q <= older(address_wait_q);

      for (int id = 0; id < NUM_IDS; id++) begin
        if (!rst_n) begin
          read_waiting_q[id] <= 1'b0;
          read_age_q[id]     <= '0;
        end else if (m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) == id)) begin
          read_waiting_q[id] <= 1'b1;
          read_age_q[id]     <= '0;
        end else if (m_axi_rvalid && (int'(m_axi_rid) == id)) begin
          read_waiting_q[id] <= 1'b0;
        end else if (read_waiting_q[id]) begin
          read_age_q[id] <= older(read_age_q[id]);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        if (m_axi_arvalid && (int'(address_wait_q) >= ADDRESS_BOUND)) assume (m_axi_arready);
        for (int id = 0; id < NUM_IDS; id++) begin
          if (read_waiting_q[id] && (int'(read_age_q[id]) + 1 >= MEMORY_LATENCY)) begin
            assume (m_axi_rvalid && (int'(m_axi_rid) == id));
          end
        end
      end
    end

    // Shared TLB
    for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_install
      always_ff @(posedge clk) begin
        if (!rst_n || !install_bus[walker].stlb_valid || stlb_ready[walker] || accept_any) begin
          install_wait_q[walker] <= '0;
        end else begin
          install_wait_q[walker] <= older(install_wait_q[walker]);
        end
      end

      always_comb begin
        if (rst_n && install_bus[walker].stlb_valid &&
            (int'(install_wait_q[walker]) >= INSTALL_BOUND)) begin
          assume (stlb_ready[walker]);
        end
      end
    end

    // Walk phases, counted as the miss tracker harness counts them
    for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_phase
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          walking_q[walker] <= 1'b0;
        end else if (start[walker]) begin
          walking_q[walker] <= 1'b1;
        end else if (accept_any || walk_bus[walker].done) begin
          walking_q[walker] <= 1'b0;
        end

        if (!rst_n || !walker_busy[walker] || accept_any ||
            (walking_q[walker] && walk_bus[walker].done)) begin
          phase_wait_q[walker] <= '0;
        end else begin
          phase_wait_q[walker] <= older(phase_wait_q[walker]);
        end
      end

      always_comb begin
        if (rst_n) begin
          bound_walking_busy : assert (!walking_q[walker] || walker_busy[walker]);
          bound_walking_live : assert (!walking_q[walker] || !walk_bus[walker].stale);
          bound_done_walking : assert (!walk_bus[walker].done || walking_q[walker]);
          if (walking_q[walker]) begin
            bound_walk : assert (int'(phase_wait_q[walker]) <= WALK_BOUND);
          end else if (walker_busy[walker]) begin
            bound_release : assert (int'(phase_wait_q[walker]) <= RELEASE_BOUND);
          end
        end
      end
    end
  end

endmodule
