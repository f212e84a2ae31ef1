# ============================================================================
# accept.mk : acceptance runs of the use cases and their frame check
# ============================================================================

ACCEPT_DIR  := build/accept
ACCEPT_RUNS := blind_rate:+frames=20 blind_rate_full:+frames=20 long_codeword:+frames=2000 \
               param_sweep:+frames=1000 comb_sweep:+frames=200 enc_loopback:+frames=1000 \
               comb_ingest:

.PHONY: accept accept-frames
accept:
	$(MAKE) -f dv/tb/tb.mk tb-build
	@mkdir -p $(ACCEPT_DIR); fail=0; \
	for run in $(ACCEPT_RUNS); do test=$${run%%:*}; args=$${run#*:}; log=$(ACCEPT_DIR)/$$test.log; \
	  start=$$(date +%s); result=PASS; \
	  $(TB_BIN) +test=$$test $$args $(TB_RUN) > $$log 2>&1 || { result=FAIL; fail=1; }; \
	  grep -v '^cover:' $$log | tail -n 40; \
	  echo "accept: $$result $$test $$args in $$(( $$(date +%s) - start )) s (log $$log)"; \
	done; \
	[[ $$fail == 0 ]]

# ============================================================================
# Use cases with fast nodes
# ============================================================================

# Each list, frame and sweep job of the use cases is decoded with the
# fast-node kinds off and then with every kind, so that each log gives both
# figures. The parameter sweep also checks the budget with fast nodes, and
# fails where every kind is slower on average than the kinds off.
ACCEPT_SWEEP_FAST := +frames=1000
ACCEPT_FAST_RUNS  := blind_rate_fast:+frames=20 blind_rate_full_fast:+frames=20 \
                     long_codeword_fast:+frames=2000 param_sweep_fast:$(ACCEPT_SWEEP_FAST) fast_sweep:+frames=1000

.PHONY: accept-fast accept-sweep-fast
accept-fast:
	$(MAKE) -f dv/tb/tb.mk tb-build
	@mkdir -p $(ACCEPT_DIR); fail=0; \
	for run in $(ACCEPT_FAST_RUNS); do test=$${run%%:*}; args=$${run#*:}; log=$(ACCEPT_DIR)/$$test.log; \
	  start=$$(date +%s); result=PASS; \
	  $(TB_BIN) +test=$$test $$args $(TB_RUN) > $$log 2>&1 || { result=FAIL; fail=1; }; \
	  grep -v '^cover:\|^mismatch:' $$log | tail -n 40; \
	  echo "accept-fast: $$result $$test $$args in $$(( $$(date +%s) - start )) s (log $$log)"; \
	done; \
	[[ $$fail == 0 ]]

# The parameter sweep alone, with its whole table and the first mismatches
accept-sweep-fast:
	$(MAKE) -f dv/tb/tb.mk tb-build
	@mkdir -p $(ACCEPT_DIR); log=$(ACCEPT_DIR)/param_sweep_fast.log; start=$$(date +%s); result=PASS; \
	$(TB_BIN) +test=param_sweep_fast $(ACCEPT_SWEEP_FAST) $(TB_RUN) > $$log 2>&1 || result=FAIL; \
	if grep -q '^param sweep:' $$log; then grep -v '^cover:' $$log | sed -n '/^param sweep:/,$$p'; \
	else tail -n 20 $$log; fi; \
	echo "accept-sweep-fast: $$result param_sweep_fast $(ACCEPT_SWEEP_FAST) in $$(( $$(date +%s) - start )) s (log $$log)"; \
	[[ $$result == PASS ]]

# ============================================================================
# Long-codeword frames
# ============================================================================

# The frames are checked without the block for a fixed digest and for
# independence from draw order, then the testbench's frames of TB_SEED are
# compared with the same frames drawn without the block, so that frames that
# follow the harness timing fail here.
ACCEPT_FRAMES     := $(ACCEPT_DIR)/frame_check
ACCEPT_FRAMES_SRC := dv/tb/frame_check.cpp dv/tb/stimulus.cpp dv/model/cfy_model.cpp
ACCEPT_FRAMES_RUN := 4

$(ACCEPT_FRAMES): $(ACCEPT_FRAMES_SRC) dv/tb/stimulus.h dv/tb/job.h dv/tb/tb_util.h dv/model/cfy_model.h dv/model/cfy_fit.h
	@mkdir -p $(ACCEPT_DIR)
	$(CXX) -O2 -std=c++17 -Wall -Idv/tb -Idv/model $(ACCEPT_FRAMES_SRC) -o $@

accept-frames: $(ACCEPT_FRAMES)
	$(ACCEPT_FRAMES)
	$(MAKE) -f dv/tb/tb.mk tb-build
	@log=$(ACCEPT_DIR)/long_codeword_frames.log; \
	$(ACCEPT_FRAMES) $(TB_SEED) $(ACCEPT_FRAMES_RUN) | tee $$log.model; \
	$(TB_BIN) +test=long_codeword +frames=$(ACCEPT_FRAMES_RUN) $(TB_RUN) > $$log 2>&1 || { tail -n 20 $$log; false; }; \
	tb_digest=$$(sed -n 's/^long_codeword: frame digest //p' $$log); \
	tb_failed=$$(sed -n 's/^long_codeword: [0-9]* frames at .*, \([0-9]*\) failed the CRC.*/\1/p' $$log); \
	model_digest=$$(sed -n 's/.*, digest //p' $$log.model); \
	model_failed=$$(sed -n 's/.*, \([0-9]*\) failed the CRC in the model.*/\1/p' $$log.model); \
	echo "accept-frames: testbench digest $${tb_digest:-missing} with $${tb_failed:-missing} failed," \
	  "generator digest $${model_digest:-missing} with $${model_failed:-missing} failed"; \
	[[ -n "$$tb_digest" && -n "$$tb_failed" && "$$tb_digest" == "$$model_digest" && "$$tb_failed" == "$$model_failed" ]]
