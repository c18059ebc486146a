// Miter of the port against a mutated copy, with equal inputs and a shared starting state.
module bg_port_miter
  import bg_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES = 2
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

  localparam int unsigned QUEUE_DEPTH = 2;

  bg_inval_if inval ();
  bg_slot_if gold_slot ();
  bg_slot_if gate_slot ();

  logic                   gold_req_ready;
  logic                   gold_rsp_valid;
  logic [PADDR_WIDTH-1:0] gold_rsp_paddr;
  logic [            1:0] gold_rsp_fault;
  logic                   gold_empty;
  logic                   gold_fence_hold;

  logic                   gate_req_ready;
  logic                   gate_rsp_valid;
  logic [PADDR_WIDTH-1:0] gate_rsp_paddr;
  logic [            1:0] gate_rsp_fault;
  logic                   gate_empty;
  logic                   gate_fence_hold;

  // SHARED INPUTS
  assign inval.accept           = fence_accept;
  assign inval.use_vaddr        = fence_use_vaddr;
  assign inval.use_asid         = fence_use_asid;
  assign inval.vpn              = fence_vpn;
  assign inval.asid             = fence_asid;
  assign inval.epoch            = epoch;
  assign inval.running          = running;
  assign inval.clear_all        = clear_all;
  assign inval.stlb_done        = '0;

  assign gold_slot.fill_valid   = fill_valid;
  assign gold_slot.fill_paddr   = fill_paddr;
  assign gold_slot.fill_fault   = fill_fault;
  assign gold_slot.refill_valid = refill_valid;
  assign gold_slot.refill_leaf  = refill_leaf;

  assign gate_slot.fill_valid   = fill_valid;
  assign gate_slot.fill_paddr   = fill_paddr;
  assign gate_slot.fill_fault   = fill_fault;
  assign gate_slot.refill_valid = refill_valid;
  assign gate_slot.refill_leaf  = refill_leaf;

  // COPIES
  bg_port #(
      .UTLB_ENTRIES(UTLB_ENTRIES)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (gold_req_ready),
      .req_vaddr (req_vaddr),
      .req_access(req_access),
      .req_priv  (req_priv),
      .req_sum   (req_sum),
      .req_mxr   (req_mxr),
      .rsp_valid (gold_rsp_valid),
      .rsp_ready (rsp_ready),
      .rsp_paddr (gold_rsp_paddr),
      .rsp_fault (gold_rsp_fault),
      .satp      (satp),
      .closed    (closed),
      .slot      (gold_slot),
      .inval     (inval),
      .empty     (gold_empty),
      .fence_hold(gold_fence_hold)
  );

  bg_port #(
      .UTLB_ENTRIES(UTLB_ENTRIES)
  ) u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (gate_req_ready),
      .req_vaddr (req_vaddr),
      .req_access(req_access),
      .req_priv  (req_priv),
      .req_sum   (req_sum),
      .req_mxr   (req_mxr),
      .rsp_valid (gate_rsp_valid),
      .rsp_ready (rsp_ready),
      .rsp_paddr (gate_rsp_paddr),
      .rsp_fault (gate_rsp_fault),
      .satp      (satp),
      .closed    (closed),
      .slot      (gate_slot),
      .inval     (inval),
      .empty     (gate_empty),
      .fence_hold(gate_fence_hold)
  );

  // STATE AGREEMENT
  // Every register agrees, except the passthrough flag of an entry that is not valid.
  logic queue_agrees;
  logic utlb_agrees;
  logic state_agrees;

  always_comb begin
    queue_agrees = (u_gold.entry_valid_q == u_gate.entry_valid_q) &&
        (u_gold.entry_done_q == u_gate.entry_done_q) &&
        (u_gold.entry_replays_q == u_gate.entry_replays_q) &&
        (u_gold.entry_satp_left_q == u_gate.entry_satp_left_q) &&
        (u_gold.entry_request_q == u_gate.entry_request_q) &&
        (u_gold.entry_result_q == u_gate.entry_result_q) &&
        (u_gold.req_ready_q == u_gate.req_ready_q);
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      if (u_gold.entry_valid_q[index] &&
          (u_gold.entry_passthrough_q[index] != u_gate.entry_passthrough_q[index])) begin
        queue_agrees = 1'b0;
      end
    end
  end

  assign utlb_agrees = (u_gold.u_utlb.entry_valid_q == u_gate.u_utlb.entry_valid_q) &&
      (u_gold.u_utlb.entry_vpn_q == u_gate.u_utlb.entry_vpn_q) &&
      (u_gold.u_utlb.entry_global_q == u_gate.u_utlb.entry_global_q) &&
      (u_gold.u_utlb.entry_size_q == u_gate.u_utlb.entry_size_q) &&
      (u_gold.u_utlb.entry_ppn_q == u_gate.u_utlb.entry_ppn_q) &&
      (u_gold.u_utlb.entry_perm_q == u_gate.u_utlb.entry_perm_q) &&
      (u_gold.u_utlb.satp_copy_q == u_gate.u_utlb.satp_copy_q) &&
      (u_gold.u_utlb.plru_q == u_gate.u_utlb.plru_q);

  assign state_agrees = queue_agrees && utlb_agrees;

  // STARTING STATE
  // The harness alone relies on an initial value, to mark the first cycle.
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (state_agrees);
  end

  // EQUAL STATE AND OUTPUTS
  always_comb begin
    assert (state_agrees);

    assert (gold_req_ready == gate_req_ready);
    assert (gold_rsp_valid == gate_rsp_valid);
    assert (gold_rsp_paddr == gate_rsp_paddr);
    assert (gold_rsp_fault == gate_rsp_fault);
    assert (gold_empty == gate_empty);
    assert (gold_fence_hold == gate_fence_hold);

    assert (gold_slot.pend_valid == gate_slot.pend_valid);
    assert (gold_slot.pend_vaddr == gate_slot.pend_vaddr);
    assert (gold_slot.pend_access == gate_slot.pend_access);
    assert (gold_slot.pend_priv == gate_slot.pend_priv);
    assert (gold_slot.pend_sum == gate_slot.pend_sum);
    assert (gold_slot.pend_mxr == gate_slot.pend_mxr);
    assert (gold_slot.pend_satp == gate_slot.pend_satp);
    assert (gold_slot.pend_satp_left == gate_slot.pend_satp_left);
  end

endmodule

// The mutated port comes from its own library, so both copies keep the name bg_port.
config bg_port_miter_config;
  design work.bg_port_miter;
  default liblist work;
  instance bg_port_miter.u_gate liblist gate work;
endconfig
