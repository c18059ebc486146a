// Assertions on invalidation commands: fence handshake, drain and completion.
module bg_iommu_cmd_checker
  import bg_pkg::*;
  import bg_iommu_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    fence_valid,
    input logic                    fence_ready,
    input logic                    fence_use_vaddr,
    input logic [ VADDR_WIDTH-1:0] fence_vaddr,
    input logic                    fence_use_asid,
    input logic [  ASID_WIDTH-1:0] fence_asid,
    input logic                    fence_done,
    input logic [NUM_CHANNELS-1:0] drain_start,
    input logic [NUM_CHANNELS-1:0] old_zero,
    input logic                    draining,         // the core's done seen, waiting for old_zero
    input logic                    busy,
    input logic                    done
);

  localparam int unsigned OPERAND_WIDTH = 2 + VADDR_WIDTH + ASID_WIDTH;

  logic                     accept;
  logic                     core_done;  // the core's done for this command's fence
  logic                     may_complete;
  logic [OPERAND_WIDTH-1:0] operands;

  logic                     accepted_q;  // fence taken by the core for the running command
  logic                     core_done_q;  // its done seen, drain running
  logic                     past_valid_q;
  logic                     past_start_q;
  logic                     past_busy_q;
  logic                     past_waiting_q;  // fence_valid without fence_ready
  logic                     past_may_complete_q;
  logic [OPERAND_WIDTH-1:0] past_operands_q;

  assign accept       = fence_valid && fence_ready;
  assign core_done    = fence_done && accepted_q && !core_done_q;
  assign may_complete = busy && core_done_q && (&old_zero);
  assign operands     = {fence_use_vaddr, fence_vaddr, fence_use_asid, fence_asid};

  // SHADOW OF THE RUNNING COMMAND
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q          <= 1'b0;
      core_done_q         <= 1'b0;
      past_valid_q        <= 1'b0;
      past_start_q        <= 1'b0;
      past_busy_q         <= 1'b0;
      past_waiting_q      <= 1'b0;
      past_may_complete_q <= 1'b0;
      past_operands_q     <= '0;
    end else begin
      if (start) begin
        accepted_q  <= 1'b0;
        core_done_q <= 1'b0;
      end else begin
        accepted_q  <= accepted_q || accept;
        core_done_q <= core_done_q || core_done;
      end
      past_valid_q        <= 1'b1;
      past_start_q        <= start;
      past_busy_q         <= busy;
      past_waiting_q      <= fence_valid && !fence_ready;
      past_may_complete_q <= may_complete;
      past_operands_q     <= operands;
    end
  end

`ifdef FORMAL

  // The core reports done only for a fence it has taken.
  always_comb begin
    if (rst_n) begin
      assume (!fence_done || (accepted_q && !core_done_q));
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!start || !busy);
      assert (!past_valid_q || (busy == ((past_busy_q && !done) || past_start_q)));
      assert (!fence_valid || (busy && !accepted_q));
      assert (!busy || fence_valid || accepted_q);
      assert (!core_done_q || accepted_q);
      assert (busy || (accepted_q == core_done_q));
      assert (draining == (busy && core_done_q));
      assert (!past_start_q || fence_valid);
      assert (!past_waiting_q || (fence_valid && (operands == past_operands_q)));
      assert (drain_start == {NUM_CHANNELS{core_done}});
      assert (!past_valid_q || (done == past_may_complete_q));
      assert (!done || !busy);
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0)); core_done_for_taken_fence :
  assert property (fence_done |-> accepted_q && !core_done_q);

  // BUSY
  start_only_when_idle :
  assert property (start |-> !busy);

  busy_from_start_to_done :
  assert property (past_valid_q |-> busy == ((past_busy_q && !done) || past_start_q));

  // FENCE HANDSHAKE
  fence_after_start :
  assert property (past_start_q |-> fence_valid);

  one_fence_per_command :
  assert property (fence_valid |-> busy && !accepted_q);

  fence_taken_before_wait :
  assert property (busy && !fence_valid |-> accepted_q);

  idle_after_whole_command :
  assert property (!busy |-> accepted_q == core_done_q);

  drain_after_core_done :
  assert property (draining == (busy && core_done_q));

  fence_held_until_ready :
  assert property (past_waiting_q |-> fence_valid && operands == past_operands_q);

  // DRAIN AND COMPLETION
  drain_starts_with_core_done :
  assert property (drain_start == {NUM_CHANNELS{core_done}});

  // Completion comes one edge after the first cycle past the core's done with every count zero.
  done_after_drain :
  assert property (past_valid_q |-> done == past_may_complete_q);

  done_ends_busy :
  assert property (done |-> !busy);

`endif

endmodule
