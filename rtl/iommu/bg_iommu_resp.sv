// R and B paths of one device, with error responses in AXI order.
module bg_iommu_resp
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    // DOWNSTREAM R
    input  logic                      m_rvalid,
    output logic                      m_rready,
    input  logic [      ID_WIDTH-1:0] m_rid,
    input  logic [DMA_DATA_WIDTH-1:0] m_rdata,
    input  logic [               1:0] m_rresp,
    input  logic                      m_rlast,

    // UPSTREAM R
    output logic                      s_rvalid,
    input  logic                      s_rready,
    output logic [      ID_WIDTH-1:0] s_rid,
    output logic [DMA_DATA_WIDTH-1:0] s_rdata,
    output logic [               1:0] s_rresp,
    output logic                      s_rlast,

    // DOWNSTREAM B
    input  logic                m_bvalid,
    output logic                m_bready,
    input  logic [ID_WIDTH-1:0] m_bid,
    input  logic [         1:0] m_bresp,

    // UPSTREAM B
    output logic                s_bvalid,
    input  logic                s_bready,
    output logic [ID_WIDTH-1:0] s_bid,
    output logic [         1:0] s_bresp,

    bg_iommu_chan_if.resp rd,
    bg_iommu_chan_if.resp wr,

    input logic drop_done
);

  // STUB, replaced by the unit's logic
  assign m_rready = 1'b0;
  assign s_rvalid = 1'b0;
  assign s_rid = '0;
  assign s_rdata = '0;
  assign s_rresp = '0;
  assign s_rlast = 1'b0;
  assign m_bready = 1'b0;
  assign s_bvalid = 1'b0;
  assign s_bid = '0;
  assign s_bresp = '0;
  assign rd.err_done = 1'b0;
  assign rd.complete = 1'b0;
  assign wr.err_done = 1'b0;
  assign wr.complete = 1'b0;

endmodule
