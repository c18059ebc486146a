// Flat-port harness around bg_iommu_wdata for the unit testbench.
module bg_iommu_wdata_tb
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

    // AW OUTCOMES
    input logic                     aw_accept,
    input logic                     push,
    input logic                     drop,
    input logic [AXI_LEN_WIDTH-1:0] len,

    output logic drop_done,
    output logic owed
);

  bg_iommu_wout_if wout_bus ();

  assign wout_bus.aw_accept = aw_accept;
  assign wout_bus.push      = push;
  assign wout_bus.drop      = drop;
  assign wout_bus.len       = len;

  bg_iommu_wdata u_wdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wvalid (s_wvalid),
      .s_wready (s_wready),
      .s_wdata  (s_wdata),
      .s_wstrb  (s_wstrb),
      .s_wlast  (s_wlast),
      .m_wvalid (m_wvalid),
      .m_wready (m_wready),
      .m_wdata  (m_wdata),
      .m_wstrb  (m_wstrb),
      .m_wlast  (m_wlast),
      .wout     (wout_bus),
      .drop_done(drop_done),
      .owed     (owed)
  );

endmodule
