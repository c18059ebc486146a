// Fault record FIFO with an overflow flag.
module bg_iommu_faultq
  import bg_iommu_pkg::*;
#(
    parameter int unsigned DEPTH = FAULT_QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    bg_iommu_fault_if.faultq fault[NUM_CHANNELS],

    input  logic                               pop,
    input  logic                               overflow_clear,
    output logic                               head_valid,
    output fault_record_t                      head,
    output logic          [FQ_COUNT_WIDTH-1:0] count,
    output logic                               overflow
);

  // STUB, replaced by the unit's logic
  assign head_valid = 1'b0;
  assign head = '0;
  assign count = '0;
  assign overflow = 1'b0;

endmodule
