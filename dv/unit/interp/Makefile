# =============================================================================
# Makefile : interpolator unit test on model vectors
# =============================================================================

ROOT      := ../../..
RTL       := $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/interp/unit
SEED      ?= 1
WORDS     ?= 300
PYTHON    ?= python3
SOURCES   := $(RTL)/rbl_gf_pkg.sv $(RTL)/rbl_types_pkg.sv $(RTL)/rbl_interp_stream.sv \
             $(RTL)/rbl_interp.sv rbl_interp_tb.sv
VERILATOR := verilator --binary --timing --assert -j 2 --timescale 1ns/1ps \
             --x-initial unique --x-assign unique --top-module rbl_interp_tb

NSYM_255_239    := 16
ETA_MAX_255_239 := 3
NSYM_255_223    := 32
ETA_MAX_255_223 := 4

.PHONY: all check check_255_239 check_255_223

all: check

check: check_255_239 check_255_223

# -----------------------------------------------------------------------------
# One build: model vectors, Verilator model, run
# -----------------------------------------------------------------------------
check_255_239 check_255_223: check_%:
	@mkdir -p $(BUILD_DIR)/$*
	$(PYTHON) gen_interp_vectors.py --build $* --seed $(SEED) --words $(WORDS) \
	  --out $(BUILD_DIR)/$*/vectors.txt
	$(PYTHON) interp_steps.py --build $* --seed $(SEED) --words $(WORDS) \
	  --vectors $(BUILD_DIR)/$*/vectors.txt --out $(BUILD_DIR)/$*/steps.txt
	$(VERILATOR) -GNSYM=$(NSYM_$*) -GETA_MAX=$(ETA_MAX_$*) -Mdir $(BUILD_DIR)/$*/obj \
	  $(SOURCES) > $(BUILD_DIR)/$*/verilate.log
	$(BUILD_DIR)/$*/obj/Vrbl_interp_tb +vectors=$(BUILD_DIR)/$*/vectors.txt \
	  +steps=$(BUILD_DIR)/$*/steps.txt \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED)
