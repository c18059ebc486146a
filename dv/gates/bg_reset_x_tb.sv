// Starts the synthesized netlist from X and checks the control outputs as reset ends.
`timescale 1ns / 1ps

module bg_reset_x_tb;

  localparam int NUM_PORTS = 4;
  localparam int NUM_HARTS = 2;
  localparam int VADDR_WIDTH = 39;
  localparam int PADDR_WIDTH = 56;
  localparam int ASID_WIDTH = 16;
  localparam int SATP_WIDTH = 64;
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;
  localparam int PRESENT_CYCLES = 4;
  localparam real HALF_PERIOD = 1.5;

  logic                             clk;
  logic                             rst_n;

  logic [            NUM_PORTS-1:0] req_valid;
  wire  [            NUM_PORTS-1:0] req_ready;
  logic [NUM_PORTS*VADDR_WIDTH-1:0] req_vaddr;
  logic [          NUM_PORTS*2-1:0] req_access;
  logic [          NUM_PORTS*2-1:0] req_priv;
  logic [            NUM_PORTS-1:0] req_sum;
  logic [            NUM_PORTS-1:0] req_mxr;

  wire  [            NUM_PORTS-1:0] rsp_valid;
  logic [            NUM_PORTS-1:0] rsp_ready;
  wire  [NUM_PORTS*PADDR_WIDTH-1:0] rsp_paddr;
  wire  [          NUM_PORTS*2-1:0] rsp_fault;

  logic [ NUM_HARTS*SATP_WIDTH-1:0] satp;

  logic [            NUM_HARTS-1:0] fence_valid;
  wire  [            NUM_HARTS-1:0] fence_ready;
  logic [            NUM_HARTS-1:0] fence_use_vaddr;
  logic [NUM_HARTS*VADDR_WIDTH-1:0] fence_vaddr;
  logic [            NUM_HARTS-1:0] fence_use_asid;
  logic [ NUM_HARTS*ASID_WIDTH-1:0] fence_asid;
  wire  [            NUM_HARTS-1:0] fence_done;

  wire                              m_axi_arvalid;
  logic                             m_axi_arready;
  wire                              m_axi_arid;
  wire  [          PADDR_WIDTH-1:0] m_axi_araddr;
  wire  [                      7:0] m_axi_arlen;
  wire  [                      2:0] m_axi_arsize;
  wire  [                      1:0] m_axi_arburst;
  wire                              m_axi_arlock;
  wire  [                      3:0] m_axi_arcache;
  wire  [                      2:0] m_axi_arprot;
  logic                             m_axi_rvalid;
  wire                              m_axi_rready;
  logic                             m_axi_rid;
  logic [                     63:0] m_axi_rdata;
  logic [                      1:0] m_axi_rresp;
  logic                             m_axi_rlast;

  logic                             qreq_n;
  wire                              qaccept_n;
  wire                              qdeny;
  wire                              qactive;

  int                               errors = 0;
  logic                             qreq_low;  // reset ends with qreq_n low (+qreq_low)

  bg_tlb_top dut (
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
      .m_axi_rlast    (m_axi_rlast),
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
  task automatic check_known(input string phase, input int cycle);
    string names;

    names = "";
    if ($isunknown(req_ready)) names = {names, " req_ready"};
    if ($isunknown(rsp_valid)) names = {names, " rsp_valid"};
    if ($isunknown(fence_ready)) names = {names, " fence_ready"};
    if ($isunknown(fence_done)) names = {names, " fence_done"};
    if ($isunknown(m_axi_arvalid)) names = {names, " m_axi_arvalid"};
    if ($isunknown(m_axi_rready)) names = {names, " m_axi_rready"};
    if ($isunknown(qaccept_n)) names = {names, " qaccept_n"};
    if ($isunknown(qdeny)) names = {names, " qdeny"};
    if ($isunknown(qactive)) names = {names, " qactive"};
    if (names != "") begin
      errors++;
      $display("BG_GATES unknown %s cycle %0d:%s", phase, cycle, names);
    end
  endtask

  // STOPPED STATE CHECK
  task automatic check_stopped(input string phase, input int cycle, input logic presented);
    string names;

    names = "";
    if (req_ready !== '0) names = {names, " req_ready"};
    if (rsp_valid !== '0) names = {names, " rsp_valid"};
    if (fence_ready !== '0) names = {names, " fence_ready"};
    if (fence_done !== '0) names = {names, " fence_done"};
    if (m_axi_arvalid !== 1'b0) names = {names, " m_axi_arvalid"};
    if (m_axi_rready !== 1'b1) names = {names, " m_axi_rready"};
    if (qaccept_n !== 1'b0) names = {names, " qaccept_n"};
    if (qdeny !== 1'b0) names = {names, " qdeny"};
    if (qactive !== presented) names = {names, " qactive"};
    if (names != "") begin
      errors++;
      $display("BG_GATES not stopped %s cycle %0d:%s", phase, cycle, names);
    end
  endtask

  // RUN STATE CHECK
  task automatic check_running(input string phase);
    string names;

    names = "";
    if (req_ready !== '1) names = {names, " req_ready"};
    if (rsp_valid !== '0) names = {names, " rsp_valid"};
    if (fence_ready !== '1) names = {names, " fence_ready"};
    if (fence_done !== '0) names = {names, " fence_done"};
    if (m_axi_arvalid !== 1'b0) names = {names, " m_axi_arvalid"};
    if (m_axi_rready !== 1'b1) names = {names, " m_axi_rready"};
    if (qaccept_n !== 1'b1) names = {names, " qaccept_n"};
    if (qdeny !== 1'b0) names = {names, " qdeny"};
    if (qactive !== 1'b0) names = {names, " qactive"};
    if (names != "") begin
      errors++;
      $display("BG_GATES not running %s:%s", phase, names);
    end
  endtask

  // STIMULUS
  initial begin
    qreq_low = $test$plusargs("qreq_low");
    rst_n = 1'b0;
    req_valid = '0;
    req_vaddr = '0;
    req_access = '0;
    req_priv = '0;
    req_sum = '0;
    req_mxr = '0;
    rsp_ready = '1;
    satp = '0;
    fence_valid = '0;
    fence_use_vaddr = '0;
    fence_vaddr = '0;
    fence_use_asid = '0;
    fence_asid = '0;
    m_axi_arready = 1'b1;
    m_axi_rvalid = 1'b0;
    m_axi_rid = 1'b0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    qreq_n = !qreq_low;
    $display("BG_GATES reset ends with qreq_n %b", qreq_n);

    // Flop outputs must still be unknown before the first edge, or the run did not start from X.
    // The handshake outputs are gated by rst_n, so the Q-Channel flops show it.
    #(HALF_PERIOD / 2);
    if (!$isunknown(qaccept_n) || !$isunknown(qdeny)) begin
      errors++;
      $display("BG_GATES known before the first clock edge: qaccept_n %b qdeny %b", qaccept_n,
               qdeny);
    end

    // Outputs are sampled half a period after each rising edge
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
    end
    #(HALF_PERIOD);
    check_known("in reset", RESET_CYCLES);
    if (req_ready !== '0 || fence_ready !== '0) begin
      errors++;
      $display("BG_GATES ports ready in reset: req_ready %b fence_ready %b", req_ready,
               fence_ready);
    end

    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(HALF_PERIOD);
      check_known("after reset", cycle);
      if (qreq_low) check_stopped("after reset", cycle, 1'b0);
    end

    // Stopped with requests and fences presented, then woken
    if (qreq_low) begin
      req_valid   = '1;
      fence_valid = '1;
      for (int cycle = 1; cycle <= PRESENT_CYCLES; cycle++) begin
        @(posedge clk);
        #(HALF_PERIOD);
        check_known("presented while stopped", cycle);
        check_stopped("presented while stopped", cycle, 1'b1);
      end

      req_valid = '0;
      fence_valid = '0;
      qreq_n = 1'b1;
      for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
        @(posedge clk);
        #(HALF_PERIOD);
        check_known("after qreq_n rose", cycle);
      end
    end
    check_running(qreq_low ? "after qreq_n rose" : "after reset");

    $display("BG_GATES outputs req_ready %b rsp_valid %b fence_ready %b fence_done %b", req_ready,
             rsp_valid, fence_ready, fence_done);
    $display("BG_GATES outputs m_axi_arvalid %b m_axi_rready %b qaccept_n %b qdeny %b qactive %b",
             m_axi_arvalid, m_axi_rready, qaccept_n, qdeny, qactive);
    if (errors == 0) begin
      $display("BG_GATES PASS");
    end else begin
      $display("BG_GATES FAIL %0d checks", errors);
    end
    $finish;
  end

endmodule
