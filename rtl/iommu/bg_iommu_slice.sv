// Two-entry register slice: one beat per cycle, valid and ready both from flops.
module bg_iommu_slice #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;  // a beat arrived while the output stalled
  logic [WIDTH-1:0] skid_data_q;
  logic             in_take;
  logic             out_free;

  assign in_ready  = !skid_valid_q;
  assign in_take   = in_valid && in_ready;
  assign out_free  = !out_valid_q || out_ready;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

  // VALID BITS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || in_take;
      skid_valid_q <= 1'b0;
    end else if (in_take) begin
      skid_valid_q <= 1'b1;
    end
  end

  // PAYLOAD
  always_ff @(posedge clk) begin
    if (out_free && skid_valid_q) out_data_q <= skid_data_q;
    else if (out_free && in_take) out_data_q <= in_data;

    if (!out_free && in_take) skid_data_q <= in_data;
  end

endmodule
