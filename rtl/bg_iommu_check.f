rtl/iommu/check/bg_axi_checker.sv
rtl/iommu/check/bg_apb_checker.sv
rtl/iommu/check/bg_iommu_port_checker.sv
rtl/iommu/check/bg_iommu_port_q_checker.sv
rtl/iommu/check/bg_axi_bind.sv
rtl/iommu/check/bg_apb_bind.sv
rtl/iommu/check/bg_iommu_port_bind.sv
