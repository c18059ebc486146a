BG_BUILD = iommu
BG_TOP = bg_iommu_top
BG_FILE_LIST = rtl/bg_iommu.f
BG_PARAMETER_LIST = rtl/bg_iommu.f
BG_NICKNAME = bg_iommu
BG_MACROS =

include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk
