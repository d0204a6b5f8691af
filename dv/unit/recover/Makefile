# =============================================================================
# Makefile : recovery, selection and inverter unit tests on model vectors
# =============================================================================

ROOT      := ../../..
RTL       := $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/recover/unit
SEED      ?= 1
WORDS     ?= 200
PYTHON    ?= python3
VERILATOR := verilator --binary --timing --assert -j 2 --timescale 1ns/1ps \
             --x-initial unique --x-assign unique
RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+$(SEED)

COMMON_SOURCES  := $(RTL)/rbl_gf_pkg.sv $(RTL)/rbl_types_pkg.sv $(RTL)/rbl_chien_cell.sv
RECOVER_SOURCES := $(COMMON_SOURCES) $(RTL)/rbl_gf_mul.sv $(RTL)/rbl_gf_inv.sv \
                   $(RTL)/rbl_recover.sv rbl_recover_tb.sv
SELECT_SOURCES  := $(COMMON_SOURCES) $(RTL)/rbl_select.sv rbl_select_tb.sv

# A variant is named <build>_fcr<FCR>_<field polynomial in hex>.
RECOVER_VARIANTS := 255_239_fcr0_11d 255_223_fcr0_11d 255_239_fcr1_12b 255_223_fcr7_187
SELECT_VARIANTS  := 255_239_fcr0_11d 255_223_fcr7_187

NSYM_239 := 16
NSYM_223 := 32

fields = $(subst _, ,$(1))
build  = 255_$(word 2,$(call fields,$(1)))
nsym   = $(NSYM_$(word 2,$(call fields,$(1))))
fcr    = $(patsubst fcr%,%,$(word 3,$(call fields,$(1))))
poly   = 0x$(word 4,$(call fields,$(1)))
polyv  = 9'h$(word 4,$(call fields,$(1)))

.PHONY: all check recover select

all: check

check: recover select

recover: $(RECOVER_VARIANTS:%=recover_%)

select: $(SELECT_VARIANTS:%=select_%)

# -----------------------------------------------------------------------------
# Vectors, Verilator model and run per variant
# -----------------------------------------------------------------------------
.PHONY: $(RECOVER_VARIANTS:%=recover_%) $(SELECT_VARIANTS:%=select_%)

$(RECOVER_VARIANTS:%=recover_%): recover_%:
	@mkdir -p $(BUILD_DIR)/$*
	$(PYTHON) gen_recover_vectors.py --build $(call build,$*) --fcr $(call fcr,$*) \
	  --poly $(call poly,$*) --seed $(SEED) --words $(WORDS) --out $(BUILD_DIR)/$*/recover
	$(VERILATOR) --top-module rbl_recover_tb -GNSYM=$(call nsym,$*) -GFCR=$(call fcr,$*) \
	  "-GFIELD_POLY=$(call polyv,$*)" -Mdir $(BUILD_DIR)/$*/recover_obj \
	  $(RECOVER_SOURCES) > $(BUILD_DIR)/$*/recover_verilate.log
	$(BUILD_DIR)/$*/recover_obj/Vrbl_recover_tb +vectors=$(BUILD_DIR)/$*/recover $(RUN_ARGS)

$(SELECT_VARIANTS:%=select_%): select_%:
	@mkdir -p $(BUILD_DIR)/$*
	$(PYTHON) gen_recover_vectors.py --build $(call build,$*) --fcr $(call fcr,$*) \
	  --poly $(call poly,$*) --seed $(SEED) --words $(WORDS) --out $(BUILD_DIR)/$*/select
	$(VERILATOR) --top-module rbl_select_tb -GNSYM=$(call nsym,$*) \
	  "-GFIELD_POLY=$(call polyv,$*)" -Mdir $(BUILD_DIR)/$*/select_obj \
	  $(SELECT_SOURCES) > $(BUILD_DIR)/$*/select_verilate.log
	$(BUILD_DIR)/$*/select_obj/Vrbl_select_tb +vectors=$(BUILD_DIR)/$*/select $(RUN_ARGS)
