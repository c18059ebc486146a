// APB4 register file: device settings, commands, fault queue access and interrupt.
module bg_iommu_regs
  import bg_pkg::*;
  import bg_iommu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic [APB_DATA_WIDTH-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic                      pready,
    output logic [APB_DATA_WIDTH-1:0] prdata,
    output logic                      pslverr,
    input  logic                      closed,

    // DEVICES
    output dev_config_t [NUM_DEVICES-1:0] dev_config,
    output satp_t       [NUM_DEVICES-1:0] dev_satp,
    input  logic        [NUM_DEVICES-1:0] dev_busy,

    // FAULT QUEUE
    input  logic                               fq_head_valid,
    input  fault_record_t                      fq_head,
    input  logic          [FQ_COUNT_WIDTH-1:0] fq_count,
    input  logic                               fq_overflow,
    output logic                               fq_pop,
    output logic                               fq_overflow_clear,

    // COMMANDS
    output logic                   cmd_start,
    output logic                   cmd_use_vaddr,
    output logic [VADDR_WIDTH-1:0] cmd_vaddr,
    output logic                   cmd_use_pscid,
    output logic [ ASID_WIDTH-1:0] cmd_pscid,
    input  logic                   cmd_busy,
    input  logic                   cmd_done,

    output logic irq
);

  // STUB, replaced by the unit's logic
  assign pready = 1'b1;
  assign prdata = '0;
  assign pslverr = 1'b0;
  assign dev_config = '0;
  assign dev_satp = '0;
  assign fq_pop = 1'b0;
  assign fq_overflow_clear = 1'b0;
  assign cmd_start = 1'b0;
  assign cmd_use_vaddr = 1'b0;
  assign cmd_vaddr = '0;
  assign cmd_use_pscid = 1'b0;
  assign cmd_pscid = '0;
  assign irq = 1'b0;

endmodule
