[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top bg_iommu_wdata_formal bg_pkg.sv bg_iommu_pkg.sv bg_iommu_wout_if.sv bg_iommu_slice.sv bg_iommu_wdata.sv bg_iommu_slice_checker.sv bg_iommu_slice_bind.sv bg_iommu_wdata_checker.sv bg_iommu_wdata_bind.sv bg_iommu_wdata_formal.sv
prep -top bg_iommu_wdata_formal

[files]
rtl/bg_pkg.sv
rtl/iommu/bg_iommu_pkg.sv
rtl/iommu/bg_iommu_wout_if.sv
rtl/iommu/bg_iommu_slice.sv
rtl/iommu/bg_iommu_wdata.sv
rtl/iommu/check/bg_iommu_slice_checker.sv
rtl/iommu/check/bg_iommu_slice_bind.sv
rtl/iommu/check/bg_iommu_wdata_checker.sv
rtl/iommu/check/bg_iommu_wdata_bind.sv
dv/formal/bg_iommu_wdata_formal.sv
