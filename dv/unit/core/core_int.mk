# ============================================================================
# core_int.mk : build and run the decode-core integration test
# ============================================================================

ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/core_d1/int
SEED      ?= 1
COUNT     ?= 40
# FAST=1 runs fast-node candidates against the model, with cfy_node and the
# node ports of cfy_lpn, cfy_path and cfy_crc. The costs that reach pruning
# are checked against the model's trace, and perf also lists the cycles of
# every node by class, size and list shape.
FAST      ?= 0
ifeq ($(FAST),1)
BUILD     := $(BUILD)_fast
DEFINES   := -DCORE_INT_FAST -CFLAGS -DCORE_INT_FAST
else
DEFINES   :=
endif

# CASES names a file of candidates written by the top-level parameter sweep
# (+dump_jobs=), and the account target lists where the cycles of each go
# against the per-unit budget (FAST=1). The build reads scheduler nets, so it
# has its own folder.
CASES     ?=
ifneq ($(CASES),)
BUILD     := $(BUILD)_acct
DEFINES   += -CFLAGS -DCORE_INT_ACCT $(ROOT)/dv/unit/core/core_int_acct.vlt
endif

RTL := $(ROOT)/rtl/pkg/cfy_pkg.sv \
       $(wildcard $(ROOT)/rtl/common/*.sv) \
       $(wildcard $(ROOT)/rtl/core/*.sv) \
       $(ROOT)/dv/unit/core/core_int_top.sv

.PHONY: run perf nodes build account

run: build
	$(BUILD)/Vcore_int_top --seed=$(SEED) --count=$(COUNT) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Cycle budget workloads, with the (1024, 480) case held to 2,000 cycles
perf: build
	$(BUILD)/Vcore_int_top --seed=$(SEED) --perf +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Random fast-node candidates against the model, with the cycles of every
# node by class, size and list shape (FAST=1)
nodes: build
	$(BUILD)/Vcore_int_top --seed=$(SEED) --count=$(COUNT) --nodes +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Cycles of every walked symbol and node of the candidates in CASES
account: build
	$(if $(filter 1,$(FAST)),,$(error the account needs FAST=1))
	$(if $(CASES),,$(error the account needs CASES))
	$(BUILD)/Vcore_int_top --seed=$(SEED) --cases=$(CASES) +verilator+rand+reset+2 +verilator+seed+$(SEED)

build: $(BUILD)/Vcore_int_top

MODEL := $(ROOT)/dv/model/cfy_model.cpp

$(BUILD)/Vcore_int_top: $(RTL) $(ROOT)/dv/unit/core/core_int_tb.cpp $(MODEL) $(ROOT)/dv/model/cfy_model.h \
                       $(ROOT)/dv/model/cfy_fit.h
	mkdir -p $(BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -DCFY_ASSERT_ON $(DEFINES) -I$(ROOT)/rtl/include --top-module core_int_top \
	  -Mdir $(BUILD) -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/model" $(RTL) $(ROOT)/dv/unit/core/core_int_tb.cpp \
	  $(MODEL)

ifneq ($(CASES),)
$(BUILD)/Vcore_int_top: $(ROOT)/dv/unit/core/core_int_acct.vlt
endif
