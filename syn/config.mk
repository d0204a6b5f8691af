# =============================================================================
# config.mk : OpenROAD flow setup for one decoder build on IHP SG13G2
# =============================================================================

RBL_BUILD ?= 255_239
RBL_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SRAM_DIR   = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM       = RM_IHPSG13_1P_256x16_c2_bm_bist

export DESIGN_NAME     = rbl_lcc_$(RBL_BUILD)
export DESIGN_NICKNAME = rbl_lcc_$(RBL_BUILD)
export PLATFORM        = ihp-sg13g2

export VERILOG_FILES   = $(addprefix $(RBL_ROOT)/rtl/,$(shell cat $(RBL_ROOT)/rtl/rbl_core.f)) \
                         $(RBL_ROOT)/rtl/rbl_lcc_$(RBL_BUILD).sv
export VERILOG_DEFINES = -D RBL_SRAM_MACRO
export SDC_FILE        = $(RBL_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Word and output buffers
export ADDITIONAL_LEFS      = $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_GDS       = $(SRAM_DIR)/gds/$(SRAM).gds
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS  = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib

export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export USE_FILL         = 1
