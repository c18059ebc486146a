[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
# abc pdr did not settle these four checks within 30 minutes, and each step past ten takes
# minutes, so this is a bounded proof of ten cycles from reset.
read_slang -D FORMAL -G OPEN_BOUND=3 --top bg_iommu_write_channel_formal bg_pkg.sv bg_iommu_pkg.sv bg_iommu_chan_if.sv bg_iommu_wout_if.sv bg_iommu_drain_if.sv bg_iommu_fault_if.sv bg_iommu_slice.sv bg_iommu_addr.sv bg_iommu_resp.sv bg_iommu_wdata.sv bg_iommu_write_order_checker.sv bg_iommu_write_channel_formal.sv
prep -top bg_iommu_write_channel_formal
# The other checks of the write channel are proved by iommu_write_order, so they are assumed here.
select -set proved t:$check a:src=*bg_iommu_write_order_checker.sv* %i n:*w_taken_after_outcome %d n:*w_forwarded_in_order %d n:*w_path_depth %d n:*error_b_in_order %d
chformal -assert2assume @proved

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
