SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# every macro that chv_ram_1p and chv_ram_2p can choose
SRAM_MACROS = \
	RM_IHPSG13_1P_64x64_c2_bm_bist \
	RM_IHPSG13_1P_256x64_c2_bm_bist \
	RM_IHPSG13_1P_512x64_c2_bm_bist \
	RM_IHPSG13_1P_1024x64_c2_bm_bist \
	RM_IHPSG13_1P_2048x64_c2_bm_bist \
	RM_IHPSG13_2P_256x32_c2_bm_bist \
	RM_IHPSG13_2P_512x32_c2_bm_bist \
	RM_IHPSG13_2P_1024x32_c2_bm_bist

SRAM_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
SRAM_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
SRAM_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
SRAM_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
SRAM_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
