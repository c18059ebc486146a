// Formal harness for one port and its micro-TLB with free neighbours.
module bg_port_formal
  import bg_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES   = 4,
    parameter bit          CHECK_BOUNDS   = 1'b0,
    parameter int unsigned FILL_BOUND     = 8,
    parameter int unsigned READY_BOUND    = 0,
    parameter int unsigned RESPONSE_BOUND = 32
) (
    input logic clk,
    input logic rst_n,

    // HART
    input logic                      req_valid,
    input logic    [VADDR_WIDTH-1:0] req_vaddr,
    input access_e                   req_access,
    input priv_e                     req_priv,
    input logic                      req_sum,
    input logic                      req_mxr,
    input logic                      rsp_ready,
    input satp_t                     satp,
    input logic                      closed,

    // MISS TRACKER
    input logic                     fill_valid,
    input logic   [PADDR_WIDTH-1:0] fill_paddr,
    input fault_e                   fill_fault,
    input logic                     refill_valid,
    input leaf_t                    refill_leaf,

    // ORDERING ENGINE
    input logic [  NUM_HARTS-1:0]                 fence_accept,
    input logic [  NUM_HARTS-1:0]                 fence_use_vaddr,
    input logic [  NUM_HARTS-1:0]                 fence_use_asid,
    input logic [  NUM_HARTS-1:0][ VPN_WIDTH-1:0] fence_vpn,
    input logic [  NUM_HARTS-1:0][ASID_WIDTH-1:0] fence_asid,
    input logic [EPOCH_WIDTH-1:0]                 epoch,
    input logic                                   running,
    input logic                                   clear_all
);

  bg_slot_if slot ();
  bg_inval_if inval ();

  logic                   req_ready;
  logic                   rsp_valid;
  logic [PADDR_WIDTH-1:0] rsp_paddr;
  logic [            1:0] rsp_fault;
  logic                   empty;
  logic                   fence_hold;

  assign slot.fill_valid   = fill_valid;
  assign slot.fill_paddr   = fill_paddr;
  assign slot.fill_fault   = fill_fault;
  assign slot.refill_valid = refill_valid;
  assign slot.refill_leaf  = refill_leaf;

  assign inval.accept      = fence_accept;
  assign inval.use_vaddr   = fence_use_vaddr;
  assign inval.use_asid    = fence_use_asid;
  assign inval.vpn         = fence_vpn;
  assign inval.asid        = fence_asid;
  assign inval.epoch       = epoch;
  assign inval.running     = running;
  assign inval.clear_all   = clear_all;
  assign inval.stlb_done   = '0;

  bg_port #(
      .UTLB_ENTRIES(UTLB_ENTRIES)
  ) u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_vaddr (req_vaddr),
      .req_access(req_access),
      .req_priv  (req_priv),
      .req_sum   (req_sum),
      .req_mxr   (req_mxr),
      .rsp_valid (rsp_valid),
      .rsp_ready (rsp_ready),
      .rsp_paddr (rsp_paddr),
      .rsp_fault (rsp_fault),
      .satp      (satp),
      .closed    (closed),
      .slot      (slot),
      .inval     (inval),
      .empty     (empty),
      .fence_hold(fence_hold)
  );

  // RESET
  // The harness alone relies on an initial value, to start the trace in reset.
  logic started_q = 1'b0;
  logic previous_accept_q;
  logic previous_hold_q;

  always_ff @(posedge clk) begin
    started_q         <= 1'b1;
    previous_accept_q <= rst_n && (|fence_accept);
    previous_hold_q   <= rst_n && fence_hold;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // NEIGHBOUR RULES
  always_comb begin
    // Hart
    assume (req_access != access_e'(2'd3));
    assume (req_priv != priv_e'(2'd2));

    // Miss tracker: one fill for the oldest pending entry, never in an acceptance cycle, with
    // the page offset of that entry
    assume (!fill_valid || slot.pend_valid);
    assume (!(fill_valid && (|fence_accept)));
    assume (!refill_valid || fill_valid);
    assume (fill_fault != fault_e'(2'd3));
    assume (!fill_valid || (fill_fault != FAULT_NONE) ||
            (fill_paddr[PAGE_OFFSET_WIDTH-1:0] == slot.pend_vaddr[PAGE_OFFSET_WIDTH-1:0]));

    // Ordering engine: ready drops for a cycle after every acceptance and while hold is high
    assume (!(|fence_accept) || (!previous_accept_q && !previous_hold_q));

    // Q-Channel: the wake clear comes with the ports closed and empty
    assume (!clear_all || (!req_ready && empty && !(|fence_accept) && !fill_valid));
  end

  // RESPONSE BOUND
  // The miss tracker fills the oldest pending entry at most FILL_BOUND cycles after its first
  // cycle as the oldest pending one or after the last fence acceptance, and the hart takes a
  // response at most READY_BOUND cycles after it is offered. Every request is then answered at
  // most RESPONSE_BOUND cycles after its transfer.
  if (CHECK_BOUNDS) begin : g_bounds
    localparam int unsigned AGE_WIDTH = $clog2(RESPONSE_BOUND + 2);

    typedef logic [AGE_WIDTH-1:0] age_t;

    logic       accept_any;
    logic       request_transfer;
    logic       response_transfer;
    age_t       fill_wait_q;
    age_t       ready_wait_q;
    logic [1:0] held_count_q;
    age_t       oldest_age_q;
    age_t       second_age_q;

    assign accept_any        = |fence_accept;
    assign request_transfer  = req_valid && req_ready;
    assign response_transfer = rsp_valid && rsp_ready;

    function automatic age_t older(age_t age);
      return (age == '1) ? age : age + 1'b1;
    endfunction

    always_ff @(posedge clk) begin
      if (!rst_n || !slot.pend_valid || fill_valid || accept_any) fill_wait_q <= '0;
      else fill_wait_q <= older(fill_wait_q);

      if (!rst_n || !rsp_valid || rsp_ready) ready_wait_q <= '0;
      else ready_wait_q <= older(ready_wait_q);
    end

    always_comb begin
      if (rst_n && slot.pend_valid && (int'(fill_wait_q) >= FILL_BOUND)) begin
        assume (fill_valid || accept_any);
      end
      if (rst_n && rsp_valid && (int'(ready_wait_q) >= READY_BOUND)) assume (rsp_ready);
    end

    // Ages of the two held requests, counted from their transfer to the cycle before their
    // response transfer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_count_q <= '0;
        oldest_age_q <= '0;
        second_age_q <= '0;
      end else begin
        held_count_q <= held_count_q + 2'(request_transfer) - 2'(response_transfer);
        if (response_transfer) begin
          oldest_age_q <= (held_count_q == 2'd2) ? older(second_age_q) : age_t'(1);
          second_age_q <= age_t'(1);
        end else begin
          oldest_age_q <= (held_count_q == 2'd0) ? age_t'(1) : older(oldest_age_q);
          second_age_q <= (held_count_q == 2'd2) ? older(second_age_q) : age_t'(1);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        bound_held_response : assert (!response_transfer || (held_count_q != 2'd0));
        bound_held_request :
        assert (!request_transfer || (held_count_q != 2'd2) || response_transfer);
        bound_response : assert ((held_count_q == 2'd0) || (int'(oldest_age_q) <= RESPONSE_BOUND));
      end
    end

    // INDUCTION LEMMAS
    // With responses always taken the queue never holds two requests, and the head gains one
    // fill window of FILL_BOUND + 1 cycles per replay.
    if (READY_BOUND == 0) begin : g_lemmas
      logic head_pending;

      assign head_pending = u_port.entry_valid_q[0] && !u_port.entry_done_q[0];

      always_comb begin
        if (rst_n) begin
          assert (!u_port.entry_valid_q[1]);
          assert (held_count_q == 2'(u_port.entry_valid_q[0]));
          assert (slot.pend_valid == head_pending);
          if (slot.pend_valid) assert (int'(fill_wait_q) <= FILL_BOUND);
          if (head_pending) begin
            assert (int'(u_port.entry_replays_q[0]) <= 2);
            assert (int'(oldest_age_q) <= int'(u_port.entry_replays_q[0]) * (FILL_BOUND + 1) +
                    int'(fill_wait_q) + 1);
            if (u_port.entry_replays_q[0] == 2'd2) assert (previous_hold_q || previous_accept_q);
          end
        end
      end
    end
  end

endmodule
