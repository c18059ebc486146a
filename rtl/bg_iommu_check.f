rtl/check/bg_miss_tracker_checker.sv
rtl/check/bg_miss_tracker_bind.sv
rtl/check/bg_stlb_checker.sv
rtl/check/bg_stlb_bind.sv
rtl/check/bg_walk_cache_checker.sv
rtl/check/bg_walk_cache_bind.sv
rtl/check/bg_utlb_checker.sv
rtl/check/bg_port_checker.sv
rtl/check/bg_port_bind.sv
rtl/check/bg_ptw_checker.sv
rtl/check/bg_ptw_bind.sv
rtl/check/bg_axi_rd_checker.sv
rtl/check/bg_axi_rd_bind.sv
rtl/check/bg_fence_checker.sv
rtl/check/bg_fence_bind.sv
rtl/check/bg_qchannel_checker.sv
rtl/check/bg_qchannel_bind.sv
rtl/check/bg_activity_checker.sv
rtl/check/bg_cover.sv
rtl/check/bg_bound_checker.sv
rtl/iommu/check/bg_iommu_core_bind.sv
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
rtl/iommu/check/bg_iommu_cover.sv
rtl/iommu/check/bg_iommu_cover_bind.sv
rtl/iommu/check/bg_iommu_bound_checker.sv
rtl/iommu/check/bg_iommu_bound_bind.sv
