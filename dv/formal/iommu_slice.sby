[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top bg_iommu_slice_formal bg_iommu_slice.sv bg_iommu_slice_checker.sv bg_iommu_slice_bind.sv bg_iommu_slice_formal.sv
prep -top bg_iommu_slice_formal

[files]
rtl/iommu/bg_iommu_slice.sv
rtl/iommu/check/bg_iommu_slice_checker.sv
rtl/iommu/check/bg_iommu_slice_bind.sv
dv/formal/bg_iommu_slice_formal.sv
