bind bg_iommu_faultq bg_iommu_faultq_checker #(
    .DEPTH(DEPTH)
) u_faultq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .arrival_valid (arrival_valid),
    .arrival_record(arrival_record),
    .pop           (pop),
    .overflow_clear(overflow_clear),
    .head_valid    (head_valid),
    .head          (head),
    .stored        (record_q),
    .count         (count),
    .overflow      (overflow)
);
