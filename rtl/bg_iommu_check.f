rtl/iommu/check/bg_iommu_addr_checker.sv
rtl/iommu/check/bg_iommu_addr_bind.sv
