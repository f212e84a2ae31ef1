# ============================================================================
# core_mask.mk : build and run the node class and fit check of cfy_mask
# ============================================================================

ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/core_d1/mask
SEED      ?= 1
COUNT     ?= 200
# REDUCED=1 checks the reduced configuration (CFY_REDUCED) in its own folder
REDUCED   ?= 0
ifeq ($(REDUCED),1)
BUILD     := $(BUILD)_reduced
DEFINES   := -DCFY_REDUCED -CFLAGS -DCFY_REDUCED
else
DEFINES   :=
endif

RTL := $(ROOT)/rtl/pkg/cfy_pkg.sv \
       $(ROOT)/rtl/core/cfy_mask.sv \
       $(ROOT)/dv/unit/core/core_mask_top.sv

.PHONY: run build

run: build
	$(BUILD)/Vcore_mask_top --seed=$(SEED) --count=$(COUNT) +verilator+rand+reset+2 +verilator+seed+$(SEED)

build: $(BUILD)/Vcore_mask_top

$(BUILD)/Vcore_mask_top: $(RTL) $(ROOT)/dv/unit/core/core_mask_tb.cpp $(ROOT)/dv/model/cfy_fit.h
	mkdir -p $(BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -DCFY_ASSERT_ON $(DEFINES) -I$(ROOT)/rtl/include --top-module core_mask_top \
	  -Mdir $(BUILD) -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/model" $(RTL) $(ROOT)/dv/unit/core/core_mask_tb.cpp
