# ============================================================================
# accept.mk : acceptance runs of the use cases, outside CI
# ============================================================================

ACCEPT_DIR  := build/accept
ACCEPT_RUNS := blind_rate:+frames=20 blind_rate_full:+frames=20 long_codeword:+frames=2000 \
               param_sweep:+frames=1000 comb_sweep:+frames=200 enc_loopback:+frames=1000 \
               comb_ingest:

.PHONY: accept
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
