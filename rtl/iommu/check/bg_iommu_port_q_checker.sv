// Q-Channel assertions at the ports of the IOMMU top.
module bg_iommu_port_q_checker (
    input logic clk,
    input logic rst_n,
    input logic qreq_n,
    input logic qaccept_n,
    input logic qdeny,
    input logic qactive,
    input logic presented,  // an upstream address or W beat, or psel
    input logic address_ready,  // any upstream ARREADY or AWREADY
    input logic register_done  // an APB access completes
);

  logic past_valid_q;
  logic past_in_reset_q;  // rst_n was low at the previous edge
  logic past_qreq_n_q;
  logic past_qaccept_n_q;
  logic past_qdeny_q;
  logic answered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q     <= 1'b0;
      past_qreq_n_q    <= 1'b1;
      past_qaccept_n_q <= 1'b0;
      past_qdeny_q     <= 1'b0;
    end else begin
      past_valid_q     <= 1'b1;
      past_qreq_n_q    <= qreq_n;
      past_qaccept_n_q <= qaccept_n;
      past_qdeny_q     <= qdeny;
    end
  end

  always_ff @(posedge clk) begin
    past_in_reset_q <= !rst_n;
  end

  assign answered = !qaccept_n || qdeny;

  default clocking @(posedge clk);
  endclocking

  // RESET
  // QACCEPTn and QDENY are not handshake outputs gated by rst_n, so they are checked from
  // the edge that starts the reset on.
  answers_low_in_reset :
  assert property (disable iff ($time == 0) !rst_n && past_in_reset_q |-> !qaccept_n && !qdeny);

  default disable iff (!rst_n || ($time == 0));

  // HANDSHAKE
  outputs_known :
  assert property (!$isunknown({qaccept_n, qdeny, qactive}));

  never_accept_and_deny :
  assert property (qaccept_n || !qdeny);

  // QREQn is asynchronous, so an output edge is checked against its level at the clock
  // that made the edge.
  accept_only_on_request :
  assert property (past_valid_q && past_qaccept_n_q && !qaccept_n |-> !past_qreq_n_q);

  exit_only_on_release :
  assert property (past_valid_q && !past_qaccept_n_q && qaccept_n |-> past_qreq_n_q);

  deny_only_on_request :
  assert property (past_valid_q && !past_qdeny_q && qdeny |-> !past_qreq_n_q);

  deny_withdrawn_only_on_release :
  assert property (past_valid_q && past_qdeny_q && !qdeny |-> past_qreq_n_q);

  // PORTS
  active_on_presentation :
  assert property (presented |-> qactive);

  address_closed_while_answered :
  assert property (answered |-> !address_ready);

  registers_closed_while_answered :
  assert property (answered |-> !register_done);

endmodule
