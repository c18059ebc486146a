[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G OPEN_BOUND=3 -G CHECK_BOUND=1 -G STEP_BASE=3 --top bg_iommu_channel_formal bg_pkg.sv bg_iommu_pkg.sv bg_iommu_chan_if.sv bg_iommu_wout_if.sv bg_iommu_drain_if.sv bg_iommu_fault_if.sv bg_iommu_slice.sv bg_iommu_addr.sv bg_iommu_resp.sv bg_iommu_order_checker.sv bg_iommu_bound_checker.sv bg_iommu_channel_formal.sv
prep -top bg_iommu_channel_formal
# The order checks are proved by iommu_read_order.
chformal -assert -remove t:$check a:src=*bg_iommu_order_checker.sv* %i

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
rtl/iommu/check/bg_iommu_order_checker.sv
rtl/iommu/check/bg_iommu_bound_checker.sv
dv/formal/bg_iommu_channel_formal.sv
