# ============================================================================
# tb.mk : top-level testbench build and test runs
# ============================================================================

TB_DIR     := dv/tb
# TB_REDUCED=1 builds the reduced configuration (CFY_REDUCED) in its own folder
TB_REDUCED ?= 0
ifeq ($(TB_REDUCED),1)
TB_BUILD   ?= build/tb_reduced
TB_DEFINES := CFY_REDUCED
else
TB_BUILD   ?= build/tb
TB_DEFINES :=
endif
TB_SEED    ?= 1
TB_JOBS    ?= $(shell nproc)
TB_BIN     := $(TB_BUILD)/top/Vtb
TB_SELF    := $(TB_BUILD)/selftest/Vselftest

TB_COMMON  := tb_env.cpp axi_mem.cpp apb_fw.cpp demapper.cpp enc_stream.cpp scoreboard.cpp \
              stimulus.cpp
TB_TOP_SRC := $(addprefix $(TB_DIR)/,tb_main.cpp tests_common.cpp tests_decode.cpp \
              tests_recovery.cpp tests_encoder.cpp tests_accept.cpp tests_lookahead.cpp \
              tests_coverage.cpp $(TB_COMMON))
TB_TOP_SRC += $(TB_DIR)/tests_reduced.cpp
TB_TOP_SRC += $(TB_DIR)/tests_corner.cpp
TB_TOP_SRC += $(TB_DIR)/tests_stream.cpp
TB_TOP_SRC += $(TB_DIR)/tests_jobs.cpp
TB_TOP_SRC += $(TB_DIR)/tests_regs.cpp
TB_TOP_SRC += $(TB_DIR)/tests_fast.cpp
TB_TOP_SRC += $(TB_DIR)/tests_rings.cpp
TB_SELF_SRC := $(addprefix $(TB_DIR)/,selftest/selftest_main.cpp $(TB_COMMON))
TB_MODEL   := dv/model/cfy_model.cpp dv/model/cfy_frames.cpp
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) dv/model/cfy_model.h dv/model/cfy_fit.h include/cfy_regs.h
TB_MODEL   += dv/model/cfy_bit_scl.cpp
TB_HEADERS += dv/model/cfy_bit_scl.h

# C++ optimization by Verilator's own classes: the evaluation code and the
# harness at -O2, the code that runs once (constructors, initial values,
# coverage declarations) at -O0. No -O goes into TB_CFLAGS, as it would
# override all three. The counted build lowers the first (dv/coverage/bin).
TB_OPT     ?= OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2
# Functions longer than this many statements are split. The largest
# sequential block of cfy_top is otherwise one function of about 8 MB of
# C++, which holds one compiler job for most of the build.
TB_SPLIT   ?= 5000

TB_CFLAGS  := -std=c++17 -Wall -I$(CURDIR)/$(TB_DIR) -I$(CURDIR)/dv/model -I$(CURDIR)/include \
              $(addprefix -D,$(TB_DEFINES))
# Package parameters made public for the tests (Vdut_cfy_pkg.h)
TB_PUBLIC  := $(TB_DIR)/tb_public.vlt
TB_VFLAGS  := --cc --exe --build -j $(TB_JOBS) --assert -Wall --x-initial unique --x-assign unique -O2 \
              --output-split-cfuncs $(TB_SPLIT) --MAKEFLAGS "$(TB_OPT)" \
              +define+CFY_ASSERT_ON $(addprefix +define+,$(TB_DEFINES)) --top-module cfy_top --prefix Vdut \
              $(wildcard syn/lint_waivers.vlt)
# Extra Verilator options for local runs only (a lint waiver, for example)
TB_VEXTRA  ?=
TB_FILELIST ?= rtl/cfy_top.f
# Cover properties bound into cfy_top, never synthesized. TB_BIND= leaves
# them out of a build whose cfy_top lacks the nets they read.
TB_BIND    ?= dv/coverage/cfy_fast_cover.sv
TB_RTL     := $(shell sed -n 's/^\(rtl\/[^ ]*\.sv\)$$/\1/p' $(TB_FILELIST))
TB_RUN     := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +seed=$(TB_SEED)

TB_TESTS   := m1_sweep multi_cand rate_recovery table_share errors framing encoder reset \
              symbol_sweep blind_search long_codeword soft_combine abort defaults \
              blind_rate blind_rate_full param_sweep comb_sweep enc_loopback comb_ingest lookahead \
              shell_corners llr_saturation abort_sweep
TB_TESTS   += reduced_smoke
TB_TESTS   += corner_pm corner_symbols symbol_loop
TB_TESTS   += stream_rate
TB_TESTS   += jobs_back_to_back jobs_table_rewrite jobs_abort_ahead jobs_abort_bus_error jobs_error_ahead jobs_ring_ahead
TB_TESTS   += jobs_short_chain jobs_token_rate
TB_TESTS   += jobs_long_packets
TB_TESTS   += abort_comb_reads
TB_TESTS   += regs_rules enc_desc_checks
TB_TESTS   += fast_sweep fast_cases fast_jobs fast_reset
TB_TESTS   += blind_rate_fast blind_rate_full_fast long_codeword_fast param_sweep_fast
TB_TESTS   += rings_size_dec rings_size_enc rings_disable_dec rings_disable_enc

.PHONY: tb-build tb-selftest tb-ci tb-large tb-long-2000 $(addprefix tb-,$(TB_TESTS)) \
        $(addprefix tb-large-,$(TB_TESTS))

# ============================================================================
# Builds
# ============================================================================

# Concurrent test runs share one build. The build runs under a lock, and the
# locked make checks the binary again so that a waiting run does not rebuild.
ifeq ($(TB_LOCKED),1)
$(TB_BIN): $(TB_TOP_SRC) $(TB_HEADERS) $(TB_MODEL) $(TB_RTL) $(TB_FILELIST) $(TB_PUBLIC) $(TB_BIND)
	verilator $(TB_VFLAGS) $(TB_VEXTRA) $(TB_PUBLIC) -Mdir $(TB_BUILD)/top -o Vtb \
	  -CFLAGS "$(TB_CFLAGS)" -f $(TB_FILELIST) $(TB_BIND) $(abspath $(TB_TOP_SRC) $(TB_MODEL))
else
$(TB_BIN): $(TB_TOP_SRC) $(TB_HEADERS) $(TB_MODEL) $(TB_RTL) $(TB_FILELIST) $(TB_PUBLIC) $(TB_BIND)
	@mkdir -p $(TB_BUILD)
	flock $(TB_BUILD)/top.lock $(MAKE) -f dv/tb/tb.mk TB_LOCKED=1 TB_FILELIST=$(TB_FILELIST) \
	  TB_BIND=$(TB_BIND) $@
endif

$(TB_SELF): $(TB_SELF_SRC) $(TB_HEADERS) $(TB_MODEL) $(TB_DIR)/selftest/cfy_top.sv
	@mkdir -p $(TB_BUILD)
	flock $(TB_BUILD)/selftest.lock verilator $(TB_VFLAGS) $(TB_VEXTRA) -Mdir $(TB_BUILD)/selftest \
	  -o Vselftest -CFLAGS "$(TB_CFLAGS)" rtl/pkg/cfy_pkg.sv $(TB_DIR)/selftest/cfy_top.sv \
	  $(abspath $(TB_SELF_SRC) $(TB_MODEL))

tb-build: $(TB_BIN)

# ============================================================================
# Runs
# ============================================================================

tb-selftest: $(TB_SELF)
	$(TB_SELF) $(TB_RUN)

$(addprefix tb-,$(TB_TESTS)): tb-%: $(TB_BIN)
	$(TB_BIN) +test=$* $(TB_RUN)

# Larger variants, outside CI
$(addprefix tb-large-,$(TB_TESTS)): tb-large-%: $(TB_BIN)
	$(TB_BIN) +test=$* +size=large $(TB_RUN)

tb-long-2000: $(TB_BIN)
	$(TB_BIN) +test=long_codeword +frames=2000 $(TB_RUN)

tb-ci: $(addprefix tb-,$(TB_TESTS))

tb-large: $(addprefix tb-large-,$(TB_TESTS))

# ============================================================================
# Gate-level build
# ============================================================================

# The harness around a flattened netlist from make gate-flat, with the
# short decode of dv/gate. Outside CI. TB_GATE_SOURCES can name the RTL
# instead (-f rtl/cfy_top.f) to check the test itself.
TB_GATE_BUILD   ?= build/tb_gate
TB_GATE_SOURCES ?= build/gate/flat/cfy_top.v build/gate/asap7_macro_models.v
TB_GATE_BIN     := $(TB_GATE_BUILD)/top/Vtb
TB_GATE_SRC     := $(TB_TOP_SRC) dv/gate/tests_gate.cpp
TB_GATE_CFLAGS  ?=
# A netlist model is one large evaluation function, so it is compiled at
# -O1 rather than -Os to shorten the build.
TB_GATE_OPT     ?= -O1
TB_GATE_VFLAGS  := --cc --exe --build -j $(TB_JOBS) -Wno-fatal -Wno-lint -Wno-style \
                   --x-initial unique --x-assign unique -O2 --top-module cfy_top --prefix Vdut

.PHONY: tb-gate-build

$(TB_GATE_BIN): $(TB_GATE_SRC) $(TB_HEADERS) $(TB_MODEL) $(filter-out -% +%,$(TB_GATE_SOURCES))
	@mkdir -p $(TB_GATE_BUILD)
	verilator $(TB_GATE_VFLAGS) -Mdir $(TB_GATE_BUILD)/top -o Vtb \
	  -CFLAGS "$(TB_CFLAGS) $(TB_GATE_CFLAGS)" -MAKEFLAGS OPT_FAST=$(TB_GATE_OPT) -MAKEFLAGS OPT_SLOW=$(TB_GATE_OPT) \
	  $(TB_GATE_SOURCES) $(abspath $(TB_GATE_SRC) $(TB_MODEL))

tb-gate-build: $(TB_GATE_BIN)

tb-gate-%: $(TB_GATE_BIN)
	$(TB_GATE_BIN) +test=$* $(TB_RUN)
