// W beats of one device in AW order, forwarded or dropped.
module bg_iommu_wdata
  import bg_iommu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // UPSTREAM W
    input  logic                      s_wvalid,
    output logic                      s_wready,
    input  logic [DMA_DATA_WIDTH-1:0] s_wdata,
    input  logic [DMA_STRB_WIDTH-1:0] s_wstrb,
    input  logic                      s_wlast,

    // DOWNSTREAM W
    output logic                      m_wvalid,
    input  logic                      m_wready,
    output logic [DMA_DATA_WIDTH-1:0] m_wdata,
    output logic [DMA_STRB_WIDTH-1:0] m_wstrb,
    output logic                      m_wlast,

    bg_iommu_wout_if.wdata wout,

    output logic drop_done,  // last beat of a dropped burst taken
    output logic owed        // an accepted AW still has W beats to come
);

  // STUB, replaced by the unit's logic
  assign s_wready = 1'b0;
  assign m_wvalid = 1'b0;
  assign m_wdata = '0;
  assign m_wstrb = '0;
  assign m_wlast = 1'b0;
  assign drop_done = 1'b0;
  assign owed = 1'b0;

endmodule
