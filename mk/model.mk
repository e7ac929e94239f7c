# protocol models, run outside CI

MURPHI_DIR := dv/formal/murphi
MURPHI_BUILD := build/model
MURPHI_MODELS := memory_order bank_pipeline store_commit
MURPHI_SECONDS ?= 300
# checker threads; the machine is shared
MURPHI_THREADS ?= 2
RUMUR ?= rumur
MURPHI_CC ?= cc

.PHONY: model

$(MURPHI_BUILD)/%.c: $(MURPHI_DIR)/%.m
	@mkdir -p $(MURPHI_BUILD)
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	$(RUMUR) --quiet --deadlock-detection stuck --pack-state off --output $@ $<

$(MURPHI_BUILD)/%.verifier: $(MURPHI_BUILD)/%.c
	$(MURPHI_CC) -O2 -mcx16 -o $@ $< -lpthread

# a model that errs, runs past its time or ends without the checker's success line fails
model: $(MURPHI_MODELS:%=$(MURPHI_BUILD)/%.verifier)
	@failed=0; \
	for m in $(MURPHI_MODELS); do \
	  log=$(MURPHI_BUILD)/$$m.log; \
	  start=$$(date +%s); \
	  timeout $(MURPHI_SECONDS) $(MURPHI_BUILD)/$$m.verifier --threads $(MURPHI_THREADS) >$$log 2>&1; \
	  rc=$$?; \
	  took=$$(( $$(date +%s) - start )); \
	  states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $$log | tail -1); \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $$log; then \
	    echo "model $$m: pass, $$states, $${took} s"; \
	  else \
	    echo "model $$m: FAIL (exit $$rc, $${took} s), see $$log"; \
	    grep -m1 -A2 'error trace for' $$log; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
