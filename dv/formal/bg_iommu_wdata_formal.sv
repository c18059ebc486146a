// Formal harness for the W router with a lawful AW side and W master, every burst of one length.
module bg_iommu_wdata_formal
  import bg_iommu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      s_wvalid,
    input logic [DMA_DATA_WIDTH-1:0] s_wdata,
    input logic [DMA_STRB_WIDTH-1:0] s_wstrb,
    input logic                      m_wready,
    input logic                      aw_accept,
    input logic                      push,
    input logic                      drop,
    input logic [ AXI_LEN_WIDTH-1:0] len_choice
);

  localparam logic [OPEN_COUNT_WIDTH-1:0] OPEN_LIMIT = OPEN_COUNT_WIDTH'(MAX_OPEN);

  bg_iommu_wout_if wout ();

  logic                        s_wready;
  logic                        s_wlast;
  logic                        m_wvalid;
  logic [  DMA_DATA_WIDTH-1:0] m_wdata;
  logic [  DMA_STRB_WIDTH-1:0] m_wstrb;
  logic                        m_wlast;
  logic                        drop_done;
  logic                        owed;
  logic                        initialized_q = 1'b0;
  logic [   AXI_LEN_WIDTH-1:0] burst_len_q;  // chosen in reset, then fixed
  logic [OPEN_COUNT_WIDTH-1:0] open_q;  // accepted AWs whose last W beat is not yet taken
  logic [OPEN_COUNT_WIDTH-1:0] unknown_q;  // accepted AWs whose outcome is not yet pushed
  logic [   AXI_LEN_WIDTH-1:0] sent_q;  // beats of the current burst taken
  logic                        past_w_waiting_q;
  logic                        w_take;
  logic                        w_last_take;

  assign wout.aw_accept = aw_accept;
  assign wout.push      = push;
  assign wout.drop      = drop;
  assign wout.len       = burst_len_q;

  assign s_wlast        = sent_q == burst_len_q;
  assign w_take         = s_wvalid && s_wready;
  assign w_last_take    = w_take && s_wlast;

  // ENVIRONMENT STATE
  // One burst length per run keeps the W master's WLAST lawful without a copy of the outcome
  // FIFO.
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
    if (!rst_n) begin
      burst_len_q      <= len_choice;
      open_q           <= '0;
      unknown_q        <= '0;
      sent_q           <= '0;
      past_w_waiting_q <= 1'b0;
    end else begin
      open_q <= open_q + OPEN_COUNT_WIDTH'(aw_accept) - OPEN_COUNT_WIDTH'(w_last_take);
      unknown_q <= unknown_q + OPEN_COUNT_WIDTH'(aw_accept) - OPEN_COUNT_WIDTH'(push);
      if (w_last_take) sent_q <= '0;
      else if (w_take) sent_q <= sent_q + 1'b1;
      past_w_waiting_q <= s_wvalid && !s_wready;
    end
  end

  // ENVIRONMENT RULES
  // Data is held at zero because the slice proof covers the payload path.
  always_comb begin
    if (!initialized_q) assume (!rst_n);
    if (rst_n) begin
      assume (!aw_accept || (open_q < OPEN_LIMIT));
      assume (!push || (unknown_q != '0) || aw_accept);
      assume (!past_w_waiting_q || s_wvalid);
      assume ((s_wdata == '0) && (s_wstrb == '0));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (drop_done && (open_q == 5'd2));
      cover (m_wvalid && m_wready && m_wlast && (burst_len_q == 8'd1));
      cover (open_q == OPEN_LIMIT);
    end
  end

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
      .wout     (wout),
      .drop_done(drop_done),
      .owed     (owed)
  );

endmodule
