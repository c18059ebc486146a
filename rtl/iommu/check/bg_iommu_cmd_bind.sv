bind bg_iommu_cmd bg_iommu_cmd_checker u_cmd_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .fence_valid    (fence_valid),
    .fence_ready    (fence_ready),
    .fence_use_vaddr(fence_use_vaddr),
    .fence_vaddr    (fence_vaddr),
    .fence_use_asid (fence_use_asid),
    .fence_asid     (fence_asid),
    .fence_done     (fence_done),
    .drain_start    ({drain[3].start, drain[2].start, drain[1].start, drain[0].start}),
    .old_zero       (old_zero),
    .draining       (state_q == CMD_DRAIN),
    .busy           (busy),
    .done           (done)
);
