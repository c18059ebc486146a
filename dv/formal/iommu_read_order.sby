[options]
mode prove

[engines]
abc pdr

[script]
# Three open transactions keep this run near a minute. iommu_read_order_deep proves the same
# checks with four, which takes three to five minutes.
read_slang -D FORMAL -G OPEN_BOUND=3 --top bg_iommu_channel_formal bg_pkg.sv bg_iommu_pkg.sv bg_iommu_chan_if.sv bg_iommu_wout_if.sv bg_iommu_drain_if.sv bg_iommu_fault_if.sv bg_iommu_slice.sv bg_iommu_addr.sv bg_iommu_resp.sv bg_iommu_order_checker.sv bg_iommu_channel_formal.sv
prep -top bg_iommu_channel_formal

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
dv/formal/bg_iommu_channel_formal.sv
