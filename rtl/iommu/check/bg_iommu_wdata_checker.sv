// Assertions on the W router: outcome FIFO bounds, beat count against WLAST, downstream stability.
module bg_iommu_wdata_checker
  import bg_iommu_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_wvalid,
    input logic                        s_wready,
    input logic                        s_wlast,
    input logic                        m_wvalid,
    input logic                        m_wready,
    input logic [  DMA_DATA_WIDTH-1:0] m_wdata,
    input logic [  DMA_STRB_WIDTH-1:0] m_wstrb,
    input logic                        m_wlast,
    input logic                        aw_accept,
    input logic                        push,
    input logic                        drop_done,
    input logic                        owed,
    input logic [OPEN_COUNT_WIDTH-1:0] outcome_count_q,
    input logic [OPEN_COUNT_WIDTH-1:0] owed_count_q,
    input logic                        head_known,
    input logic                        head_drop,
    input logic                        head_last,
    input logic                        burst_done
);

  localparam logic [OPEN_COUNT_WIDTH-1:0] OPEN_LIMIT = OPEN_COUNT_WIDTH'(MAX_OPEN);
  localparam int unsigned W_BEAT_WIDTH = DMA_DATA_WIDTH + DMA_STRB_WIDTH + 1;

  logic                    w_take;
  logic [W_BEAT_WIDTH-1:0] m_w_beat;

  assign w_take   = s_wvalid && s_wready;
  assign m_w_beat = {m_wdata, m_wstrb, m_wlast};

`ifdef FORMAL

  logic                    past_m_w_waiting_q;
  logic [W_BEAT_WIDTH-1:0] past_m_w_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_m_w_waiting_q <= 1'b0;
      past_m_w_beat_q    <= '0;
    end else begin
      past_m_w_waiting_q <= m_wvalid && !m_wready;
      past_m_w_beat_q    <= m_w_beat;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!past_m_w_waiting_q || (m_wvalid && (m_w_beat == past_m_w_beat_q)));
      assert (outcome_count_q <= OPEN_LIMIT);
      assert (!push || burst_done || (outcome_count_q < OPEN_LIMIT));
      assert (owed_count_q <= OPEN_LIMIT);
      assert (!aw_accept || burst_done || (owed_count_q < OPEN_LIMIT));
      assert (outcome_count_q <= owed_count_q);
      assert (!s_wready || head_known);
      assert (!w_take || (s_wlast == head_last));
      assert (drop_done == (burst_done && head_drop));
      assert (owed == (owed_count_q != '0));
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || ($time == 0));

  // DOWNSTREAM W
  m_w_valid_known :
  assert property (!$isunknown(m_wvalid));

  m_w_held_until_ready :
  assert property (m_wvalid && !m_wready |=> m_wvalid && $stable(m_w_beat));

  // OUTCOME FIFO AND OWED COUNT
  outcome_count_bound :
  assert property (outcome_count_q <= OPEN_LIMIT);

  outcome_no_overflow :
  assert property (push && !burst_done |-> outcome_count_q < OPEN_LIMIT);

  owed_count_bound :
  assert property (owed_count_q <= OPEN_LIMIT);

  owed_no_overflow :
  assert property (aw_accept && !burst_done |-> owed_count_q < OPEN_LIMIT);

  // Every outcome belongs to an accepted AW whose burst has not finished.
  outcome_after_accept :
  assert property (outcome_count_q <= owed_count_q);

  owed_flag :
  assert property (owed == (owed_count_q != '0));

  // UPSTREAM W
  ready_needs_outcome :
  assert property (s_wready |-> head_known);

  wlast_matches_count :
  assert property (w_take |-> s_wlast == head_last);

  drop_done_on_last_dropped_beat :
  assert property (drop_done == (burst_done && head_drop));

  // COVERAGE
  outcome_fifo_full :
  cover property (outcome_count_q == OPEN_LIMIT);

  beat_waits_for_outcome :
  cover property (s_wvalid && !head_known);

  drop_then_forward :
  cover property (drop_done ##1 w_take && !head_drop);

  forward_then_drop :
  cover property (burst_done && !head_drop ##1 w_take && head_drop);

  forward_beat_stalled :
  cover property (s_wvalid && head_known && !head_drop && !s_wready);

`endif

endmodule
