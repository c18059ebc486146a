// Register file, command sequencer and fault queue with free APB, record, fence and drain inputs.
module bg_iommu_regs_formal
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    localparam int unsigned RECORD_WIDTH = $bits(fault_record_t)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        psel,
    input logic                                        penable,
    input logic                                        pwrite,
    input logic [APB_ADDR_WIDTH-1:0]                   paddr,
    input logic [APB_DATA_WIDTH-1:0]                   pwdata,
    input logic [               3:0]                   pstrb,
    input logic [               2:0]                   pprot,
    input logic                                        closed,
    input logic [   NUM_DEVICES-1:0]                   dev_busy,
    input logic [  NUM_CHANNELS-1:0]                   fault_valid,
    input logic [  NUM_CHANNELS-1:0][RECORD_WIDTH-1:0] fault_record,
    input logic                                        fence_ready,
    input logic                                        fence_done,
    input logic [  NUM_CHANNELS-1:0]                   drain_old_zero
);

  // RESET IN THE FIRST CYCLE
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  always_comb begin
    if (!initialized_q) assume (!rst_n);
  end

  // Outputs are checked by the bound checkers only.
  /* verilator lint_off PINCONNECTEMPTY */
  bg_iommu_regs_tb u_harness (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (),
      .prdata         (),
      .pslverr        (),
      .closed         (closed),
      .irq            (),
      .dev_config     (),
      .dev_satp       (),
      .dev_busy       (dev_busy),
      .fault_valid    (fault_valid),
      .fault_record   (fault_record),
      .fence_valid    (),
      .fence_ready    (fence_ready),
      .fence_use_vaddr(),
      .fence_vaddr    (),
      .fence_use_asid (),
      .fence_asid     (),
      .fence_done     (fence_done),
      .drain_start    (),
      .drain_old_zero (drain_old_zero),
      .cmd_start      (),
      .cmd_use_vaddr  (),
      .cmd_vaddr      (),
      .cmd_use_pscid  (),
      .cmd_pscid      (),
      .cmd_busy       (),
      .cmd_done       (),
      .fq_head_valid  (),
      .fq_head        (),
      .fq_count       (),
      .fq_overflow    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
