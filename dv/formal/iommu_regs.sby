[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top bg_iommu_regs_formal bg_pkg.sv bg_iommu_pkg.sv bg_iommu_drain_if.sv bg_iommu_fault_if.sv bg_iommu_regs.sv bg_iommu_cmd.sv bg_iommu_faultq.sv bg_iommu_regs_checker.sv bg_iommu_regs_bind.sv bg_iommu_cmd_checker.sv bg_iommu_cmd_bind.sv bg_iommu_faultq_checker.sv bg_iommu_faultq_bind.sv bg_iommu_regs_tb.sv bg_iommu_regs_formal.sv
prep -top bg_iommu_regs_formal

[files]
rtl/bg_pkg.sv
rtl/iommu/bg_iommu_pkg.sv
rtl/iommu/bg_iommu_drain_if.sv
rtl/iommu/bg_iommu_fault_if.sv
rtl/iommu/bg_iommu_regs.sv
rtl/iommu/bg_iommu_cmd.sv
rtl/iommu/bg_iommu_faultq.sv
rtl/iommu/check/bg_iommu_regs_checker.sv
rtl/iommu/check/bg_iommu_regs_bind.sv
rtl/iommu/check/bg_iommu_cmd_checker.sv
rtl/iommu/check/bg_iommu_cmd_bind.sv
rtl/iommu/check/bg_iommu_faultq_checker.sv
rtl/iommu/check/bg_iommu_faultq_bind.sv
dv/iommu/unit/regs/bg_iommu_regs_tb.sv
dv/formal/bg_iommu_regs_formal.sv
