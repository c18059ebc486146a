// Assertions on the fault queue: count, overflow and the order of records.
module bg_iommu_faultq_checker
  import bg_iommu_pkg::*;
#(
    parameter int unsigned DEPTH = FAULT_QUEUE_DEPTH
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic          [  NUM_CHANNELS-1:0] arrival_valid,
    input fault_record_t                      arrival_record[NUM_CHANNELS],
    input logic                               pop,
    input logic                               overflow_clear,
    input logic                               head_valid,
    input fault_record_t                      head,
    input fault_record_t                      stored        [       DEPTH],  // slot 0 is the head
    input logic          [FQ_COUNT_WIDTH-1:0] count,
    input logic                               overflow
);

  localparam int unsigned INDEX_WIDTH = $clog2(DEPTH);

  typedef logic [FQ_COUNT_WIDTH-1:0] count_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  // A circular shadow of the queue, kept apart from the design's own storage.
  fault_record_t shadow_q[DEPTH];
  index_t shadow_head_q;
  count_t shadow_count_q;

  logic removed;
  count_t room;
  count_t taken;
  logic dropped;
  index_t [NUM_CHANNELS-1:0] write_index;
  logic [NUM_CHANNELS-1:0] write_enable;

  logic [DEPTH-1:0] stored_match;  // every slot below the count holds the shadow's record

  logic past_valid_q;
  logic past_dropped_q;
  logic past_overflow_q;
  logic past_clear_q;

  function automatic index_t wrap(int unsigned position);
    return index_t'(position % DEPTH);
  endfunction

  assign removed = pop && (shadow_count_q != '0);
  assign room    = count_t'(DEPTH) - shadow_count_q + count_t'(removed);

  always_comb begin
    taken   = '0;
    dropped = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      write_index[channel]  = wrap(int'(shadow_head_q) + int'(shadow_count_q) + int'(taken));
      write_enable[channel] = arrival_valid[channel] && (taken < room);
      dropped               = dropped || (arrival_valid[channel] && (taken >= room));
      taken                 = taken + count_t'(write_enable[channel]);
    end
  end

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_stored
    index_t shadow_slot;

    assign shadow_slot = wrap(int'(shadow_head_q) + slot);
    assign stored_match[slot] = (count_t'(slot) >= shadow_count_q) ||
        (stored[slot] == shadow_q[shadow_slot]);
  end

  // SHADOW QUEUE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head_q   <= '0;
      shadow_count_q  <= '0;
      past_valid_q    <= 1'b0;
      past_dropped_q  <= 1'b0;
      past_overflow_q <= 1'b0;
      past_clear_q    <= 1'b0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (write_enable[channel]) begin
          shadow_q[write_index[channel]] <= arrival_record[channel];
        end
      end
      shadow_head_q   <= removed ? wrap(int'(shadow_head_q) + 1) : shadow_head_q;
      shadow_count_q  <= shadow_count_q - count_t'(removed) + taken;
      past_valid_q    <= 1'b1;
      past_dropped_q  <= dropped;
      past_overflow_q <= overflow;
      past_clear_q    <= overflow_clear;
    end
  end

`ifdef FORMAL

  always_comb begin
    if (rst_n) begin
      assert (count <= count_t'(DEPTH));
      assert (count == shadow_count_q);
      assert (head_valid == (count != '0));
      assert (!head_valid || (head == shadow_q[shadow_head_q]));
      assert (&stored_match);
      assert (!past_dropped_q || overflow);
      assert (!(overflow && !past_overflow_q) || past_dropped_q);
      assert (!(past_valid_q && past_overflow_q && !past_clear_q) || overflow);
      assert (!(past_clear_q && !past_dropped_q) || !overflow);
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0));

  // COUNT
  count_in_range :
  assert property (count <= count_t'(DEPTH));

  count_follows_arrivals_and_pops :
  assert property (count == shadow_count_q);

  head_valid_when_not_empty :
  assert property (head_valid == (count != '0));

  // ORDER
  head_is_oldest :
  assert property (head_valid |-> head == shadow_q[shadow_head_q]);

  records_in_arrival_order :
  assert property (&stored_match);

  // OVERFLOW
  overflow_on_drop :
  assert property (past_dropped_q |-> overflow);

  overflow_rises_only_on_drop :
  assert property (overflow && !past_overflow_q |-> past_dropped_q);

  overflow_held_until_clear :
  assert property (past_valid_q && past_overflow_q && !past_clear_q |-> overflow);

  overflow_cleared :
  assert property (past_clear_q && !past_dropped_q |-> !overflow);

`endif

endmodule
