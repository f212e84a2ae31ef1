# ============================================================================
# core_smoke.mk : build and run the decode-core smoke test
# ============================================================================

ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/core_d1/smoke
SEED      ?= 1
COUNT     ?= 60
FAST      ?= 60

# The bench runs the scheduler against cfy_node when its sources are found
# in NODE_DIR, and plays the node datapath itself otherwise (NODE_DIR=)
NODE_DIR  ?= $(ROOT)/rtl/core
NODE_RTL  := $(if $(NODE_DIR),$(sort $(wildcard $(NODE_DIR)/cfy_node*.sv)))
ifneq ($(NODE_RTL),)
BUILD     := $(BUILD)_node
DEFINES   := -DCORE_SMOKE_NODE -CFLAGS -DCORE_SMOKE_NODE
else
DEFINES   :=
endif

RTL := $(ROOT)/rtl/pkg/cfy_pkg.sv \
       $(ROOT)/rtl/common/cfy_lane_ram.sv \
       $(ROOT)/rtl/common/cfy_ram_1r1w.sv \
       $(ROOT)/rtl/core/cfy_pu.sv \
       $(ROOT)/rtl/core/cfy_mpu.sv \
       $(ROOT)/rtl/core/cfy_l1_store.sv \
       $(ROOT)/rtl/core/cfy_lmem.sv \
       $(ROOT)/rtl/core/cfy_seq_sched.sv \
       $(ROOT)/rtl/core/cfy_seq.sv \
       $(NODE_RTL) \
       $(ROOT)/dv/unit/core/core_smoke_top.sv

.PHONY: run build mask

# The node classes and fit of cfy_mask are checked first, on their own, in
# both configurations
run: build mask
	$(BUILD)/Vcore_smoke_top --seed=$(SEED) --count=$(COUNT) --fast-count=$(FAST) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED)

mask:
	$(MAKE) -f $(ROOT)/dv/unit/core/core_mask.mk run SEED=$(SEED)
	$(MAKE) -f $(ROOT)/dv/unit/core/core_mask.mk run SEED=$(SEED) REDUCED=1

build: $(BUILD)/Vcore_smoke_top

$(BUILD)/Vcore_smoke_top: $(RTL) $(ROOT)/dv/unit/core/core_smoke_tb.cpp $(ROOT)/dv/model/cfy_fit.h
	mkdir -p $(BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -DCFY_ASSERT_ON $(DEFINES) -I$(ROOT)/rtl/include --top-module core_smoke_top \
	  -Mdir $(BUILD) -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/model" $(RTL) $(ROOT)/dv/unit/core/core_smoke_tb.cpp
