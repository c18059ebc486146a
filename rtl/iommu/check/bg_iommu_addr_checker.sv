// Assertions on one IOMMU address channel: handshakes, queues, error hand-off and drain hold.
module bg_iommu_addr_checker
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH = 4,
    parameter int unsigned FIFO_DEPTH = 2,
    parameter int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned FILL_WIDTH = $clog2(FIFO_DEPTH + 1),
    localparam int unsigned PAYLOAD_WIDTH = ID_WIDTH + MEM_ADDR_WIDTH + AXI_LEN_WIDTH + 17
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                     s_axvalid,
    input logic                     s_axready,
    input logic                     closed,
    input logic                     core_req_valid,
    input logic                     core_req_ready,
    input logic                     core_rsp_valid,
    input logic                     core_rsp_ready,
    input logic                     m_axvalid,
    input logic                     m_axready,
    input logic [PAYLOAD_WIDTH-1:0] m_payload,
    input logic                     err_valid,
    input logic [     ID_WIDTH-1:0] err_id,
    input logic [AXI_LEN_WIDTH-1:0] err_len,
    input logic                     err_done,
    input logic                     complete,
    input logic                     drain_start,
    input logic                     old_zero,
    input logic                     open,

    // INTERNAL STATE
    input logic [      FILL_WIDTH-1:0] fifo_count_q,
    input logic [      FILL_WIDTH-1:0] queue_count_q,
    input logic                        queue_push,
    input logic                        queue_pop,
    input logic                        head_error,
    input logic                        bypass,
    input logic                        hold_q,
    input logic [OPEN_COUNT_WIDTH-1:0] open_count_q,
    input logic [OPEN_COUNT_WIDTH-1:0] issued_count_q
);

  logic                        accept;
  logic                        take;
  logic                        issue;
  logic                        queue_head_error;
  logic                        counts_over;

  // PREVIOUS CYCLE
  logic                        previous_valid_q;
  logic                        previous_stall_q;  // m_axvalid without m_axready
  logic [   PAYLOAD_WIDTH-1:0] previous_payload_q;
  logic                        previous_error_wait_q;  // err_valid without err_done
  logic [        ID_WIDTH-1:0] previous_err_id_q;
  logic [   AXI_LEN_WIDTH-1:0] previous_err_len_q;

  logic                        payload_held;
  logic                        error_held;

  // REFERENCE DRAIN STATE
  // Kept from the port events alone: taken and not completed, taken and not yet gone from
  // the channel (issued or handed off and done), and the older part of each after cycle D.
  logic [OPEN_COUNT_WIDTH-1:0] taken_open_q;
  logic [OPEN_COUNT_WIDTH-1:0] taken_waiting_q;
  logic [OPEN_COUNT_WIDTH-1:0] old_open_q;
  logic [OPEN_COUNT_WIDTH-1:0] old_waiting_q;
  logic [OPEN_COUNT_WIDTH-1:0] taken_open_next;
  logic [OPEN_COUNT_WIDTH-1:0] taken_waiting_next;
  logic                        leave;
  logic                        new_leaves;
  logic                        new_handed_off;

  assign accept = s_axvalid && s_axready;
  assign take = core_rsp_valid && core_rsp_ready;
  assign issue = m_axvalid && m_axready;
  assign queue_head_error = (queue_count_q != '0) && head_error;
  assign leave = issue || err_done;
  assign counts_over = (open_count_q > OPEN_COUNT_WIDTH'(MAX_OPEN)) ||
      (issued_count_q > open_count_q);

  assign taken_open_next = taken_open_q + OPEN_COUNT_WIDTH'(take) - OPEN_COUNT_WIDTH'(complete);
  assign taken_waiting_next = taken_waiting_q + OPEN_COUNT_WIDTH'(take) - OPEN_COUNT_WIDTH'(leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_valid_q      <= 1'b0;
      previous_stall_q      <= 1'b0;
      previous_error_wait_q <= 1'b0;
      taken_open_q          <= '0;
      taken_waiting_q       <= '0;
      old_open_q            <= '0;
      old_waiting_q         <= '0;
    end else begin
      previous_valid_q      <= 1'b1;
      previous_stall_q      <= m_axvalid && !m_axready;
      previous_error_wait_q <= err_valid && !err_done;
      taken_open_q          <= taken_open_next;
      taken_waiting_q       <= taken_waiting_next;
      if (drain_start) begin
        old_open_q    <= taken_open_next;
        old_waiting_q <= taken_waiting_next;
      end else begin
        if (complete && (old_open_q != '0)) old_open_q <= old_open_q - 1'b1;
        if (leave && (old_waiting_q != '0)) old_waiting_q <= old_waiting_q - 1'b1;
      end
    end
    previous_payload_q <= m_payload;
    previous_err_id_q  <= err_id;
    previous_err_len_q <= err_len;
  end

  assign payload_held = !previous_stall_q || (m_axvalid && (m_payload == previous_payload_q));
  assign error_held = !previous_error_wait_q ||
      (err_valid && (err_id == previous_err_id_q) && (err_len == previous_err_len_q));

  // With older transactions open, only older entries may leave the channel. In cycle D every
  // entry still in the channel is older than the new command, whatever the previous one left.
  assign new_leaves = !drain_start && (old_open_q != '0) && (old_waiting_q == '0) && issue;
  assign new_handed_off = !drain_start && (old_open_q != '0) && (old_waiting_q == '0) && err_valid;

`ifndef FORMAL

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0));

  // UPSTREAM AND CORE HANDSHAKES
  a_ready_low_when_closed :
  assert property (!closed || !s_axready);

  a_core_request_is_upstream :
  assert property ((core_req_valid && core_req_ready) == accept);

  a_fifo_no_overflow :
  assert property (!accept || (fifo_count_q != FILL_WIDTH'(FIFO_DEPTH)));

  a_fifo_no_underflow :
  assert property (!core_rsp_valid || (fifo_count_q != '0));

  a_rsp_ready_with_room :
  assert property (core_rsp_ready == (queue_count_q != FILL_WIDTH'(QUEUE_DEPTH)));

  // DOWNSTREAM ISSUE
  a_payload_held :
  assert property (payload_held);

  a_queue_no_overflow :
  assert property (!queue_push || (queue_count_q != FILL_WIDTH'(QUEUE_DEPTH)));

  a_queue_no_underflow :
  assert property (!queue_pop || (queue_count_q != '0));

  a_bypass_only_empty :
  assert property (!bypass || (queue_count_q == '0));

  a_no_issue_behind_error :
  assert property (!issue || !queue_head_error);

  // ERROR HAND-OFF
  a_error_after_issued_drain :
  assert property (!err_valid || (issued_count_q == '0));

  a_error_held :
  assert property (error_held);

  a_error_done_with_valid :
  assert property (!err_done || err_valid);

  a_error_done_completes :
  assert property (!err_done || complete);

  // COUNTS
  a_counts_in_range :
  assert property (!counts_over);

  a_complete_has_open :
  assert property (!complete || (open_count_q != '0));

  a_open_flag :
  assert property (open == (open_count_q != '0));

  // DRAIN HOLD
  a_no_new_issue_in_hold :
  assert property (!new_leaves);

  a_no_new_error_in_hold :
  assert property (!new_handed_off);

  a_old_zero :
  assert property (old_zero == (old_open_q == '0));

  // COVER
  c_bypass_issue :
  cover property (bypass && m_axready);

  c_queued_issue_after_stall :
  cover property (previous_stall_q && issue && previous_valid_q);

  c_error_hand_off :
  cover property (err_valid && err_done);

  c_hold_with_take :
  cover property (hold_q && take);

  c_old_issue_in_hold :
  cover property (hold_q && issue);

`else

  // Checked on the current values, so the first cycle after reset is covered too.
  always_comb begin
    if (rst_n) begin
      assert (!closed || !s_axready);
      assert ((core_req_valid && core_req_ready) == accept);
      assert (!accept || (fifo_count_q != FILL_WIDTH'(FIFO_DEPTH)));
      assert (!core_rsp_valid || (fifo_count_q != '0));
      assert (core_rsp_ready == (queue_count_q != FILL_WIDTH'(QUEUE_DEPTH)));
      assert (payload_held);
      assert (!queue_push || (queue_count_q != FILL_WIDTH'(QUEUE_DEPTH)));
      assert (!queue_pop || (queue_count_q != '0));
      assert (!bypass || (queue_count_q == '0));
      assert (!issue || !queue_head_error);
      assert (!err_valid || (issued_count_q == '0));
      assert (error_held);
      assert (!counts_over);
      assert (open == (open_count_q != '0));
      assert (!new_leaves);
      assert (!new_handed_off);
      assert (old_zero == (old_open_q == '0));
    end
  end

`endif

endmodule
