// Assertions on the response paths: upstream stability, error responses and the drop count.
module bg_iommu_resp_checker
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        m_rvalid,
    input logic                        m_rready,
    input logic                        s_rvalid,
    input logic                        s_rready,
    input logic [        ID_WIDTH-1:0] s_rid,
    input logic [  DMA_DATA_WIDTH-1:0] s_rdata,
    input logic [                 1:0] s_rresp,
    input logic                        s_rlast,
    input logic                        s_rerror,
    input logic                        r_error_idle,
    input logic                        r_error_send,
    input logic                        r_burst_open_q,
    input logic                        m_bvalid,
    input logic                        m_bready,
    input logic                        s_bvalid,
    input logic                        s_bready,
    input logic [        ID_WIDTH-1:0] s_bid,
    input logic [                 1:0] s_bresp,
    input logic                        s_berror,
    input logic                        b_error_idle,
    input logic                        b_error_push,
    input logic [OPEN_COUNT_WIDTH-1:0] drop_count_q,
    input logic                        drop_done,
    input logic                        rd_err_valid,
    input logic [        ID_WIDTH-1:0] rd_err_id,
    input logic [   AXI_LEN_WIDTH-1:0] rd_err_len,
    input logic                        rd_err_done,
    input logic                        rd_complete,
    input logic                        wr_err_valid,
    input logic [        ID_WIDTH-1:0] wr_err_id,
    input logic                        wr_err_done,
    input logic                        wr_complete
);

  localparam logic [OPEN_COUNT_WIDTH-1:0] OPEN_LIMIT = OPEN_COUNT_WIDTH'(MAX_OPEN);
  localparam int unsigned R_BEAT_WIDTH = ID_WIDTH + DMA_DATA_WIDTH + 3;
  localparam int unsigned B_BEAT_WIDTH = ID_WIDTH + 2;

  logic                     s_r_take;
  logic                     s_b_take;
  logic [ R_BEAT_WIDTH-1:0] s_r_beat;
  logic [ B_BEAT_WIDTH-1:0] s_b_beat;
  logic [AXI_LEN_WIDTH-1:0] error_beats_q;  // error R beats of the head error taken upstream
  logic                     error_beat_ok;
  logic                     error_b_ok;

  assign s_r_take = s_rvalid && s_rready;
  assign s_b_take = s_bvalid && s_bready;
  assign s_r_beat = {s_rid, s_rdata, s_rresp, s_rlast};
  assign s_b_beat = {s_bid, s_bresp};

  assign error_beat_ok = rd_err_valid && (s_rid == rd_err_id) && (s_rdata == '0) &&
      (s_rresp == AXI_RESP_SLVERR) && (s_rlast == (error_beats_q == rd_err_len));
  assign error_b_ok = wr_err_valid && (s_bid == wr_err_id) && (s_bresp == AXI_RESP_SLVERR);

  // ERROR BEAT COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) error_beats_q <= '0;
    else if (s_r_take && s_rerror && s_rlast) error_beats_q <= '0;
    else if (s_r_take && s_rerror) error_beats_q <= error_beats_q + 1'b1;
  end

`ifdef FORMAL

  logic                    past_s_r_waiting_q;
  logic                    past_s_b_waiting_q;
  logic [R_BEAT_WIDTH-1:0] past_s_r_beat_q;
  logic [B_BEAT_WIDTH-1:0] past_s_b_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_s_r_waiting_q <= 1'b0;
      past_s_b_waiting_q <= 1'b0;
      past_s_r_beat_q    <= '0;
      past_s_b_beat_q    <= '0;
    end else begin
      past_s_r_waiting_q <= s_rvalid && !s_rready;
      past_s_b_waiting_q <= s_bvalid && !s_bready;
      past_s_r_beat_q    <= s_r_beat;
      past_s_b_beat_q    <= s_b_beat;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!past_s_r_waiting_q || (s_rvalid && (s_r_beat == past_s_r_beat_q)));
      assert (!past_s_b_waiting_q || (s_bvalid && (s_b_beat == past_s_b_beat_q)));
      assert (!(s_rvalid && s_rerror) || error_beat_ok);
      assert (!rd_err_done || rd_err_valid);
      assert (!rd_err_done || rd_complete);
      assert (rd_complete == (s_r_take && s_rlast));
      assert (r_error_idle || !m_rready);
      assert (!rd_err_valid || !m_rvalid);
      assert (!r_error_send || !r_burst_open_q);
      assert (!(s_bvalid && s_berror) || error_b_ok);
      assert (!b_error_push || (wr_err_valid && (drop_count_q != '0)));
      assert (drop_count_q <= OPEN_LIMIT);
      assert (!drop_done || b_error_push || (drop_count_q < OPEN_LIMIT));
      assert (!wr_err_done || wr_err_valid);
      assert (!wr_err_done || wr_complete);
      assert (wr_complete == s_b_take);
      assert (b_error_idle || !m_bready);
      assert (!wr_err_valid || !m_bvalid);
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || ($time == 0));

  // UPSTREAM R
  s_r_valid_known :
  assert property (!$isunknown(s_rvalid));

  s_r_held_until_ready :
  assert property (s_rvalid && !s_rready |=> s_rvalid && $stable(s_r_beat));

  // Error beats carry the head error's ID, zero data and SLVERR, with RLAST only on beat AxLEN.
  error_beat_fields :
  assert property (s_rvalid && s_rerror |-> error_beat_ok);

  rd_err_done_while_valid :
  assert property (rd_err_done |-> rd_err_valid);

  rd_err_done_completes :
  assert property (rd_err_done |-> rd_complete);

  rd_complete_on_rlast :
  assert property (rd_complete == (s_r_take && s_rlast));

  m_r_blocked_during_error :
  assert property (!r_error_idle |-> !m_rready);

  error_between_bursts :
  assert property (r_error_send |-> !r_burst_open_q);

  // The address channel raises err_valid only once every earlier read has completed and issues
  // nothing later until err_done, so no downstream beat can arrive.
  no_downstream_r_during_error :
  assert property (rd_err_valid |-> !m_rvalid);

  // UPSTREAM B
  s_b_valid_known :
  assert property (!$isunknown(s_bvalid));

  s_b_held_until_ready :
  assert property (s_bvalid && !s_bready |=> s_bvalid && $stable(s_b_beat));

  error_b_fields :
  assert property (s_bvalid && s_berror |-> error_b_ok);

  error_b_after_drop :
  assert property (b_error_push |-> wr_err_valid && (drop_count_q != '0));

  drop_count_bound :
  assert property (drop_count_q <= OPEN_LIMIT);

  drop_count_no_overflow :
  assert property (drop_done && !b_error_push |-> drop_count_q < OPEN_LIMIT);

  wr_err_done_while_valid :
  assert property (wr_err_done |-> wr_err_valid);

  wr_err_done_completes :
  assert property (wr_err_done |-> wr_complete);

  wr_complete_on_b :
  assert property (wr_complete == s_b_take);

  m_b_blocked_during_error :
  assert property (!b_error_idle |-> !m_bready);

  no_downstream_b_during_error :
  assert property (wr_err_valid |-> !m_bvalid);

  // COVERAGE
  error_read_stalled :
  cover property (s_rvalid && s_rerror && !s_rlast && !s_rready);

  error_read_long :
  cover property (rd_err_done && (rd_err_len > 8'd3));

  error_reads_back_to_back :
  cover property (rd_err_done ##1 rd_err_valid);

  error_write_dropped_first :
  cover property ($rose(wr_err_valid) && (drop_count_q != '0));

  error_write_dropped_later :
  cover property (wr_err_valid && (drop_count_q == '0) ##1 drop_done);

  downstream_error_passed :
  cover property (s_r_take && !s_rerror && (s_rresp != AXI_RESP_OKAY));

  downstream_b_error_passed :
  cover property (s_b_take && !s_berror && (s_bresp != AXI_RESP_OKAY));

`endif

endmodule
