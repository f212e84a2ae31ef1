# ============================================================================
# model.mk : reference model library, tests, CLI and width study
# ============================================================================

MODEL_DIR    := dv/model
MODEL_TOOLS  := dv/tools
MODEL_BUILD  := build/model
MODEL_CXX    ?= g++
MODEL_FLAGS  := -O2 -std=c++17 -Wall -Wextra -pthread
PYTHON       ?= python3

MODEL_HDRS   := $(MODEL_DIR)/cfy_model.h $(MODEL_DIR)/cfy_fit.h $(MODEL_DIR)/cfy_frames.h
MODEL_OBJS   := $(MODEL_BUILD)/cfy_model.o $(MODEL_BUILD)/cfy_frames.o
MODEL_LIB    := $(MODEL_BUILD)/libcfy_model.a
MODEL_TEST   := $(MODEL_BUILD)/test_model
MODEL_CLI    := $(MODEL_BUILD)/cfy_model_cli
MODEL_WIDTHS := $(MODEL_BUILD)/cfy_widths

# ============================================================================
# Width study settings
# ============================================================================

# Eb/N0 points bracket FER 1e-2 for all three workloads
MODEL_WIDTH_POINTS  := 1.75 2.0 2.25 2.5
MODEL_WIDTH_SEED    := 1
MODEL_WIDTH_FRAMES  := 5000
MODEL_ACCURACY_FRAMES := 20000
MODEL_WORKLOADS     := long blind blind4

.PHONY: model-lib model-check model-test model-crc model-frames model-widths model-accuracy model-clean

# ============================================================================
# Build
# ============================================================================

$(MODEL_BUILD):
	mkdir -p $@

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS) | $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	ar rcs $@ $^

$(MODEL_TEST): $(MODEL_DIR)/test_model.cpp $(MODEL_DIR)/cfy_bit_scl.cpp $(MODEL_DIR)/cfy_bit_scl.h $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_FLAGS) $(filter %.cpp,$^) $(MODEL_LIB) -o $@

$(MODEL_CLI): $(MODEL_DIR)/cfy_model_cli.cpp $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_FLAGS) $< $(MODEL_LIB) -o $@

$(MODEL_WIDTHS): $(MODEL_DIR)/cfy_widths.cpp $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_FLAGS) $< $(MODEL_LIB) -o $@

model-lib: $(MODEL_LIB) $(MODEL_CLI)

# ============================================================================
# Tests
# ============================================================================

# CI entry: the three checks in one make run, so no two builds race
model-check: model-test model-crc model-frames

model-test: $(MODEL_TEST)
	$(MODEL_TEST)

model-crc: $(MODEL_CLI)
	$(PYTHON) $(MODEL_TOOLS)/crc_check.py --cli $(MODEL_CLI)

model-frames: $(MODEL_CLI)
	$(PYTHON) $(MODEL_TOOLS)/gen_frames.py --selfcheck --cli $(MODEL_CLI) \
	  --out $(MODEL_BUILD)/selfcheck_frames.txt

# ============================================================================
# Width study, outside CI
# ============================================================================

model-widths: $(MODEL_WIDTHS)
	@set -e; for w in $(MODEL_WORKLOADS); do \
	  log=$(MODEL_BUILD)/widths_$$w.log; \
	  if $(MODEL_WIDTHS) $$w $(MODEL_WIDTH_FRAMES) $(MODEL_WIDTH_SEED) $(MODEL_WIDTH_POINTS) -j 2 > $$log; \
	  then cat $$log; else cat $$log; exit 1; fi; \
	done

model-accuracy: $(MODEL_WIDTHS)
	@set -e; for w in $(MODEL_WORKLOADS); do \
	  log=$(MODEL_BUILD)/accuracy_$$w.log; \
	  if $(MODEL_WIDTHS) $$w $(MODEL_ACCURACY_FRAMES) $(MODEL_WIDTH_SEED) $(MODEL_WIDTH_POINTS) -j 2 -limit 0.2 > $$log; \
	  then cat $$log; else cat $$log; exit 1; fi; \
	done

model-clean:
	rm -rf $(MODEL_BUILD)
