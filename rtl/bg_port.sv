// Translation port: request handshake, micro-TLB lookup and the in-order response queue.
module bg_port
  import bg_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES = 8,
    // The port logic is the same for every port, and the index only names the instance.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PORT_INDEX   = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                req_valid,
    output logic                                req_ready,
    input  logic              [VADDR_WIDTH-1:0] req_vaddr,
    input  access_e                             req_access,
    input  priv_e                               req_priv,
    input  logic                                req_sum,
    input  logic                                req_mxr,
    output logic                                rsp_valid,
    input  logic                                rsp_ready,
    output logic              [PADDR_WIDTH-1:0] rsp_paddr,
    output logic              [            1:0] rsp_fault,
    input  satp_t                               satp,
    input  logic                                closed,
           bg_slot_if.port                      slot,
           bg_inval_if.member                   inval,
    output logic                                empty,
    output logic                                fence_hold
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_INDEX_WIDTH = $clog2(QUEUE_DEPTH);
  localparam logic [REPLAY_WIDTH-1:0] REPLAY_LIMIT = REPLAY_WIDTH'(2);

  typedef struct packed {
    logic [VADDR_WIDTH-1:0] vaddr;
    access_e access;
    priv_e                  priv;
    logic                   sum;
    logic                   mxr;
    satp_t                  satp;
  } request_t;

  typedef struct packed {
    logic [PADDR_WIDTH-1:0] paddr;
    fault_e                 fault;
  } result_t;

  // QUEUE STATE
  logic     [      QUEUE_DEPTH-1:0]                   entry_valid_q;
  logic     [      QUEUE_DEPTH-1:0]                   entry_done_q;  // valid and translated
  logic     [      QUEUE_DEPTH-1:0]                   entry_passthrough_q;
  logic     [      QUEUE_DEPTH-1:0]                   entry_satp_left_q;
  logic     [      QUEUE_DEPTH-1:0][REPLAY_WIDTH-1:0] entry_replays_q;
  request_t [      QUEUE_DEPTH-1:0]                   entry_request_q;
  result_t  [      QUEUE_DEPTH-1:0]                   entry_result_q;
  logic                                               req_ready_q;

  logic     [      QUEUE_DEPTH-1:0]                   entry_valid_next;
  logic     [      QUEUE_DEPTH-1:0]                   entry_done_next;
  logic     [      QUEUE_DEPTH-1:0]                   entry_passthrough_next;
  logic     [      QUEUE_DEPTH-1:0]                   entry_satp_left_next;
  logic     [      QUEUE_DEPTH-1:0][REPLAY_WIDTH-1:0] entry_replays_next;
  request_t [      QUEUE_DEPTH-1:0]                   entry_request_next;
  result_t  [      QUEUE_DEPTH-1:0]                   entry_result_next;
  logic     [      QUEUE_DEPTH-1:0]                   entry_request_load;
  logic     [      QUEUE_DEPTH-1:0]                   entry_result_load;
  logic                                               req_ready_next;

  // HANDSHAKES AND EVENTS
  logic                                               fence_accept;
  logic                                               push;
  logic                                               pop;
  logic                                               fill_write;
  logic                                               refill_offer;
  logic     [      QUEUE_DEPTH-1:0]                   entry_pending;
  logic     [QUEUE_INDEX_WIDTH-1:0]                   pend_index;
  logic                                               pend_valid;

  // INCOMING REQUEST
  logic                                               passthrough;
  logic                                               utlb_hit;
  leaf_t                                              utlb_leaf;
  request_t                                           incoming_request;
  result_t                                            incoming_result;
  logic                                               incoming_done;

  assign fence_accept = |inval.accept;
  assign push         = req_valid && req_ready_q;
  assign pop          = entry_done_q[0] && rsp_ready;

  // OLDEST PENDING ENTRY
  always_comb begin
    pend_valid = 1'b0;
    pend_index = '0;
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      entry_pending[index] = entry_valid_q[index] && !entry_done_q[index];
      if (entry_pending[index] && !pend_valid) begin
        pend_valid = 1'b1;
        pend_index = QUEUE_INDEX_WIDTH'(index);
      end
    end
  end

  assign slot.pend_valid     = pend_valid;
  assign slot.pend_vaddr     = entry_request_q[pend_index].vaddr;
  assign slot.pend_access    = entry_request_q[pend_index].access;
  assign slot.pend_priv      = entry_request_q[pend_index].priv;
  assign slot.pend_sum       = entry_request_q[pend_index].sum;
  assign slot.pend_mxr       = entry_request_q[pend_index].mxr;
  assign slot.pend_satp      = entry_request_q[pend_index].satp;
  assign slot.pend_satp_left = entry_satp_left_q[pend_index];

  // A fill that arrives with a fence acceptance belongs to the old epoch, so it is dropped and
  // the entry stays pending.
  assign fill_write          = slot.fill_valid && pend_valid && !fence_accept;
  assign refill_offer        = slot.fill_valid && slot.refill_valid && pend_valid;

  // MICRO-TLB
  assign passthrough         = (req_priv == PRIV_M) || !satp_is_sv39(satp);

  bg_utlb #(
      .ENTRIES(UTLB_ENTRIES)
  ) u_utlb (
      .clk            (clk),
      .rst_n          (rst_n),
      .satp           (satp),
      .lookup_vpn     (req_vaddr[VADDR_WIDTH-1:PAGE_OFFSET_WIDTH]),
      .lookup_hit     (utlb_hit),
      .lookup_leaf    (utlb_leaf),
      .lookup_touch   (push && !passthrough && utlb_hit),
      .refill_valid   (refill_offer),
      .refill_satp    (slot.pend_satp),
      .refill_leaf    (slot.refill_leaf),
      .fence_accept   (inval.accept),
      .fence_use_vaddr(inval.use_vaddr),
      .fence_use_asid (inval.use_asid),
      .fence_vpn      (inval.vpn),
      .fence_asid     (inval.asid),
      .clear_all      (inval.clear_all)
  );

  // INCOMING ENTRY
  always_comb begin
    incoming_request.vaddr  = req_vaddr;
    incoming_request.access = req_access;
    incoming_request.priv   = req_priv;
    incoming_request.sum    = req_sum;
    incoming_request.mxr    = req_mxr;
    incoming_request.satp   = satp;

    if (passthrough) begin
      incoming_result.paddr = PADDR_WIDTH'(req_vaddr);
      incoming_result.fault = FAULT_NONE;
    end else begin
      incoming_result.paddr = leaf_paddr(utlb_leaf, req_vaddr);
      incoming_result.fault = perm_check(utlb_leaf.perm, req_access, req_priv, req_sum, req_mxr);
    end
  end

  // A hit taken in a fence acceptance cycle may come from an entry the fence drops.
  assign incoming_done = passthrough || (utlb_hit && !fence_accept);

  // QUEUE UPDATE
  always_comb begin
    logic        [QUEUE_DEPTH-1:0]                   done_updated;
    logic        [QUEUE_DEPTH-1:0][REPLAY_WIDTH-1:0] replays_updated;
    result_t     [QUEUE_DEPTH-1:0]                   result_updated;
    logic        [QUEUE_DEPTH-1:0]                   result_written;
    logic        [QUEUE_DEPTH-1:0]                   satp_left_updated;
    int unsigned                                     push_position;

    // Fill and fence in place
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      done_updated[index] = entry_done_q[index];
      replays_updated[index] = entry_replays_q[index];
      result_updated[index] = entry_result_q[index];
      result_written[index] = 1'b0;

      // A satp that leaves and comes back compares equal again, so the departure is kept.
      satp_left_updated[index] = entry_satp_left_q[index] ||
          (entry_valid_q[index] && (satp != entry_request_q[index].satp));

      if (fill_write && (pend_index == QUEUE_INDEX_WIDTH'(index))) begin
        done_updated[index]         = 1'b1;
        replays_updated[index]      = '0;
        result_updated[index].paddr = slot.fill_paddr;
        result_updated[index].fault = slot.fill_fault;
        result_written[index]       = 1'b1;
      end

      if (fence_accept && entry_valid_q[index]) begin
        if (entry_done_q[index] && !entry_passthrough_q[index] && !(index == 0 && pop)) begin
          done_updated[index] = 1'b0;
        end
        if (!done_updated[index] && (replays_updated[index] != REPLAY_LIMIT)) begin
          replays_updated[index] = replays_updated[index] + 1'b1;
        end
      end
    end

    // Shift on pop
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      if (pop) begin
        if (index + 1 < QUEUE_DEPTH) begin
          entry_valid_next[index]       = entry_valid_q[index+1];
          entry_done_next[index]        = done_updated[index+1];
          entry_passthrough_next[index] = entry_passthrough_q[index+1];
          entry_satp_left_next[index]   = satp_left_updated[index+1];
          entry_replays_next[index]     = replays_updated[index+1];
          entry_request_next[index]     = entry_request_q[index+1];
          entry_result_next[index]      = result_updated[index+1];
          entry_request_load[index]     = entry_valid_q[index+1];
          entry_result_load[index]      = entry_valid_q[index+1];
        end else begin
          entry_valid_next[index]       = 1'b0;
          entry_done_next[index]        = 1'b0;
          entry_passthrough_next[index] = 1'b0;
          entry_satp_left_next[index]   = 1'b0;
          entry_replays_next[index]     = '0;
          entry_request_next[index]     = entry_request_q[index];
          entry_result_next[index]      = entry_result_q[index];
          entry_request_load[index]     = 1'b0;
          entry_result_load[index]      = 1'b0;
        end
      end else begin
        entry_valid_next[index]       = entry_valid_q[index];
        entry_done_next[index]        = done_updated[index];
        entry_passthrough_next[index] = entry_passthrough_q[index];
        entry_satp_left_next[index]   = satp_left_updated[index];
        entry_replays_next[index]     = replays_updated[index];
        entry_request_next[index]     = entry_request_q[index];
        entry_result_next[index]      = result_updated[index];
        entry_request_load[index]     = 1'b0;
        entry_result_load[index]      = result_written[index];
      end
    end

    // Push behind the remaining entries
    push_position = 0;
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      if (entry_valid_next[index]) push_position = index + 1;
    end

    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      if (push && (push_position == index)) begin
        entry_valid_next[index]       = 1'b1;
        entry_done_next[index]        = incoming_done;
        entry_passthrough_next[index] = passthrough;
        entry_satp_left_next[index]   = 1'b0;
        entry_replays_next[index]     = incoming_done ? '0 : REPLAY_WIDTH'(fence_accept);
        entry_request_next[index]     = incoming_request;
        entry_result_next[index]      = incoming_result;
        entry_request_load[index]     = 1'b1;
        entry_result_load[index]      = 1'b1;
      end
    end
  end

  // Ready needs a free entry after this edge and no pending newest entry, because a pending
  // newest entry would let a later hit overtake it.
  always_comb begin
    logic newest_pending;
    newest_pending = 1'b0;
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      if (entry_valid_next[index]) newest_pending = !entry_done_next[index];
    end
    req_ready_next = !closed && !entry_valid_next[QUEUE_DEPTH-1] && !newest_pending;
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q       <= '0;
      entry_done_q        <= '0;
      entry_passthrough_q <= '0;
      entry_satp_left_q   <= '0;
      entry_replays_q     <= '0;
      req_ready_q         <= 1'b0;
    end else begin
      entry_valid_q       <= entry_valid_next;
      entry_done_q        <= entry_done_next;
      entry_passthrough_q <= entry_passthrough_next;
      entry_satp_left_q   <= entry_satp_left_next;
      entry_replays_q     <= entry_replays_next;
      req_ready_q         <= req_ready_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      if (entry_request_load[index]) entry_request_q[index] <= entry_request_next[index];
      if (entry_result_load[index]) entry_result_q[index] <= entry_result_next[index];
    end
  end

  // OUTPUTS
  assign req_ready = req_ready_q;
  assign rsp_valid = entry_done_q[0];
  assign rsp_paddr = entry_result_q[0].paddr;
  assign rsp_fault = entry_result_q[0].fault;

  assign empty     = !entry_valid_q[0];

  always_comb begin
    fence_hold = 1'b0;
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      if (entry_pending[index] && (entry_replays_q[index] == REPLAY_LIMIT)) fence_hold = 1'b1;
    end
  end

endmodule
