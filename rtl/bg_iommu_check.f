rtl/iommu/check/bg_iommu_addr_checker.sv
rtl/iommu/check/bg_iommu_addr_bind.sv
rtl/iommu/check/bg_iommu_regs_checker.sv
rtl/iommu/check/bg_iommu_regs_bind.sv
rtl/iommu/check/bg_iommu_cmd_checker.sv
rtl/iommu/check/bg_iommu_cmd_bind.sv
rtl/iommu/check/bg_iommu_faultq_checker.sv
rtl/iommu/check/bg_iommu_faultq_bind.sv
rtl/iommu/check/bg_iommu_slice_checker.sv
rtl/iommu/check/bg_iommu_slice_bind.sv
rtl/iommu/check/bg_iommu_wdata_checker.sv
rtl/iommu/check/bg_iommu_wdata_bind.sv
rtl/iommu/check/bg_iommu_resp_checker.sv
rtl/iommu/check/bg_iommu_resp_bind.sv
rtl/iommu/check/bg_axi_checker.sv
rtl/iommu/check/bg_apb_checker.sv
rtl/iommu/check/bg_iommu_port_checker.sv
rtl/iommu/check/bg_iommu_port_q_checker.sv
rtl/iommu/check/bg_axi_bind.sv
rtl/iommu/check/bg_apb_bind.sv
rtl/iommu/check/bg_iommu_port_bind.sv
rtl/iommu/check/bg_iommu_order_checker.sv
rtl/iommu/check/bg_iommu_order_bind.sv
rtl/iommu/check/bg_iommu_write_order_checker.sv
rtl/iommu/check/bg_iommu_write_order_bind.sv
rtl/iommu/check/bg_iommu_bound_checker.sv
rtl/iommu/check/bg_iommu_bound_bind.sv
