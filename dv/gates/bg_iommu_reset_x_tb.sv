// Starts the synthesized IOMMU netlist from X and checks its control outputs around reset.
`timescale 1ns / 1ps

module bg_iommu_reset_x_tb;

  localparam int NUM_DEVICES = 2;
  localparam int ID_WIDTH = 4;
  localparam int VADDR_WIDTH = 39;
  localparam int PADDR_WIDTH = 56;
  localparam int DATA_WIDTH = 64;
  localparam int RESET_CYCLES = 4;
  localparam int STOPPED_CYCLES = 16;
  localparam int PRESENT_CYCLES = 4;
  localparam int RUN_CYCLES = 64;
  localparam int READY_WITHIN = 5;  // address and register ready after reset, qreq_n high
  localparam real HALF_PERIOD = 1.5;
  localparam real DRIVE_DELAY = 0.2;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [11:0] REG_STATUS = 12'h000;

  logic clk;
  logic rst_n;

  // REGISTER PORT
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;

  // UPSTREAM, ONE PER DEVICE
  logic [NUM_DEVICES-1:0] s_arvalid;
  wire [NUM_DEVICES-1:0] s_arready;
  logic [ID_WIDTH-1:0] s_arid[NUM_DEVICES];
  logic [VADDR_WIDTH-1:0] s_araddr[NUM_DEVICES];
  logic [7:0] s_arlen[NUM_DEVICES];
  logic [2:0] s_arsize[NUM_DEVICES];
  logic [1:0] s_arburst[NUM_DEVICES];
  logic [NUM_DEVICES-1:0] s_arlock;
  logic [3:0] s_arcache[NUM_DEVICES];
  logic [2:0] s_arprot[NUM_DEVICES];
  logic [3:0] s_arqos[NUM_DEVICES];
  logic [NUM_DEVICES-1:0] s_awvalid;
  wire [NUM_DEVICES-1:0] s_awready;
  logic [ID_WIDTH-1:0] s_awid[NUM_DEVICES];
  logic [VADDR_WIDTH-1:0] s_awaddr[NUM_DEVICES];
  logic [7:0] s_awlen[NUM_DEVICES];
  logic [2:0] s_awsize[NUM_DEVICES];
  logic [1:0] s_awburst[NUM_DEVICES];
  logic [NUM_DEVICES-1:0] s_awlock;
  logic [3:0] s_awcache[NUM_DEVICES];
  logic [2:0] s_awprot[NUM_DEVICES];
  logic [3:0] s_awqos[NUM_DEVICES];
  logic [NUM_DEVICES-1:0] s_wvalid;
  wire [NUM_DEVICES-1:0] s_wready;
  logic [DATA_WIDTH-1:0] s_wdata[NUM_DEVICES];
  logic [7:0] s_wstrb[NUM_DEVICES];
  logic [NUM_DEVICES-1:0] s_wlast;
  wire [NUM_DEVICES-1:0] s_bvalid;
  logic [NUM_DEVICES-1:0] s_bready;
  wire [ID_WIDTH-1:0] s_bid[NUM_DEVICES];
  wire [1:0] s_bresp[NUM_DEVICES];
  wire [NUM_DEVICES-1:0] s_rvalid;
  logic [NUM_DEVICES-1:0] s_rready;
  wire [ID_WIDTH-1:0] s_rid[NUM_DEVICES];
  wire [DATA_WIDTH-1:0] s_rdata[NUM_DEVICES];
  wire [1:0] s_rresp[NUM_DEVICES];
  wire [NUM_DEVICES-1:0] s_rlast;

  // DOWNSTREAM, ONE PER DEVICE
  wire [NUM_DEVICES-1:0] m_arvalid;
  logic [NUM_DEVICES-1:0] m_arready;
  wire [ID_WIDTH-1:0] m_arid[NUM_DEVICES];
  wire [PADDR_WIDTH-1:0] m_araddr[NUM_DEVICES];
  wire [7:0] m_arlen[NUM_DEVICES];
  wire [2:0] m_arsize[NUM_DEVICES];
  wire [1:0] m_arburst[NUM_DEVICES];
  wire [NUM_DEVICES-1:0] m_arlock;
  wire [3:0] m_arcache[NUM_DEVICES];
  wire [2:0] m_arprot[NUM_DEVICES];
  wire [3:0] m_arqos[NUM_DEVICES];
  wire [NUM_DEVICES-1:0] m_awvalid;
  logic [NUM_DEVICES-1:0] m_awready;
  wire [ID_WIDTH-1:0] m_awid[NUM_DEVICES];
  wire [PADDR_WIDTH-1:0] m_awaddr[NUM_DEVICES];
  wire [7:0] m_awlen[NUM_DEVICES];
  wire [2:0] m_awsize[NUM_DEVICES];
  wire [1:0] m_awburst[NUM_DEVICES];
  wire [NUM_DEVICES-1:0] m_awlock;
  wire [3:0] m_awcache[NUM_DEVICES];
  wire [2:0] m_awprot[NUM_DEVICES];
  wire [3:0] m_awqos[NUM_DEVICES];
  wire [NUM_DEVICES-1:0] m_wvalid;
  logic [NUM_DEVICES-1:0] m_wready;
  wire [DATA_WIDTH-1:0] m_wdata[NUM_DEVICES];
  wire [7:0] m_wstrb[NUM_DEVICES];
  wire [NUM_DEVICES-1:0] m_wlast;
  logic [NUM_DEVICES-1:0] m_bvalid;
  wire [NUM_DEVICES-1:0] m_bready;
  logic [ID_WIDTH-1:0] m_bid[NUM_DEVICES];
  logic [1:0] m_bresp[NUM_DEVICES];
  logic [NUM_DEVICES-1:0] m_rvalid;
  wire [NUM_DEVICES-1:0] m_rready;
  logic [ID_WIDTH-1:0] m_rid[NUM_DEVICES];
  logic [DATA_WIDTH-1:0] m_rdata[NUM_DEVICES];
  logic [1:0] m_rresp[NUM_DEVICES];
  logic [NUM_DEVICES-1:0] m_rlast;

  // PTE READS
  wire pte_axi_arvalid;
  logic pte_axi_arready;
  wire pte_axi_arid;
  wire [PADDR_WIDTH-1:0] pte_axi_araddr;
  wire [7:0] pte_axi_arlen;
  wire [2:0] pte_axi_arsize;
  wire [1:0] pte_axi_arburst;
  wire pte_axi_arlock;
  wire [3:0] pte_axi_arcache;
  wire [2:0] pte_axi_arprot;
  logic pte_axi_rvalid;
  wire pte_axi_rready;
  logic pte_axi_rid;
  logic [DATA_WIDTH-1:0] pte_axi_rdata;
  logic [1:0] pte_axi_rresp;
  logic pte_axi_rlast;

  // Q-CHANNEL
  logic qreq_n;
  wire qaccept_n;
  wire qdeny;
  wire qactive;

  // BENCH STATE
  int errors = 0;
  logic qreq_low;  // reset ends with qreq_n low (+qreq_low)
  int ar_taken[NUM_DEVICES];  // cycle of each handshake, -1 before
  int aw_taken[NUM_DEVICES];
  int w_taken[NUM_DEVICES];
  int r_taken[NUM_DEVICES];
  int b_taken[NUM_DEVICES];
  int apb_taken;
  int handshakes;

  bg_iommu_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq            (irq),
      .s0_axi_arvalid (s_arvalid[0]),
      .s0_axi_arready (s_arready[0]),
      .s0_axi_arid    (s_arid[0]),
      .s0_axi_araddr  (s_araddr[0]),
      .s0_axi_arlen   (s_arlen[0]),
      .s0_axi_arsize  (s_arsize[0]),
      .s0_axi_arburst (s_arburst[0]),
      .s0_axi_arlock  (s_arlock[0]),
      .s0_axi_arcache (s_arcache[0]),
      .s0_axi_arprot  (s_arprot[0]),
      .s0_axi_arqos   (s_arqos[0]),
      .s0_axi_awvalid (s_awvalid[0]),
      .s0_axi_awready (s_awready[0]),
      .s0_axi_awid    (s_awid[0]),
      .s0_axi_awaddr  (s_awaddr[0]),
      .s0_axi_awlen   (s_awlen[0]),
      .s0_axi_awsize  (s_awsize[0]),
      .s0_axi_awburst (s_awburst[0]),
      .s0_axi_awlock  (s_awlock[0]),
      .s0_axi_awcache (s_awcache[0]),
      .s0_axi_awprot  (s_awprot[0]),
      .s0_axi_awqos   (s_awqos[0]),
      .s0_axi_wvalid  (s_wvalid[0]),
      .s0_axi_wready  (s_wready[0]),
      .s0_axi_wdata   (s_wdata[0]),
      .s0_axi_wstrb   (s_wstrb[0]),
      .s0_axi_wlast   (s_wlast[0]),
      .s0_axi_bvalid  (s_bvalid[0]),
      .s0_axi_bready  (s_bready[0]),
      .s0_axi_bid     (s_bid[0]),
      .s0_axi_bresp   (s_bresp[0]),
      .s0_axi_rvalid  (s_rvalid[0]),
      .s0_axi_rready  (s_rready[0]),
      .s0_axi_rid     (s_rid[0]),
      .s0_axi_rdata   (s_rdata[0]),
      .s0_axi_rresp   (s_rresp[0]),
      .s0_axi_rlast   (s_rlast[0]),
      .m0_axi_arvalid (m_arvalid[0]),
      .m0_axi_arready (m_arready[0]),
      .m0_axi_arid    (m_arid[0]),
      .m0_axi_araddr  (m_araddr[0]),
      .m0_axi_arlen   (m_arlen[0]),
      .m0_axi_arsize  (m_arsize[0]),
      .m0_axi_arburst (m_arburst[0]),
      .m0_axi_arlock  (m_arlock[0]),
      .m0_axi_arcache (m_arcache[0]),
      .m0_axi_arprot  (m_arprot[0]),
      .m0_axi_arqos   (m_arqos[0]),
      .m0_axi_awvalid (m_awvalid[0]),
      .m0_axi_awready (m_awready[0]),
      .m0_axi_awid    (m_awid[0]),
      .m0_axi_awaddr  (m_awaddr[0]),
      .m0_axi_awlen   (m_awlen[0]),
      .m0_axi_awsize  (m_awsize[0]),
      .m0_axi_awburst (m_awburst[0]),
      .m0_axi_awlock  (m_awlock[0]),
      .m0_axi_awcache (m_awcache[0]),
      .m0_axi_awprot  (m_awprot[0]),
      .m0_axi_awqos   (m_awqos[0]),
      .m0_axi_wvalid  (m_wvalid[0]),
      .m0_axi_wready  (m_wready[0]),
      .m0_axi_wdata   (m_wdata[0]),
      .m0_axi_wstrb   (m_wstrb[0]),
      .m0_axi_wlast   (m_wlast[0]),
      .m0_axi_bvalid  (m_bvalid[0]),
      .m0_axi_bready  (m_bready[0]),
      .m0_axi_bid     (m_bid[0]),
      .m0_axi_bresp   (m_bresp[0]),
      .m0_axi_rvalid  (m_rvalid[0]),
      .m0_axi_rready  (m_rready[0]),
      .m0_axi_rid     (m_rid[0]),
      .m0_axi_rdata   (m_rdata[0]),
      .m0_axi_rresp   (m_rresp[0]),
      .m0_axi_rlast   (m_rlast[0]),
      .s1_axi_arvalid (s_arvalid[1]),
      .s1_axi_arready (s_arready[1]),
      .s1_axi_arid    (s_arid[1]),
      .s1_axi_araddr  (s_araddr[1]),
      .s1_axi_arlen   (s_arlen[1]),
      .s1_axi_arsize  (s_arsize[1]),
      .s1_axi_arburst (s_arburst[1]),
      .s1_axi_arlock  (s_arlock[1]),
      .s1_axi_arcache (s_arcache[1]),
      .s1_axi_arprot  (s_arprot[1]),
      .s1_axi_arqos   (s_arqos[1]),
      .s1_axi_awvalid (s_awvalid[1]),
      .s1_axi_awready (s_awready[1]),
      .s1_axi_awid    (s_awid[1]),
      .s1_axi_awaddr  (s_awaddr[1]),
      .s1_axi_awlen   (s_awlen[1]),
      .s1_axi_awsize  (s_awsize[1]),
      .s1_axi_awburst (s_awburst[1]),
      .s1_axi_awlock  (s_awlock[1]),
      .s1_axi_awcache (s_awcache[1]),
      .s1_axi_awprot  (s_awprot[1]),
      .s1_axi_awqos   (s_awqos[1]),
      .s1_axi_wvalid  (s_wvalid[1]),
      .s1_axi_wready  (s_wready[1]),
      .s1_axi_wdata   (s_wdata[1]),
      .s1_axi_wstrb   (s_wstrb[1]),
      .s1_axi_wlast   (s_wlast[1]),
      .s1_axi_bvalid  (s_bvalid[1]),
      .s1_axi_bready  (s_bready[1]),
      .s1_axi_bid     (s_bid[1]),
      .s1_axi_bresp   (s_bresp[1]),
      .s1_axi_rvalid  (s_rvalid[1]),
      .s1_axi_rready  (s_rready[1]),
      .s1_axi_rid     (s_rid[1]),
      .s1_axi_rdata   (s_rdata[1]),
      .s1_axi_rresp   (s_rresp[1]),
      .s1_axi_rlast   (s_rlast[1]),
      .m1_axi_arvalid (m_arvalid[1]),
      .m1_axi_arready (m_arready[1]),
      .m1_axi_arid    (m_arid[1]),
      .m1_axi_araddr  (m_araddr[1]),
      .m1_axi_arlen   (m_arlen[1]),
      .m1_axi_arsize  (m_arsize[1]),
      .m1_axi_arburst (m_arburst[1]),
      .m1_axi_arlock  (m_arlock[1]),
      .m1_axi_arcache (m_arcache[1]),
      .m1_axi_arprot  (m_arprot[1]),
      .m1_axi_arqos   (m_arqos[1]),
      .m1_axi_awvalid (m_awvalid[1]),
      .m1_axi_awready (m_awready[1]),
      .m1_axi_awid    (m_awid[1]),
      .m1_axi_awaddr  (m_awaddr[1]),
      .m1_axi_awlen   (m_awlen[1]),
      .m1_axi_awsize  (m_awsize[1]),
      .m1_axi_awburst (m_awburst[1]),
      .m1_axi_awlock  (m_awlock[1]),
      .m1_axi_awcache (m_awcache[1]),
      .m1_axi_awprot  (m_awprot[1]),
      .m1_axi_awqos   (m_awqos[1]),
      .m1_axi_wvalid  (m_wvalid[1]),
      .m1_axi_wready  (m_wready[1]),
      .m1_axi_wdata   (m_wdata[1]),
      .m1_axi_wstrb   (m_wstrb[1]),
      .m1_axi_wlast   (m_wlast[1]),
      .m1_axi_bvalid  (m_bvalid[1]),
      .m1_axi_bready  (m_bready[1]),
      .m1_axi_bid     (m_bid[1]),
      .m1_axi_bresp   (m_bresp[1]),
      .m1_axi_rvalid  (m_rvalid[1]),
      .m1_axi_rready  (m_rready[1]),
      .m1_axi_rid     (m_rid[1]),
      .m1_axi_rdata   (m_rdata[1]),
      .m1_axi_rresp   (m_rresp[1]),
      .m1_axi_rlast   (m_rlast[1]),
      .pte_axi_arvalid(pte_axi_arvalid),
      .pte_axi_arready(pte_axi_arready),
      .pte_axi_arid   (pte_axi_arid),
      .pte_axi_araddr (pte_axi_araddr),
      .pte_axi_arlen  (pte_axi_arlen),
      .pte_axi_arsize (pte_axi_arsize),
      .pte_axi_arburst(pte_axi_arburst),
      .pte_axi_arlock (pte_axi_arlock),
      .pte_axi_arcache(pte_axi_arcache),
      .pte_axi_arprot (pte_axi_arprot),
      .pte_axi_rvalid (pte_axi_rvalid),
      .pte_axi_rready (pte_axi_rready),
      .pte_axi_rid    (pte_axi_rid),
      .pte_axi_rdata  (pte_axi_rdata),
      .pte_axi_rresp  (pte_axi_rresp),
      .pte_axi_rlast  (pte_axi_rlast),
      .qreq_n         (qreq_n),
      .qaccept_n      (qaccept_n),
      .qdeny          (qdeny),
      .qactive        (qactive)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // CONTROL OUTPUT CHECK
  // Icarus 13 finds a concatenation unknown in $isunknown even when every bit is known, so each
  // signal is checked on its own.
  function automatic string unknown(input string name, input logic [1:0] value);
    string text;

    text = "";
    if ($isunknown(value)) text = {" ", name};
    return text;
  endfunction

  task automatic check_known(input string phase, input int cycle);
    string names;

    names = {
      unknown("pready", pready),
      unknown("pslverr", pslverr),
      unknown("irq", irq),
      unknown("qaccept_n", qaccept_n),
      unknown("qdeny", qdeny),
      unknown("qactive", qactive),
      unknown("pte_axi_arvalid", pte_axi_arvalid),
      unknown("pte_axi_rready", pte_axi_rready)
    };
    for (int device = 0; device < NUM_DEVICES; device++) begin
      names = {
        names,
        unknown($sformatf("s%0d_axi_arready", device), s_arready[device]),
        unknown($sformatf("s%0d_axi_awready", device), s_awready[device]),
        unknown($sformatf("s%0d_axi_wready", device), s_wready[device]),
        unknown($sformatf("s%0d_axi_rvalid", device), s_rvalid[device]),
        unknown($sformatf("s%0d_axi_bvalid", device), s_bvalid[device]),
        unknown($sformatf("m%0d_axi_arvalid", device), m_arvalid[device]),
        unknown($sformatf("m%0d_axi_awvalid", device), m_awvalid[device]),
        unknown($sformatf("m%0d_axi_wvalid", device), m_wvalid[device]),
        unknown($sformatf("m%0d_axi_rready", device), m_rready[device]),
        unknown($sformatf("m%0d_axi_bready", device), m_bready[device])
      };
    end
    if (names != "") begin
      errors++;
      $display("BG_GATES unknown %s cycle %0d:%s", phase, cycle, names);
    end
  endtask

  // PAYLOAD UNDER VALID
  // RLAST, RRESP, BRESP and WLAST come from register-slice payload flops without reset, as the
  // data does, so they count as payload. They must be known whenever their valid is high.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int device = 0; device < NUM_DEVICES; device++) begin
        if (s_rvalid[device] === 1'b1 && ($isunknown(s_rlast[device]) ||
                                          $isunknown(s_rresp[device]))) begin
          errors++;
          $display("BG_GATES unknown R payload under RVALID, device %0d", device);
        end
        if (s_bvalid[device] === 1'b1 && $isunknown(s_bresp[device])) begin
          errors++;
          $display("BG_GATES unknown BRESP under BVALID, device %0d", device);
        end
        if (m_wvalid[device] === 1'b1 && $isunknown(m_wlast[device])) begin
          errors++;
          $display("BG_GATES unknown WLAST under WVALID, device %0d", device);
        end
      end
    end
  end

  // HANDSHAKE OUTPUTS IN RESET
  task automatic check_in_reset(input string phase, input int cycle);
    string names;

    names = "";
    if (pready !== 1'b0) names = {names, " pready"};
    if (pte_axi_arvalid !== 1'b0) names = {names, " pte_axi_arvalid"};
    if (pte_axi_rready !== 1'b0) names = {names, " pte_axi_rready"};
    if (s_arready !== '0) names = {names, " s_arready"};
    if (s_awready !== '0) names = {names, " s_awready"};
    if (s_wready !== '0) names = {names, " s_wready"};
    if (s_rvalid !== '0) names = {names, " s_rvalid"};
    if (s_bvalid !== '0) names = {names, " s_bvalid"};
    if (m_arvalid !== '0) names = {names, " m_arvalid"};
    if (m_awvalid !== '0) names = {names, " m_awvalid"};
    if (m_wvalid !== '0) names = {names, " m_wvalid"};
    if (m_rready !== '0) names = {names, " m_rready"};
    if (m_bready !== '0) names = {names, " m_bready"};
    if (names != "") begin
      errors++;
      $display("BG_GATES handshake output high %s cycle %0d:%s", phase, cycle, names);
    end
  endtask

  // STOPPED STATE CHECK
  task automatic check_stopped(input int cycle, input logic presented);
    string names;

    names = "";
    if (s_arready !== '0) names = {names, " s_arready"};
    if (s_awready !== '0) names = {names, " s_awready"};
    if (s_wready !== '0) names = {names, " s_wready"};
    if (s_rvalid !== '0) names = {names, " s_rvalid"};
    if (s_bvalid !== '0) names = {names, " s_bvalid"};
    if (penable && pready !== 1'b0) names = {names, " pready"};
    if (qaccept_n !== 1'b0) names = {names, " qaccept_n"};
    if (qdeny !== 1'b0) names = {names, " qdeny"};
    if (qactive !== presented) names = {names, " qactive"};
    if (names != "") begin
      errors++;
      $display("BG_GATES not stopped cycle %0d%s:%s", cycle,
               presented ? " with transfers presented" : "", names);
    end
  endtask

  // RUN STATE CHECK
  task automatic check_running(input int cycle);
    string names;

    names = "";
    if (s_arready !== '1) names = {names, " s_arready"};
    if (s_awready !== '1) names = {names, " s_awready"};
    if (s_wready !== '0) names = {names, " s_wready"};
    if (s_rvalid !== '0) names = {names, " s_rvalid"};
    if (s_bvalid !== '0) names = {names, " s_bvalid"};
    if (pslverr !== 1'b0) names = {names, " pslverr"};
    if (irq !== 1'b0) names = {names, " irq"};
    if (qaccept_n !== 1'b1) names = {names, " qaccept_n"};
    if (qdeny !== 1'b0) names = {names, " qdeny"};
    if (qactive !== 1'b0) names = {names, " qactive"};
    if (names != "") begin
      errors++;
      $display("BG_GATES not running cycle %0d:%s", cycle, names);
    end
  endtask

  // STIMULUS
  task automatic idle_inputs();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    for (int device = 0; device < NUM_DEVICES; device++) begin
      s_arvalid[device] = 1'b0;
      s_arid[device] = '0;
      s_araddr[device] = '0;
      s_arlen[device] = '0;
      s_arsize[device] = '0;
      s_arburst[device] = '0;
      s_arlock[device] = 1'b0;
      s_arcache[device] = '0;
      s_arprot[device] = '0;
      s_arqos[device] = '0;
      s_awvalid[device] = 1'b0;
      s_awid[device] = '0;
      s_awaddr[device] = '0;
      s_awlen[device] = '0;
      s_awsize[device] = '0;
      s_awburst[device] = '0;
      s_awlock[device] = 1'b0;
      s_awcache[device] = '0;
      s_awprot[device] = '0;
      s_awqos[device] = '0;
      s_wvalid[device] = 1'b0;
      s_wdata[device] = '0;
      s_wstrb[device] = '0;
      s_wlast[device] = 1'b0;
      s_bready[device] = 1'b1;
      s_rready[device] = 1'b1;
      m_arready[device] = 1'b1;
      m_awready[device] = 1'b1;
      m_wready[device] = 1'b1;
      m_bvalid[device] = 1'b0;
      m_bid[device] = '0;
      m_bresp[device] = '0;
      m_rvalid[device] = 1'b0;
      m_rid[device] = '0;
      m_rdata[device] = '0;
      m_rresp[device] = '0;
      m_rlast[device] = 1'b0;
      ar_taken[device] = -1;
      aw_taken[device] = -1;
      w_taken[device] = -1;
      r_taken[device] = -1;
      b_taken[device] = -1;
    end
    pte_axi_arready = 1'b1;
    pte_axi_rvalid = 1'b0;
    pte_axi_rid = 1'b0;
    pte_axi_rdata = '0;
    pte_axi_rresp = '0;
    pte_axi_rlast = 1'b0;
    apb_taken = -1;
    handshakes = 0;
  endtask

  function automatic logic [ID_WIDTH-1:0] read_id(input int device);
    return ID_WIDTH'(5 + 4 * device);
  endfunction

  function automatic logic [ID_WIDTH-1:0] write_id(input int device);
    return ID_WIDTH'(6 + 4 * device);
  endfunction

  // Both devices are Off after reset, so each of these transfers becomes an error transaction
  // answered by the block itself.
  task automatic present();
    for (int device = 0; device < NUM_DEVICES; device++) begin
      s_arvalid[device] = 1'b1;
      s_arid[device] = read_id(device);
      s_araddr[device] = VADDR_WIDTH'(39'h10_0000_1000 + 39'h40 * device);
      s_arsize[device] = 3'd3;
      s_arburst[device] = 2'b01;
      s_arcache[device] = 4'b0010;
      s_arprot[device] = 3'b010;
      s_awvalid[device] = 1'b1;
      s_awid[device] = write_id(device);
      s_awaddr[device] = VADDR_WIDTH'(39'h10_0000_2000 + 39'h40 * device);
      s_awsize[device] = 3'd3;
      s_awburst[device] = 2'b01;
      s_awcache[device] = 4'b0010;
      s_awprot[device] = 3'b010;
      s_wvalid[device] = 1'b1;
      s_wdata[device] = 64'h0123_4567_89ab_cdef;
      s_wstrb[device] = 8'hff;
      s_wlast[device] = 1'b1;
    end
    paddr = REG_STATUS;
    psel  = 1'b1;
  endtask

  // Inputs change just after a rising edge and outputs are sampled half a period after it
  task automatic to_drive_point();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic to_sample_point();
    #(HALF_PERIOD - DRIVE_DELAY);
  endtask

  // A transfer seen taken at the last sample point is withdrawn, and an APB setup phase moves
  // on to its access phase.
  task automatic withdraw();
    for (int device = 0; device < NUM_DEVICES; device++) begin
      if (s_arvalid[device] && ar_taken[device] >= 0) s_arvalid[device] = 1'b0;
      if (s_awvalid[device] && aw_taken[device] >= 0) s_awvalid[device] = 1'b0;
      if (s_wvalid[device] && w_taken[device] >= 0) s_wvalid[device] = 1'b0;
    end
    if (psel && apb_taken >= 0) begin
      psel = 1'b0;
      penable = 1'b0;
    end else if (psel) begin
      penable = 1'b1;
    end
  endtask

  // Transfers and responses seen at the sample point
  task automatic observe(input int cycle);
    logic read_ok;
    logic write_ok;

    if (psel && penable && pready === 1'b1) begin
      apb_taken = cycle;
      handshakes++;
      if ($isunknown(prdata) || (prdata & ~32'hc) !== '0) begin
        errors++;
        $display("BG_GATES STATUS read %h, only DEV0_BUSY and DEV1_BUSY may be set", prdata);
      end
    end
    if (pte_axi_arvalid !== 1'b0) begin
      errors++;
      $display("BG_GATES PTE read in cycle %0d with both devices Off", cycle);
    end
    for (int device = 0; device < NUM_DEVICES; device++) begin
      if (m_arvalid[device] !== 1'b0 || m_awvalid[device] !== 1'b0 || m_wvalid[device] !== 1'b0)
      begin
        errors++;
        $display("BG_GATES m%0d issued in cycle %0d with the device Off", device, cycle);
      end
      if (s_arvalid[device] && s_arready[device] === 1'b1) begin
        ar_taken[device] = cycle;
        handshakes++;
      end
      if (s_awvalid[device] && s_awready[device] === 1'b1) begin
        aw_taken[device] = cycle;
        handshakes++;
      end
      if (s_wvalid[device] && s_wready[device] === 1'b1) begin
        w_taken[device] = cycle;
        handshakes++;
      end
      if (s_rvalid[device] === 1'b1) begin
        read_ok = s_rid[device] === read_id(device) && s_rresp[device] === RESP_SLVERR &&
            s_rlast[device] === 1'b1 && s_rdata[device] === '0;
        if (r_taken[device] >= 0 || !read_ok) begin
          errors++;
          $display("BG_GATES s%0d R beat id %h resp %b last %b data %h in cycle %0d", device,
                   s_rid[device], s_rresp[device], s_rlast[device], s_rdata[device], cycle);
        end
        r_taken[device] = cycle;
        handshakes++;
      end
      if (s_bvalid[device] === 1'b1) begin
        write_ok = s_bid[device] === write_id(device) && s_bresp[device] === RESP_SLVERR;
        if (b_taken[device] >= 0 || w_taken[device] < 0 || !write_ok) begin
          errors++;
          $display("BG_GATES s%0d B id %h resp %b in cycle %0d, W beat taken in cycle %0d", device,
                   s_bid[device], s_bresp[device], cycle, w_taken[device]);
        end
        b_taken[device] = cycle;
        handshakes++;
      end
    end
  endtask

  // Every presented transfer and its response exactly once. With qreq_n high at the end of
  // reset, the addresses and the register read are also taken within READY_WITHIN cycles.
  task automatic check_transfers();
    for (int device = 0; device < NUM_DEVICES; device++) begin
      $display("BG_GATES s%0d cycles AR %0d AW %0d W %0d R %0d B %0d", device, ar_taken[device],
               aw_taken[device], w_taken[device], r_taken[device], b_taken[device]);
      if (ar_taken[device] < 0 || aw_taken[device] < 0 || w_taken[device] < 0 ||
          r_taken[device] < 0 || b_taken[device] < 0) begin
        errors++;
        $display("BG_GATES s%0d transfers left open", device);
      end
      if (!qreq_low && (ar_taken[device] > READY_WITHIN || aw_taken[device] > READY_WITHIN)) begin
        errors++;
        $display("BG_GATES s%0d address taken later than cycle %0d", device, READY_WITHIN);
      end
    end
    $display("BG_GATES register read cycle %0d", apb_taken);
    if (apb_taken < 0 || (!qreq_low && apb_taken > READY_WITHIN)) begin
      errors++;
      $display("BG_GATES register read not done by cycle %0d", READY_WITHIN);
    end
    if (handshakes != 5 * NUM_DEVICES + 1) begin
      errors++;
      $display("BG_GATES %0d handshakes, %0d expected", handshakes, 5 * NUM_DEVICES + 1);
    end
  endtask

  initial begin
    int present_at;
    int wake_at;

    qreq_low = $test$plusargs("qreq_low");
    present_at = qreq_low ? STOPPED_CYCLES : 0;
    wake_at = STOPPED_CYCLES + PRESENT_CYCLES;
    rst_n = 1'b0;
    qreq_n = !qreq_low;
    idle_inputs();
    $display("BG_GATES reset ends with qreq_n %b", qreq_n);

    // Flop outputs must still be unknown before the first edge, or the run did not start from
    // X. The handshake outputs are gated by rst_n, so the Q-Channel flops show it.
    #(HALF_PERIOD / 2);
    if (!$isunknown(qaccept_n) || !$isunknown(qdeny)) begin
      errors++;
      $display("BG_GATES known before the first clock edge: qaccept_n %b qdeny %b", qaccept_n,
               qdeny);
    end
    check_in_reset("before the first edge", 0);

    // Reset
    for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      to_drive_point();
      to_sample_point();
      check_in_reset("in reset", cycle);
    end
    check_known("at the end of reset", RESET_CYCLES);
    if (qaccept_n !== 1'b0 || qdeny !== 1'b0) begin
      errors++;
      $display("BG_GATES qaccept_n %b qdeny %b in reset, both low expected", qaccept_n, qdeny);
    end

    // Cycle 0 is the first with rst_n high
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      to_drive_point();
      rst_n = 1'b1;
      withdraw();
      if (cycle == present_at) present();
      if (cycle == wake_at) qreq_n = 1'b1;
      to_sample_point();
      check_known("after reset", cycle);
      if (qreq_low && cycle < wake_at) check_stopped(cycle, cycle >= present_at);
      observe(cycle);
    end

    check_transfers();
    check_running(RUN_CYCLES - 1);
    $display("BG_GATES outputs pready %b pslverr %b irq %b qaccept_n %b qdeny %b qactive %b",
             pready, pslverr, irq, qaccept_n, qdeny, qactive);
    $display("BG_GATES outputs s_arready %b s_awready %b s_wready %b m_rready %b m_bready %b",
             s_arready, s_awready, s_wready, m_rready, m_bready);
    if (errors == 0) begin
      $display("BG_GATES PASS");
    end else begin
      $display("BG_GATES FAIL %0d checks", errors);
    end
    $finish;
  end

endmodule
