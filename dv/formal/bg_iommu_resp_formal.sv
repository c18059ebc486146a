// Formal harness for the response paths with lawful address channels and subordinate.
module bg_iommu_resp_formal
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                     m_rvalid,
    input logic [     ID_WIDTH-1:0] m_rid,
    input logic [              1:0] m_rresp,
    input logic                     m_rlast,
    input logic                     s_rready,
    input logic                     m_bvalid,
    input logic [     ID_WIDTH-1:0] m_bid,
    input logic [              1:0] m_bresp,
    input logic                     s_bready,
    input logic                     rd_err_valid,
    input logic [     ID_WIDTH-1:0] rd_err_id,
    input logic [AXI_LEN_WIDTH-1:0] rd_err_len,
    input logic                     wr_err_valid,
    input logic [     ID_WIDTH-1:0] wr_err_id,
    input logic                     drop_done
);

  localparam int unsigned R_BEAT_WIDTH = ID_WIDTH + 3;
  localparam int unsigned B_BEAT_WIDTH = ID_WIDTH + 2;
  localparam logic [OPEN_COUNT_WIDTH-1:0] OPEN_LIMIT = OPEN_COUNT_WIDTH'(MAX_OPEN);

  bg_iommu_chan_if #(.ID_WIDTH(ID_WIDTH)) rd ();
  bg_iommu_chan_if #(.ID_WIDTH(ID_WIDTH)) wr ();

  logic                        m_rready;
  logic                        s_rvalid;
  logic [        ID_WIDTH-1:0] s_rid;
  logic [  DMA_DATA_WIDTH-1:0] s_rdata;
  logic [                 1:0] s_rresp;
  logic                        s_rlast;
  logic                        m_bready;
  logic                        s_bvalid;
  logic [        ID_WIDTH-1:0] s_bid;
  logic [                 1:0] s_bresp;
  logic                        initialized_q = 1'b0;
  logic                        r_burst_open_q;  // downstream read burst under way
  logic [OPEN_COUNT_WIDTH-1:0] r_upstream_q;  // reads whose RLAST went down but not up
  logic [OPEN_COUNT_WIDTH-1:0] b_upstream_q;  // writes whose B went down but not up
  logic [OPEN_COUNT_WIDTH-1:0] drops_ahead_q;  // dropped bursts not yet answered
  logic                        past_m_r_waiting_q;
  logic                        past_m_b_waiting_q;
  logic [    R_BEAT_WIDTH-1:0] past_m_r_beat_q;
  logic [    B_BEAT_WIDTH-1:0] past_m_b_beat_q;
  logic                        past_rd_err_held_q;
  logic                        past_wr_err_held_q;
  logic [        ID_WIDTH-1:0] past_rd_err_id_q;
  logic [   AXI_LEN_WIDTH-1:0] past_rd_err_len_q;
  logic [        ID_WIDTH-1:0] past_wr_err_id_q;
  logic                        m_r_last_take;
  logic                        m_b_take;
  logic                        s_r_pass_done;
  logic                        s_b_pass_done;

  assign rd.err_valid = rd_err_valid;
  assign rd.err_id = rd_err_id;
  assign rd.err_len = rd_err_len;
  assign wr.err_valid = wr_err_valid;
  assign wr.err_id = wr_err_id;
  assign wr.err_len = '0;

  assign m_r_last_take = m_rvalid && m_rready && m_rlast;
  assign m_b_take = m_bvalid && m_bready;
  assign s_r_pass_done = rd.complete && !rd.err_done;
  assign s_b_pass_done = wr.complete && !wr.err_done;

  // ENVIRONMENT STATE
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
    if (!rst_n) begin
      r_burst_open_q     <= 1'b0;
      r_upstream_q       <= '0;
      b_upstream_q       <= '0;
      drops_ahead_q      <= '0;
      past_m_r_waiting_q <= 1'b0;
      past_m_b_waiting_q <= 1'b0;
      past_m_r_beat_q    <= '0;
      past_m_b_beat_q    <= '0;
      past_rd_err_held_q <= 1'b0;
      past_wr_err_held_q <= 1'b0;
      past_rd_err_id_q   <= '0;
      past_rd_err_len_q  <= '0;
      past_wr_err_id_q   <= '0;
    end else begin
      if (m_rvalid && m_rready) r_burst_open_q <= !m_rlast;
      r_upstream_q <= r_upstream_q + OPEN_COUNT_WIDTH'(m_r_last_take) -
          OPEN_COUNT_WIDTH'(s_r_pass_done);
      b_upstream_q <= b_upstream_q + OPEN_COUNT_WIDTH'(m_b_take) - OPEN_COUNT_WIDTH'(s_b_pass_done);
      drops_ahead_q <= drops_ahead_q + OPEN_COUNT_WIDTH'(drop_done) -
          OPEN_COUNT_WIDTH'(wr.err_done);
      past_m_r_waiting_q <= m_rvalid && !m_rready;
      past_m_b_waiting_q <= m_bvalid && !m_bready;
      past_m_r_beat_q <= {m_rid, m_rresp, m_rlast};
      past_m_b_beat_q <= {m_bid, m_bresp};
      past_rd_err_held_q <= rd_err_valid && !rd.err_done;
      past_wr_err_held_q <= wr_err_valid && !wr.err_done;
      past_rd_err_id_q <= rd_err_id;
      past_rd_err_len_q <= rd_err_len;
      past_wr_err_id_q <= wr_err_id;
    end
  end

  // ENVIRONMENT RULES
  // Data is held at zero because the slice proof covers the payload path.
  always_comb begin
    if (!initialized_q) assume (!rst_n);
    if (rst_n) begin
      assume (!past_m_r_waiting_q || (m_rvalid && ({m_rid, m_rresp, m_rlast} == past_m_r_beat_q)));
      assume (!past_m_b_waiting_q || (m_bvalid && ({m_bid, m_bresp} == past_m_b_beat_q)));
      assume (!past_rd_err_held_q || (rd_err_valid && (rd_err_id == past_rd_err_id_q) &&
              (rd_err_len == past_rd_err_len_q)));
      assume (!past_wr_err_held_q || (wr_err_valid && (wr_err_id == past_wr_err_id_q)));
      assume (!rd_err_valid || (!m_rvalid && !r_burst_open_q && (r_upstream_q == '0)));
      assume (!wr_err_valid || (!m_bvalid && (b_upstream_q == '0)));
      assume (!drop_done || (drops_ahead_q < OPEN_LIMIT - 1'b1));
      assume (r_upstream_q < OPEN_LIMIT);
      assume (b_upstream_q < OPEN_LIMIT);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (rd.err_done && (rd_err_len == 8'd2));
      cover (rd.complete && !rd.err_done && (r_upstream_q == 5'd2));
      cover (wr.err_done && (drops_ahead_q == 5'd2));
      cover (wr.complete && !wr.err_done && (b_upstream_q == 5'd2));
    end
  end

  bg_iommu_resp #(
      .ID_WIDTH(ID_WIDTH)
  ) u_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_rvalid (m_rvalid),
      .m_rready (m_rready),
      .m_rid    (m_rid),
      .m_rdata  ('0),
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
      .rd       (rd),
      .wr       (wr),
      .drop_done(drop_done)
  );

endmodule
