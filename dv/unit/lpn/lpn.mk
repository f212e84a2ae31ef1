# ============================================================================
# lpn.mk : build and run the screening and pruning unit testbench
# ============================================================================
#
#   make -f dv/unit/lpn/lpn.mk lpn-test [SEED=n]    simulation, from the repository root
#   make -f dv/unit/lpn/lpn.mk lpn-formal           SymbiYosys proof

REPO      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(REPO)/build/lpn
SEED      ?= 1
VERILATOR ?= verilator
SBY       ?= sby

RTL := $(REPO)/rtl/pkg/cfy_pkg.sv \
       $(REPO)/rtl/core/cfy_cmp_swap.sv \
       $(REPO)/rtl/core/cfy_lpn_merge.sv \
       $(REPO)/rtl/core/cfy_lpn_rank.sv \
       $(REPO)/rtl/core/cfy_lpn_norm.sv \
       $(REPO)/rtl/core/cfy_lpn.sv \
       $(REPO)/rtl/core/cfy_mask.sv

TB  := $(REPO)/dv/formal/lpn/cfy_lpn_chk.sv \
       $(REPO)/dv/formal/lpn/cfy_lpn_bind.sv \
       $(REPO)/dv/unit/lpn/cfy_lpn_tb.sv
CPP := $(REPO)/dv/unit/lpn/lpn_tb.cpp
SIM := $(BUILD)/obj/Vcfy_lpn_tb

# SYNCASYNCNET: rst_ni also appears in the assertions' disable iff
# UNUSEDPARAM: the shared package holds constants of every unit
VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
          -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM -DCFY_ASSERT_ON \
          $(addprefix +define+,$(LPN_DEFINES)) \
          +incdir+$(REPO)/rtl/include +incdir+$(REPO)/dv/formal --top-module cfy_lpn_tb \
          -CFLAGS "-O1 -std=c++17 $(addprefix -D,$(LPN_DEFINES))" -Mdir $(BUILD)/obj

LPN_ARGS  ?=
# LPN_DEFINES=CFY_REDUCED builds the reduced configuration (use its own BUILD)
LPN_DEFINES ?=

.PHONY: lpn-test lpn-formal lpn-lint

$(SIM): $(RTL) $(TB) $(CPP)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) $(RTL) $(TB) $(CPP)

lpn-test: $(SIM)
	$(SIM) +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) $(LPN_ARGS)

lpn-lint:
	$(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM -DCFY_ASSERT_ON \
	  +incdir+$(REPO)/rtl/include $(RTL) --top-module cfy_lpn
	$(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM -DCFY_ASSERT_ON \
	  +incdir+$(REPO)/rtl/include $(RTL) --top-module cfy_mask
	slang -DCFY_ASSERT_ON -I $(REPO)/rtl/include $(RTL) --top cfy_lpn
	slang -DCFY_ASSERT_ON -I $(REPO)/rtl/include $(RTL) --top cfy_mask

# One run folder per task, because sby takes one task per folder
lpn-formal:
	mkdir -p $(BUILD)
	cd $(REPO)/dv/formal/lpn && for task in bmc cover; do \
	  TMPDIR=/tmp $(SBY) -f -d $(BUILD)/formal_$$task cfy_lpn_fv.sby $$task || exit 1; \
	done
