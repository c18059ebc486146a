// Invalidation command sequencing: fence to the core, then the drain of older transactions.
module bg_iommu_cmd
  import bg_pkg::*;
  import bg_iommu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMAND
    input logic                   start,
    input logic                   use_vaddr,
    input logic [VADDR_WIDTH-1:0] vaddr,
    input logic                   use_pscid,
    input logic [ ASID_WIDTH-1:0] pscid,

    // CORE FENCE PORT
    output logic                   fence_valid,
    input  logic                   fence_ready,
    output logic                   fence_use_vaddr,
    output logic [VADDR_WIDTH-1:0] fence_vaddr,
    output logic                   fence_use_asid,
    output logic [ ASID_WIDTH-1:0] fence_asid,
    input  logic                   fence_done,

    bg_iommu_drain_if.cmd drain[NUM_CHANNELS],

    output logic busy,
    output logic done   // one-cycle pulse at completion
);

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_FENCE,  // fence_valid held until the core takes it
    CMD_WAIT_DONE,
    CMD_DRAIN
  } cmd_state_e;

  cmd_state_e                    state_q;
  cmd_state_e                    state_next;
  logic                          done_q;
  logic                          use_vaddr_q;
  logic       [ VADDR_WIDTH-1:0] vaddr_q;
  logic                          use_pscid_q;
  logic       [  ASID_WIDTH-1:0] pscid_q;

  logic                          drain_start;
  logic       [NUM_CHANNELS-1:0] old_zero;
  logic                          complete;

  // DRAIN HANDSHAKE
  // The channels latch their counts in the cycle of the core's done, so start is not registered.
  assign drain_start = (state_q == CMD_WAIT_DONE) && fence_done;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_drain
    assign drain[channel].start = drain_start;
    assign old_zero[channel]    = drain[channel].old_zero;
  end

  assign complete = (state_q == CMD_DRAIN) && (&old_zero);

  // SEQUENCE
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      CMD_IDLE: begin
        if (start) begin
          state_next = CMD_FENCE;
        end
      end
      CMD_FENCE: begin
        if (fence_ready) begin
          state_next = CMD_WAIT_DONE;
        end
      end
      CMD_WAIT_DONE: begin
        if (fence_done) begin
          state_next = CMD_DRAIN;
        end
      end
      CMD_DRAIN: begin
        if (complete) begin
          state_next = CMD_IDLE;
        end
      end
      default: state_next = CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CMD_IDLE;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_next;
      done_q  <= complete;
    end
  end

  // OPERANDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_vaddr_q <= 1'b0;
      vaddr_q     <= '0;
      use_pscid_q <= 1'b0;
      pscid_q     <= '0;
    end else if (start && (state_q == CMD_IDLE)) begin
      use_vaddr_q <= use_vaddr;
      vaddr_q     <= vaddr;
      use_pscid_q <= use_pscid;
      pscid_q     <= pscid;
    end
  end

  // OUTPUTS
  assign fence_valid     = state_q == CMD_FENCE;
  assign fence_use_vaddr = use_vaddr_q;
  assign fence_vaddr     = vaddr_q;
  assign fence_use_asid  = use_pscid_q;
  assign fence_asid      = pscid_q;

  assign busy            = state_q != CMD_IDLE;
  assign done            = done_q;

endmodule
