[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G OPEN_BOUND=3 --top bg_iommu_write_channel_formal bg_pkg.sv bg_iommu_pkg.sv bg_iommu_chan_if.sv bg_iommu_wout_if.sv bg_iommu_drain_if.sv bg_iommu_fault_if.sv bg_iommu_slice.sv bg_iommu_addr.sv bg_iommu_resp.sv bg_iommu_wdata.sv bg_iommu_write_order_checker.sv bg_iommu_write_channel_formal.sv
prep -top bg_iommu_write_channel_formal
# W routing and the error B after the dropped beats are proved by iommu_write_routing.
chformal -assert -remove n:*w_taken_after_outcome n:*w_forwarded_in_order n:*w_path_depth n:*error_b_in_order

[files]
rtl/bg_pkg.sv
rtl/iommu/bg_iommu_pkg.sv
rtl/iommu/bg_iommu_chan_if.sv
rtl/iommu/bg_iommu_wout_if.sv
rtl/iommu/bg_iommu_drain_if.sv
rtl/iommu/bg_iommu_fault_if.sv
rtl/iommu/bg_iommu_slice.sv
rtl/iommu/bg_iommu_addr.sv
rtl/iommu/bg_iommu_resp.sv
rtl/iommu/bg_iommu_wdata.sv
rtl/iommu/check/bg_iommu_write_order_checker.sv
dv/formal/bg_iommu_write_channel_formal.sv
