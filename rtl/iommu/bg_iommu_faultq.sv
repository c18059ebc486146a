// Fault record FIFO with an overflow flag.
module bg_iommu_faultq
  import bg_iommu_pkg::*;
#(
    parameter int unsigned DEPTH = FAULT_QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    bg_iommu_fault_if.faultq fault[NUM_CHANNELS],

    input  logic                               pop,
    input  logic                               overflow_clear,
    output logic                               head_valid,
    output fault_record_t                      head,
    output logic          [FQ_COUNT_WIDTH-1:0] count,
    output logic                               overflow
);

  typedef logic [FQ_COUNT_WIDTH-1:0] count_t;

  if (DEPTH < 2 || DEPTH >= (2 ** FQ_COUNT_WIDTH)) begin : g_depth_check
    $error("fault queue depth must fit the COUNT field");
  end

  logic          [NUM_CHANNELS-1:0] arrival_valid;
  fault_record_t                    arrival_record[NUM_CHANNELS];
  count_t                           slot          [NUM_CHANNELS];
  logic          [NUM_CHANNELS-1:0] accept;
  logic                             shift;
  count_t                           room;
  count_t                           accepted;
  count_t                           count_next;
  logic                             dropped;

  count_t                           count_q;
  logic                             head_valid_q;
  logic                             overflow_q;
  fault_record_t                    record_q      [       DEPTH];  // slot 0 is the head

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_arrival
    assign arrival_valid[channel]  = fault[channel].valid;
    assign arrival_record[channel] = fault[channel].record;
  end

  // ROOM AND ORDER
  // A pop frees its slot for this cycle's arrivals, which are taken in channel order.
  assign shift = pop && head_valid_q;
  assign room  = count_t'(DEPTH) - count_q + count_t'(shift);

  always_comb begin
    accepted = '0;
    dropped  = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      accept[channel] = arrival_valid[channel] && (accepted < room);
      dropped         = dropped || (arrival_valid[channel] && !accept[channel]);
      slot[channel]   = count_q - count_t'(shift) + accepted;
      accepted        = accepted + count_t'(accept[channel]);
    end
  end

  assign count_next = count_q - count_t'(shift) + accepted;

  // CONTROL
  // A drop in the cycle of a clear leaves the flag set, so the new loss stays visible.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q      <= '0;
      head_valid_q <= 1'b0;
      overflow_q   <= 1'b0;
    end else begin
      count_q      <= count_next;
      head_valid_q <= count_next != '0;
      overflow_q   <= (overflow_q && !overflow_clear) || dropped;
    end
  end

  // RECORDS
  // Records are data and need no reset, because head_valid and count guard every read.
  for (genvar index = 0; index < DEPTH; index++) begin : g_slot
    fault_record_t behind;
    fault_record_t record_next;

    if (index + 1 < DEPTH) begin : g_behind
      assign behind = record_q[index+1];
    end else begin : g_last
      assign behind = record_q[index];
    end

    always_comb begin
      record_next = shift ? behind : record_q[index];
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (accept[channel] && (slot[channel] == count_t'(index))) begin
          record_next = arrival_record[channel];
        end
      end
    end

    always_ff @(posedge clk) begin
      record_q[index] <= record_next;
    end
  end

  // OUTPUTS
  assign head_valid = head_valid_q;
  assign head       = record_q[0];
  assign count      = count_q;
  assign overflow   = overflow_q;

endmodule
