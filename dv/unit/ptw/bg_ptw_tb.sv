// Walkers and the AXI read port with flat ports for the unit testbench.
module bg_ptw_tb
  import bg_pkg::*;
#(
    parameter int unsigned NUM_WALKERS = 2
) (
    input logic clk,
    input logic rst_n,

    // WALK
    input  logic [NUM_WALKERS-1:0]                    walk_start,
    input  logic [NUM_WALKERS-1:0][    VPN_WIDTH-1:0] walk_vpn,
    input  logic [NUM_WALKERS-1:0][   ASID_WIDTH-1:0] walk_asid,
    input  logic [NUM_WALKERS-1:0][  LEVEL_WIDTH-1:0] walk_level,
    input  logic [NUM_WALKERS-1:0][    PPN_WIDTH-1:0] walk_ppn,
    input  logic [NUM_WALKERS-1:0]                    walk_is_global,
    input  logic [NUM_WALKERS-1:0][    NUM_HARTS-1:0] walk_install_harts,
    output logic [NUM_WALKERS-1:0]                    walk_busy,
    output logic [NUM_WALKERS-1:0]                    walk_stale,
    output logic [NUM_WALKERS-1:0]                    walk_done,
    output logic [NUM_WALKERS-1:0]                    walk_held,
    output logic [NUM_WALKERS-1:0][              1:0] walk_fault,
    output logic [NUM_WALKERS-1:0][$bits(leaf_t)-1:0] walk_leaf,
    output logic [NUM_WALKERS-1:0]                    walker_clock_enable,
    output logic [NUM_WALKERS-1:0]                    walker_ar_valid,
    output logic [NUM_WALKERS-1:0]                    walker_ar_ready,

    // INSTALL
    output logic [NUM_WALKERS-1:0]                        stlb_valid,
    input  logic [NUM_WALKERS-1:0]                        stlb_ready,
    output logic [NUM_WALKERS-1:0][    $bits(leaf_t)-1:0] stlb_leaf,
    output logic [NUM_WALKERS-1:0][        NUM_HARTS-1:0] stlb_harts,
    output logic [NUM_WALKERS-1:0]                        wc_valid,
    output logic [NUM_WALKERS-1:0][$bits(wc_entry_t)-1:0] wc_entry,
    output logic [NUM_WALKERS-1:0][        NUM_HARTS-1:0] wc_harts,

    // FENCE
    input logic [NUM_HARTS-1:0] fence_accept,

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
    input  logic                      m_axi_rlast
);

  bg_walk_if walk_bus[NUM_WALKERS] ();
  bg_install_if install_bus[NUM_WALKERS] ();
  bg_axi_rd_if axi_bus[NUM_WALKERS] ();
  bg_inval_if inval_bus ();

  // FENCE OPERANDS
  assign inval_bus.accept    = fence_accept;
  assign inval_bus.use_vaddr = '0;
  assign inval_bus.use_asid  = '0;
  assign inval_bus.vpn       = '0;
  assign inval_bus.asid      = '0;
  assign inval_bus.epoch     = '0;
  assign inval_bus.running   = 1'b0;
  assign inval_bus.clear_all = 1'b0;

  // WALKERS
  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
    assign walk_bus[walker].start         = walk_start[walker];
    assign walk_bus[walker].vpn           = walk_vpn[walker];
    assign walk_bus[walker].asid          = walk_asid[walker];
    assign walk_bus[walker].level         = walk_level[walker];
    assign walk_bus[walker].ppn           = walk_ppn[walker];
    assign walk_bus[walker].is_global     = walk_is_global[walker];
    assign walk_bus[walker].install_harts = walk_install_harts[walker];
    assign walk_busy[walker]              = walk_bus[walker].busy;
    assign walk_stale[walker]             = walk_bus[walker].stale;
    assign walk_done[walker]              = walk_bus[walker].done;
    assign walk_held[walker]              = walk_bus[walker].held;
    assign walk_fault[walker]             = walk_bus[walker].fault;
    assign walk_leaf[walker]              = walk_bus[walker].leaf;

    assign stlb_valid[walker]             = install_bus[walker].stlb_valid;
    assign install_bus[walker].stlb_ready = stlb_ready[walker];
    assign stlb_leaf[walker]              = install_bus[walker].stlb_leaf;
    assign stlb_harts[walker]             = install_bus[walker].stlb_harts;
    assign wc_valid[walker]               = install_bus[walker].wc_valid;
    assign wc_entry[walker]               = install_bus[walker].wc_entry;
    assign wc_harts[walker]               = install_bus[walker].wc_harts;

    assign walker_clock_enable[walker]    = u_ptw.clock_enable;
    assign walker_ar_valid[walker]        = axi_bus[walker].ar_valid;
    assign walker_ar_ready[walker]        = axi_bus[walker].ar_ready;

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

  // AXI READ PORT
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

endmodule
