// Sv39 translation block for two harts with four ports, shared TLB and walkers.
module bg_tlb_top
  import bg_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES = 8,
    parameter int unsigned STLB_SETS = 128,
    parameter int unsigned STLB_WAYS = 4,
    parameter int unsigned WC_ENTRIES = 16,
    parameter int unsigned NUM_WALKERS = 2
) (
    input logic clk,
    input logic rst_n,

    // REQUEST
    input  logic [NUM_PORTS-1:0]                  req_valid,
    output logic [NUM_PORTS-1:0]                  req_ready,
    input  logic [NUM_PORTS-1:0][VADDR_WIDTH-1:0] req_vaddr,
    input  logic [NUM_PORTS-1:0][            1:0] req_access,
    input  logic [NUM_PORTS-1:0][            1:0] req_priv,
    input  logic [NUM_PORTS-1:0]                  req_sum,
    input  logic [NUM_PORTS-1:0]                  req_mxr,

    // RESPONSE
    output logic [NUM_PORTS-1:0]                  rsp_valid,
    input  logic [NUM_PORTS-1:0]                  rsp_ready,
    output logic [NUM_PORTS-1:0][PADDR_WIDTH-1:0] rsp_paddr,
    output logic [NUM_PORTS-1:0][            1:0] rsp_fault,

    // CONTEXT
    input logic [NUM_HARTS-1:0][SATP_WIDTH-1:0] satp,

    // FENCE
    input  logic [NUM_HARTS-1:0]                  fence_valid,
    output logic [NUM_HARTS-1:0]                  fence_ready,
    input  logic [NUM_HARTS-1:0]                  fence_use_vaddr,
    input  logic [NUM_HARTS-1:0][VADDR_WIDTH-1:0] fence_vaddr,
    input  logic [NUM_HARTS-1:0]                  fence_use_asid,
    input  logic [NUM_HARTS-1:0][ ASID_WIDTH-1:0] fence_asid,
    output logic [NUM_HARTS-1:0]                  fence_done,

    // AXI4 READ
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_arid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic                      m_axi_arlock,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_rid,
    input  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,

    // Q-CHANNEL
    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive
);

  // INTERFACES BETWEEN UNITS
  bg_slot_if slot_bus[NUM_PORTS] ();
  bg_lookup_if lookup_bus ();
  bg_wc_probe_if wc_probe_bus ();
  bg_walk_if walk_bus[NUM_WALKERS] ();
  bg_install_if install_bus[NUM_WALKERS] ();
  bg_axi_rd_if axi_bus[NUM_WALKERS] ();
  bg_inval_if inval_bus ();

  satp_t [NUM_HARTS-1:0] hart_satp;
  logic                  ports_closed;
  logic                  wake_clear;
  logic                  quiescent;
  logic [NUM_PORTS-1:0]  port_empty;
  logic [NUM_PORTS-1:0]  port_fence_hold;
  logic [NUM_WALKERS-1:0] walker_busy;
  logic [NUM_WALKERS-1:0] walker_stale;
  logic                  stlb_busy;
  logic                  fence_idle;

  // Handshake outputs before the reset gate
  logic [NUM_PORTS-1:0]  port_req_ready;
  logic [NUM_PORTS-1:0]  port_rsp_valid;
  logic [NUM_HARTS-1:0]  engine_fence_ready;
  logic [NUM_HARTS-1:0]  engine_fence_done;
  logic                  axi_arvalid;
  logic                  axi_rready;

  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_hart
    assign hart_satp[hart] = satp_t'(satp[hart]);
  end

  // PORTS AND MICRO-TLBS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    bg_port #(
        .UTLB_ENTRIES(UTLB_ENTRIES),
        .PORT_INDEX  (port)
    ) u_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_valid (req_valid[port]),
        .req_ready (port_req_ready[port]),
        .req_vaddr (req_vaddr[port]),
        .req_access(access_e'(req_access[port])),
        .req_priv  (priv_e'(req_priv[port])),
        .req_sum   (req_sum[port]),
        .req_mxr   (req_mxr[port]),
        .rsp_valid (port_rsp_valid[port]),
        .rsp_ready (rsp_ready[port]),
        .rsp_paddr (rsp_paddr[port]),
        .rsp_fault (rsp_fault[port]),
        .satp      (hart_satp[port/2]),
        .closed    (ports_closed),
        .slot      (slot_bus[port]),
        .inval     (inval_bus),
        .empty     (port_empty[port]),
        .fence_hold(port_fence_hold[port])
    );
  end

  // MISS TRACKER
  bg_miss_tracker #(
      .NUM_WALKERS(NUM_WALKERS)
  ) u_miss_tracker (
      .clk     (clk),
      .rst_n   (rst_n),
      .satp    (hart_satp),
      .slot    (slot_bus),
      .lookup  (lookup_bus),
      .wc_probe(wc_probe_bus),
      .walk    (walk_bus),
      .inval   (inval_bus)
  );

  // SHARED TLB
  bg_stlb #(
      .SETS       (STLB_SETS),
      .WAYS       (STLB_WAYS),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_stlb (
      .clk    (clk),
      .rst_n  (rst_n),
      .lookup (lookup_bus),
      .install(install_bus),
      .inval  (inval_bus),
      .busy   (stlb_busy)
  );

  // WALK CACHE
  bg_walk_cache #(
      .ENTRIES    (WC_ENTRIES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_walk_cache (
      .clk    (clk),
      .rst_n  (rst_n),
      .probe  (wc_probe_bus),
      .install(install_bus),
      .inval  (inval_bus)
  );

  // WALKERS
  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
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

    assign walker_busy[walker]  = walk_bus[walker].busy;
    assign walker_stale[walker] = walk_bus[walker].stale;
  end

  // AXI READ PORT
  bg_axi_rd #(
      .NUM_WALKERS(NUM_WALKERS)
  ) u_axi_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .walker       (axi_bus),
      .m_axi_arvalid(axi_arvalid),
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
      .m_axi_rready (axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // ORDERING ENGINE
  bg_fence u_fence (
      .clk            (clk),
      .rst_n          (rst_n),
      .fence_valid    (fence_valid),
      .fence_ready    (engine_fence_ready),
      .fence_use_vaddr(fence_use_vaddr),
      .fence_vaddr    (fence_vaddr),
      .fence_use_asid (fence_use_asid),
      .fence_asid     (fence_asid),
      .fence_done     (engine_fence_done),
      .closed         (ports_closed),
      .hold           (|port_fence_hold),
      .stale_walk     (|walker_stale),
      .wake_clear     (wake_clear),
      .inval          (inval_bus),
      .idle           (fence_idle)
  );

  // RESET GATE
  // The flops behind these outputs take the reset one edge late, so without the gate they would
  // show their old values in the first cycle of reset. The gate keeps every handshake closed in
  // every cycle with rst_n low, which AXI also asks of ARVALID.
  assign req_ready     = port_req_ready & {NUM_PORTS{rst_n}};
  assign rsp_valid     = port_rsp_valid & {NUM_PORTS{rst_n}};
  assign fence_ready   = engine_fence_ready & {NUM_HARTS{rst_n}};
  assign fence_done    = engine_fence_done & {NUM_HARTS{rst_n}};
  assign m_axi_arvalid = axi_arvalid && rst_n;
  assign m_axi_rready  = axi_rready && rst_n;

  // Q-CHANNEL
  assign quiescent = (&port_empty) && !(|walker_busy) && !stlb_busy && fence_idle &&
      !(|req_valid) && !(|fence_valid);

  bg_qchannel u_qchannel (
      .clk       (clk),
      .rst_n     (rst_n),
      .qreq_n    (qreq_n),
      .qaccept_n (qaccept_n),
      .qdeny     (qdeny),
      .qactive   (qactive),
      .quiescent (quiescent),
      .activity  ((|req_valid) || (|fence_valid)),
      .closed    (ports_closed),
      .wake_clear(wake_clear)
  );

endmodule
