# ============================================================================
# ptr.mk : slot table and read pointer testbench and proof
# ============================================================================
#
#   make -f dv/unit/ptr/ptr.mk ptr-test [SEED=n]    simulation, from the repository root
#   make -f dv/unit/ptr/ptr.mk path-test [SEED=n]   partial sums, CRC and results, with fast nodes
#   make -f dv/unit/ptr/ptr.mk path-measure          node end cycles
#   make -f dv/unit/ptr/ptr.mk ptr-formal           SymbiYosys proof
#   make -f dv/unit/ptr/ptr.mk ptr-lint             lint of the path units

REPO      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(REPO)/build/path
SEED      ?= 1
VERILATOR ?= verilator
SBY       ?= sby
# PTR_DEFINES=CFY_REDUCED builds the reduced configuration (use its own BUILD)
PTR_DEFINES ?=

RTL := $(REPO)/rtl/pkg/cfy_pkg.sv \
       $(REPO)/rtl/core/cfy_ptr.sv \
       $(REPO)/dv/formal/ptr/cfy_ptr_chk.sv \
       $(REPO)/dv/formal/ptr/cfy_ptr_chk_all.sv \
       $(REPO)/dv/formal/ptr/cfy_ptr_bind.sv

PATH_RTL := $(REPO)/rtl/pkg/cfy_pkg.sv \
            $(REPO)/rtl/common/cfy_fifo.sv \
            $(REPO)/rtl/common/cfy_ram_1r1w.sv \
            $(REPO)/rtl/core/cfy_ptr.sv \
            $(REPO)/rtl/core/cfy_psum.sv \
            $(REPO)/rtl/core/cfy_trace.sv \
            $(REPO)/rtl/core/cfy_path.sv \
            $(REPO)/rtl/core/cfy_crc.sv

CPP := $(REPO)/dv/unit/ptr/ptr_tb.cpp
SIM := $(BUILD)/ptr_obj/Vcfy_ptr

PATH_TOP := $(REPO)/dv/unit/ptr/path_tb_top.sv
PATH_CPP := $(REPO)/dv/unit/ptr/path_tb.cpp
PATH_SIM := $(BUILD)/path_obj/Vpath_tb_top

# SYNCASYNCNET: rst_ni also appears in the assertions' disable iff
# UNUSEDPARAM: the shared package holds constants of every unit
LINT_FLAGS := -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM -DCFY_ASSERT_ON +incdir+$(REPO)/rtl/include \
              +incdir+$(REPO)/dv/formal $(addprefix +define+,$(PTR_DEFINES))
SIM_CFLAGS := -O1 -std=c++17 $(addprefix -D,$(PTR_DEFINES))
VFLAGS     := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
              $(LINT_FLAGS) --top-module cfy_ptr \
              -CFLAGS "$(SIM_CFLAGS)" -Mdir $(BUILD)/ptr_obj

.PHONY: ptr-test path-test path-measure ptr-formal ptr-lint

$(SIM): $(RTL) $(CPP)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) $(RTL) $(CPP)

ptr-test: $(SIM)
	$(SIM) +seed=$(SEED)

$(PATH_SIM): $(PATH_RTL) $(PATH_TOP) $(PATH_CPP)
	mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  $(LINT_FLAGS) --top-module path_tb_top -CFLAGS "$(SIM_CFLAGS)" -Mdir $(BUILD)/path_obj \
	  $(PATH_RTL) $(PATH_TOP) $(PATH_CPP)

# Without fast nodes (the walk alone), then with them
path-test: $(PATH_SIM)
	$(PATH_SIM) +seed=$(SEED) +nodes=0
	$(PATH_SIM) +seed=$(SEED) +candidates=200

# Node end cycles of a rate-1 node of the full lane width
path-measure: $(PATH_SIM)
	$(PATH_SIM) +seed=$(SEED) +measure

ptr-lint:
	for top in cfy_ptr cfy_psum cfy_trace cfy_path cfy_crc; do \
	  $(VERILATOR) --lint-only $(LINT_FLAGS) $(PATH_RTL) --top-module $$top || exit 1; \
	  slang -q -DCFY_ASSERT_ON $(addprefix -D,$(PTR_DEFINES)) -I $(REPO)/rtl/include $(PATH_RTL) \
	    --top $$top || exit 1; \
	done

ptr-formal:
	mkdir -p $(BUILD)/formal
	cd $(REPO)/dv/formal/ptr && TMPDIR=/tmp $(SBY) -f -d $(BUILD)/formal/cfy_ptr_fv cfy_ptr_fv.sby
