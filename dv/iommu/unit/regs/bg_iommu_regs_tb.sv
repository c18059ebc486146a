// Flat-port harness around the IOMMU register file, command sequencer and fault queue.
module bg_iommu_regs_tb
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    localparam int unsigned RECORD_WIDTH = $bits(fault_record_t),
    localparam int unsigned CONFIG_WIDTH = $bits(dev_config_t)
) (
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
    output logic                      irq,

    // DEVICES
    output logic [NUM_DEVICES-1:0][CONFIG_WIDTH-1:0] dev_config,
    output logic [NUM_DEVICES-1:0][  SATP_WIDTH-1:0] dev_satp,
    input  logic [NUM_DEVICES-1:0]                   dev_busy,

    // FAULT RECORDS
    input logic [NUM_CHANNELS-1:0]                   fault_valid,
    input logic [NUM_CHANNELS-1:0][RECORD_WIDTH-1:0] fault_record,

    // CORE FENCE PORT
    output logic                   fence_valid,
    input  logic                   fence_ready,
    output logic                   fence_use_vaddr,
    output logic [VADDR_WIDTH-1:0] fence_vaddr,
    output logic                   fence_use_asid,
    output logic [ ASID_WIDTH-1:0] fence_asid,
    input  logic                   fence_done,

    // DRAIN
    output logic [NUM_CHANNELS-1:0] drain_start,
    input  logic [NUM_CHANNELS-1:0] drain_old_zero,

    // OBSERVED BETWEEN THE UNITS
    output logic                      cmd_start,
    output logic                      cmd_use_vaddr,
    output logic [   VADDR_WIDTH-1:0] cmd_vaddr,
    output logic                      cmd_use_pscid,
    output logic [    ASID_WIDTH-1:0] cmd_pscid,
    output logic                      cmd_busy,
    output logic                      cmd_done,
    output logic                      fq_head_valid,
    output logic [  RECORD_WIDTH-1:0] fq_head,
    output logic [FQ_COUNT_WIDTH-1:0] fq_count,
    output logic                      fq_overflow
);

  bg_iommu_drain_if drain_bus[NUM_CHANNELS] ();
  bg_iommu_fault_if fault_bus[NUM_CHANNELS] ();

  dev_config_t   [NUM_DEVICES-1:0] config_bits;
  satp_t         [NUM_DEVICES-1:0] satp_bits;
  fault_record_t                   head_record;
  logic                            fq_pop;
  logic                            fq_overflow_clear;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    assign fault_bus[channel].valid    = fault_valid[channel];
    assign fault_bus[channel].record   = fault_record_t'(fault_record[channel]);
    assign drain_start[channel]        = drain_bus[channel].start;
    assign drain_bus[channel].old_zero = drain_old_zero[channel];
  end

  assign dev_config = config_bits;
  assign dev_satp   = satp_bits;
  assign fq_head    = head_record;

  bg_iommu_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .closed           (closed),
      .dev_config       (config_bits),
      .dev_satp         (satp_bits),
      .dev_busy         (dev_busy),
      .fq_head_valid    (fq_head_valid),
      .fq_head          (head_record),
      .fq_count         (fq_count),
      .fq_overflow      (fq_overflow),
      .fq_pop           (fq_pop),
      .fq_overflow_clear(fq_overflow_clear),
      .cmd_start        (cmd_start),
      .cmd_use_vaddr    (cmd_use_vaddr),
      .cmd_vaddr        (cmd_vaddr),
      .cmd_use_pscid    (cmd_use_pscid),
      .cmd_pscid        (cmd_pscid),
      .cmd_busy         (cmd_busy),
      .cmd_done         (cmd_done),
      .irq              (irq)
  );

  bg_iommu_cmd u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (cmd_start),
      .use_vaddr      (cmd_use_vaddr),
      .vaddr          (cmd_vaddr),
      .use_pscid      (cmd_use_pscid),
      .pscid          (cmd_pscid),
      .fence_valid    (fence_valid),
      .fence_ready    (fence_ready),
      .fence_use_vaddr(fence_use_vaddr),
      .fence_vaddr    (fence_vaddr),
      .fence_use_asid (fence_use_asid),
      .fence_asid     (fence_asid),
      .fence_done     (fence_done),
      .drain          (drain_bus),
      .busy           (cmd_busy),
      .done           (cmd_done)
  );

  bg_iommu_faultq #(
      .DEPTH(FAULT_QUEUE_DEPTH)
  ) u_faultq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fault         (fault_bus),
      .pop           (fq_pop),
      .overflow_clear(fq_overflow_clear),
      .head_valid    (fq_head_valid),
      .head          (head_record),
      .count         (fq_count),
      .overflow      (fq_overflow)
  );

endmodule
