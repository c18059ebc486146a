// Flat-port harness around bg_iommu_resp for the unit testbench.
module bg_iommu_resp_tb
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

    // READ CHANNEL
    input  logic                     rd_err_valid,
    input  logic [     ID_WIDTH-1:0] rd_err_id,
    input  logic [AXI_LEN_WIDTH-1:0] rd_err_len,
    output logic                     rd_err_done,
    output logic                     rd_complete,

    // WRITE CHANNEL
    input  logic                     wr_err_valid,
    input  logic [     ID_WIDTH-1:0] wr_err_id,
    input  logic [AXI_LEN_WIDTH-1:0] wr_err_len,
    output logic                     wr_err_done,
    output logic                     wr_complete,

    input logic drop_done
);

  bg_iommu_chan_if #(.ID_WIDTH(ID_WIDTH)) rd_bus ();
  bg_iommu_chan_if #(.ID_WIDTH(ID_WIDTH)) wr_bus ();

  assign rd_bus.err_valid = rd_err_valid;
  assign rd_bus.err_id    = rd_err_id;
  assign rd_bus.err_len   = rd_err_len;
  assign rd_err_done      = rd_bus.err_done;
  assign rd_complete      = rd_bus.complete;

  assign wr_bus.err_valid = wr_err_valid;
  assign wr_bus.err_id    = wr_err_id;
  assign wr_bus.err_len   = wr_err_len;
  assign wr_err_done      = wr_bus.err_done;
  assign wr_complete      = wr_bus.complete;

  bg_iommu_resp #(
      .ID_WIDTH(ID_WIDTH)
  ) u_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_rvalid (m_rvalid),
      .m_rready (m_rready),
      .m_rid    (m_rid),
      .m_rdata  (m_rdata),
      .m_rresp  (m_rresp),
      .m_rlast  (m_rlast),
      .s_rvalid (s_rvalid),
      .s_rready (s_rready),
      .s_rid    (s_rid),
      .s_rdata  (s_rdata),
      .s_rresp  (s_rresp),
      .s_rlast  (s_rlast),
      .m_bvalid (m_bvalid),
      .m_bready (m_bready),
      .m_bid    (m_bid),
      .m_bresp  (m_bresp),
      .s_bvalid (s_bvalid),
      .s_bready (s_bready),
      .s_bid    (s_bid),
      .s_bresp  (s_bresp),
      .rd       (rd_bus),
      .wr       (wr_bus),
      .drop_done(drop_done)
  );

endmodule
