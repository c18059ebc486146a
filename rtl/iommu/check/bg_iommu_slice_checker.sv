// Assertions on a two-entry register slice: occupancy, flow control and output stability.
module bg_iommu_slice_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam logic [1:0] SLICE_DEPTH = 2'd2;

  logic [1:0] occupancy_q;
  logic       in_take;
  logic       out_take;

  assign in_take  = in_valid && in_ready;
  assign out_take = out_valid && out_ready;

  // OCCUPANCY
  always_ff @(posedge clk) begin
    if (!rst_n) occupancy_q <= '0;
    else if (in_take && !out_take) occupancy_q <= occupancy_q + 1'b1;
    else if (!in_take && out_take) occupancy_q <= occupancy_q - 1'b1;
  end

`ifdef FORMAL

  logic             past_out_waiting_q;
  logic [WIDTH-1:0] past_out_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_out_waiting_q <= 1'b0;
      past_out_data_q    <= '0;
    end else begin
      past_out_waiting_q <= out_valid && !out_ready;
      past_out_data_q    <= out_data;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (occupancy_q <= SLICE_DEPTH);
      assert (!in_take || (occupancy_q < SLICE_DEPTH));
      assert (out_valid == (occupancy_q != '0));
      assert (in_ready == (occupancy_q < SLICE_DEPTH));
      assert (!past_out_waiting_q || (out_valid && (out_data == past_out_data_q)));
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || ($time == 0));

  // FLOW CONTROL
  occupancy_bound :
  assert property (occupancy_q <= SLICE_DEPTH);

  no_overflow :
  assert property (in_take |-> (occupancy_q < SLICE_DEPTH));

  valid_follows_occupancy :
  assert property (out_valid == (occupancy_q != '0));

  ready_follows_occupancy :
  assert property (in_ready == (occupancy_q < SLICE_DEPTH));

  out_held_until_ready :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // COVERAGE
  slice_full :
  cover property (occupancy_q == SLICE_DEPTH);

  pass_through_one_per_cycle :
  cover property (in_take && out_take && (occupancy_q == 2'd1));

`endif

endmodule
