// Invalidation command sequencing: fence to the core, then the drain of older transactions.
module bg_iommu_cmd
  import bg_pkg::*;
  import bg_iommu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMAND
    input logic                   start,
    input logic                   use_vaddr,
    input logic [VADDR_WIDTH-1:0] vaddr,
    input logic                   use_pscid,
    input logic [ ASID_WIDTH-1:0] pscid,

    // CORE FENCE PORT
    output logic                   fence_valid,
    input  logic                   fence_ready,
    output logic                   fence_use_vaddr,
    output logic [VADDR_WIDTH-1:0] fence_vaddr,
    output logic                   fence_use_asid,
    output logic [ ASID_WIDTH-1:0] fence_asid,
    input  logic                   fence_done,

    bg_iommu_drain_if.cmd drain[NUM_CHANNELS],

    output logic busy,
    output logic done   // one-cycle pulse at completion
);

  // STUB, replaced by the unit's logic
  assign fence_valid = 1'b0;
  assign fence_use_vaddr = 1'b0;
  assign fence_vaddr = '0;
  assign fence_use_asid = 1'b0;
  assign fence_asid = '0;
  assign busy = 1'b0;
  assign done = 1'b0;

endmodule
