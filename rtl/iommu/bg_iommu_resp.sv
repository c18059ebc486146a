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

  localparam logic [OPEN_COUNT_WIDTH-1:0] COUNT_ONE = OPEN_COUNT_WIDTH'(1);

  typedef enum logic [1:0] {
    ERROR_IDLE,  // downstream responses pass
    ERROR_SEND,  // error beats go into the slice
    ERROR_WAIT   // last error beat in the slice, waiting for its upstream handshake
  } error_state_e;

  typedef struct packed {
    logic                      error;  // made by the block, not by the subordinate
    logic [ID_WIDTH-1:0]       id;
    logic [DMA_DATA_WIDTH-1:0] data;
    logic [1:0]                resp;
    logic                      last;
  } r_beat_t;

  typedef struct packed {
    logic                error;
    logic [ID_WIDTH-1:0] id;
    logic [1:0]          resp;
  } b_beat_t;

  // R PATH
  error_state_e r_state_q;
  logic r_burst_open_q;  // downstream burst between first and last beat
  logic r_burst_open_next;
  logic [AXI_LEN_WIDTH-1:0] r_error_beat_q;
  logic r_error_last;
  logic m_r_take;
  logic r_in_valid;
  logic r_in_ready;
  r_beat_t r_in_beat;
  r_beat_t r_out_beat;
  logic s_r_last_take;

  // B PATH
  error_state_e b_state_q;
  logic [OPEN_COUNT_WIDTH-1:0] drop_count_q;  // dropped bursts not yet answered
  logic b_error_push;
  logic b_in_valid;
  logic b_in_ready;
  b_beat_t b_in_beat;
  b_beat_t b_out_beat;
  logic s_b_take;

  // DOWNSTREAM BURST TRACKING
  // An error response waits for the end of a downstream burst, so R beats are never interleaved
  // inside one burst.
  assign m_rready          = r_in_ready && (r_state_q == ERROR_IDLE);
  assign m_r_take          = m_rvalid && m_rready;
  assign r_burst_open_next = m_r_take ? !m_rlast : r_burst_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) r_burst_open_q <= 1'b0;
    else r_burst_open_q <= r_burst_open_next;
  end

  // READ ERROR BEATS
  assign r_error_last = r_error_beat_q == rd.err_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_state_q      <= ERROR_IDLE;
      r_error_beat_q <= '0;
    end else begin
      case (r_state_q)
        ERROR_IDLE: begin
          if (rd.err_valid && !r_burst_open_next) r_state_q <= ERROR_SEND;
        end
        ERROR_SEND: begin
          if (r_in_ready && r_error_last) begin
            r_state_q      <= ERROR_WAIT;
            r_error_beat_q <= '0;
          end else if (r_in_ready) begin
            r_error_beat_q <= r_error_beat_q + 1'b1;
          end
        end
        ERROR_WAIT: begin
          if (rd.err_done) r_state_q <= ERROR_IDLE;
        end
        default: r_state_q <= ERROR_IDLE;
      endcase
    end
  end

  // R SLICE
  always_comb begin
    if (r_state_q == ERROR_SEND) begin
      r_in_valid = 1'b1;
      r_in_beat = '{
          error: 1'b1,
          id: rd.err_id,
          data: '0,
          resp: AXI_RESP_SLVERR,
          last: r_error_last
      };
    end else begin
      r_in_valid = m_rvalid && (r_state_q == ERROR_IDLE);
      r_in_beat  = '{error: 1'b0, id: m_rid, data: m_rdata, resp: m_rresp, last: m_rlast};
    end
  end

  bg_iommu_slice #(
      .WIDTH($bits(r_beat_t))
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_in_valid),
      .in_ready (r_in_ready),
      .in_data  (r_in_beat),
      .out_valid(s_rvalid),
      .out_ready(s_rready),
      .out_data (r_out_beat)
  );

  assign s_rid         = r_out_beat.id;
  assign s_rdata       = r_out_beat.data;
  assign s_rresp       = r_out_beat.resp;
  assign s_rlast       = r_out_beat.last;

  assign s_r_last_take = s_rvalid && s_rready && r_out_beat.last;
  assign rd.complete   = s_r_last_take;
  assign rd.err_done   = s_r_last_take && r_out_beat.error;

  // WRITE ERROR RESPONSE
  // A drop is counted when the last W beat of an error AW is taken, which can be before or after
  // that AW reaches the head of its channel. Drops come in AW order, so a non-zero count means the
  // head error AW has had all its beats.
  assign b_error_push  = (b_state_q == ERROR_SEND) && b_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_state_q <= ERROR_IDLE;
    end else begin
      case (b_state_q)
        ERROR_IDLE: begin
          if (wr.err_valid && (drop_count_q != '0)) b_state_q <= ERROR_SEND;
        end
        ERROR_SEND: begin
          if (b_in_ready) b_state_q <= ERROR_WAIT;
        end
        ERROR_WAIT: begin
          if (wr.err_done) b_state_q <= ERROR_IDLE;
        end
        default: b_state_q <= ERROR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) drop_count_q <= '0;
    else if (drop_done && !b_error_push) drop_count_q <= drop_count_q + COUNT_ONE;
    else if (!drop_done && b_error_push) drop_count_q <= drop_count_q - COUNT_ONE;
  end

  // B SLICE
  assign m_bready = b_in_ready && (b_state_q == ERROR_IDLE);

  always_comb begin
    if (b_state_q == ERROR_SEND) begin
      b_in_valid = 1'b1;
      b_in_beat  = '{error: 1'b1, id: wr.err_id, resp: AXI_RESP_SLVERR};
    end else begin
      b_in_valid = m_bvalid && (b_state_q == ERROR_IDLE);
      b_in_beat  = '{error: 1'b0, id: m_bid, resp: m_bresp};
    end
  end

  bg_iommu_slice #(
      .WIDTH($bits(b_beat_t))
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_in_valid),
      .in_ready (b_in_ready),
      .in_data  (b_in_beat),
      .out_valid(s_bvalid),
      .out_ready(s_bready),
      .out_data (b_out_beat)
  );

  assign s_bid       = b_out_beat.id;
  assign s_bresp     = b_out_beat.resp;

  assign s_b_take    = s_bvalid && s_bready;
  assign wr.complete = s_b_take;
  assign wr.err_done = s_b_take && b_out_beat.error;

endmodule
