[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top bg_iommu_write_channel_formal bg_pkg.sv bg_iommu_pkg.sv bg_iommu_chan_if.sv bg_iommu_wout_if.sv bg_iommu_drain_if.sv bg_iommu_fault_if.sv bg_iommu_slice.sv bg_iommu_addr.sv bg_iommu_resp.sv bg_iommu_wdata.sv bg_iommu_write_order_checker.sv bg_iommu_write_channel_formal.sv
prep -top bg_iommu_write_channel_formal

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
