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

  localparam int unsigned SLOT_WIDTH = $clog2(MAX_OPEN);
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(MAX_OPEN - 1);
  localparam logic [OPEN_COUNT_WIDTH-1:0] COUNT_ONE = OPEN_COUNT_WIDTH'(1);

  typedef struct packed {
    logic                     drop;
    logic [AXI_LEN_WIDTH-1:0] len;
  } outcome_t;

  typedef struct packed {
    logic [DMA_DATA_WIDTH-1:0] data;
    logic [DMA_STRB_WIDTH-1:0] strb;
    logic                      last;
  } w_beat_t;

  outcome_t outcome_q[MAX_OPEN];
  logic [SLOT_WIDTH-1:0] write_slot_q;
  logic [SLOT_WIDTH-1:0] read_slot_q;
  logic [OPEN_COUNT_WIDTH-1:0] outcome_count_q;
  logic [OPEN_COUNT_WIDTH-1:0] owed_count_q;  // accepted AWs whose last beat is not yet taken
  logic [AXI_LEN_WIDTH-1:0] beat_q;  // beats of the head burst taken so far
  outcome_t head;
  logic head_known;
  logic head_last;
  logic w_take;
  logic burst_done;
  logic forward_valid;
  logic forward_ready;
  w_beat_t forward_beat;
  w_beat_t slice_beat;

  // OUTCOME FIFO
  // The address channel opens at most MAX_OPEN writes, so the FIFO never overflows.
  assign head       = outcome_q[read_slot_q];
  assign head_known = outcome_count_q != '0;

  always_ff @(posedge clk) begin
    if (wout.push) outcome_q[write_slot_q] <= '{drop: wout.drop, len: wout.len};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot_q    <= '0;
      read_slot_q     <= '0;
      outcome_count_q <= '0;
    end else begin
      if (wout.push) write_slot_q <= (write_slot_q == LAST_SLOT) ? '0 : write_slot_q + 1'b1;
      if (burst_done) read_slot_q <= (read_slot_q == LAST_SLOT) ? '0 : read_slot_q + 1'b1;
      if (wout.push && !burst_done) outcome_count_q <= outcome_count_q + COUNT_ONE;
      else if (!wout.push && burst_done) outcome_count_q <= outcome_count_q - COUNT_ONE;
    end
  end

  // BEAT COUNT
  assign s_wready   = head_known && (head.drop || forward_ready);
  assign w_take     = s_wvalid && s_wready;
  assign head_last  = beat_q == head.len;
  assign burst_done = w_take && head_last;
  assign drop_done  = burst_done && head.drop;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_q <= '0;
    else if (burst_done) beat_q <= '0;
    else if (w_take) beat_q <= beat_q + 1'b1;
  end

  // OWED BURSTS
  always_ff @(posedge clk) begin
    if (!rst_n) owed_count_q <= '0;
    else if (wout.aw_accept && !burst_done) owed_count_q <= owed_count_q + COUNT_ONE;
    else if (!wout.aw_accept && burst_done) owed_count_q <= owed_count_q - COUNT_ONE;
  end

  assign owed = owed_count_q != '0;

  // DOWNSTREAM SLICE
  // Beats of a translated AW go out without waiting for the downstream AWREADY, because a
  // subordinate may hold AWREADY until it sees WVALID.
  assign forward_valid = s_wvalid && head_known && !head.drop;
  assign forward_beat = '{data: s_wdata, strb: s_wstrb, last: s_wlast};

  bg_iommu_slice #(
      .WIDTH($bits(w_beat_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (forward_valid),
      .in_ready (forward_ready),
      .in_data  (forward_beat),
      .out_valid(m_wvalid),
      .out_ready(m_wready),
      .out_data (slice_beat)
  );

  assign m_wdata = slice_beat.data;
  assign m_wstrb = slice_beat.strb;
  assign m_wlast = slice_beat.last;

endmodule
