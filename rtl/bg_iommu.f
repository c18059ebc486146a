rtl/bg_pkg.sv
rtl/iommu/bg_iommu_pkg.sv
rtl/bg_slot_if.sv
rtl/bg_lookup_if.sv
rtl/bg_wc_probe_if.sv
rtl/bg_walk_if.sv
rtl/bg_install_if.sv
rtl/bg_inval_if.sv
rtl/bg_axi_rd_if.sv
rtl/iommu/bg_iommu_chan_if.sv
rtl/iommu/bg_iommu_wout_if.sv
rtl/iommu/bg_iommu_drain_if.sv
rtl/iommu/bg_iommu_fault_if.sv
rtl/bg_sync.sv
rtl/bg_clock_gate.sv
rtl/bg_rr_arbiter.sv
rtl/bg_plru_logic.sv
rtl/bg_utlb.sv
rtl/bg_port.sv
rtl/bg_miss_tracker.sv
rtl/bg_sram_sp.sv
rtl/bg_stlb.sv
rtl/bg_walk_cache.sv
rtl/bg_ptw.sv
rtl/bg_axi_rd.sv
rtl/bg_fence.sv
rtl/bg_qchannel.sv
rtl/iommu/bg_iommu_slice.sv
rtl/iommu/bg_iommu_addr.sv
rtl/iommu/bg_iommu_wdata.sv
rtl/iommu/bg_iommu_resp.sv
rtl/iommu/bg_iommu_faultq.sv
rtl/iommu/bg_iommu_cmd.sv
rtl/iommu/bg_iommu_regs.sv
rtl/iommu/bg_iommu_top.sv
