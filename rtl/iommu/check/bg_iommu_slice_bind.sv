bind bg_iommu_slice bg_iommu_slice_checker #(
    .WIDTH(WIDTH)
) u_slice_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
