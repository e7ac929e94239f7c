# proofs, run outside CI

FORMAL_BUILD := build/formal
SBY ?= sby
FORMAL_SECONDS ?= 1800

.PHONY: formal-bank

# sby takes the listed files relative to the folder it runs in
# an undecided proof, a time-out or a missing tool fails
formal-bank:
	@command -v $(SBY) >/dev/null || { echo "formal-bank: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; \
	for task in bmc prove; do \
	  log=$(FORMAL_BUILD)/bank_$$task.log; \
	  start=$$(date +%s); \
	  (cd dv/formal/bank && timeout $(FORMAL_SECONDS) $(SBY) -f -d $(abspath $(FORMAL_BUILD))/bank_$$task \
	    bank.sby $$task) >$$log 2>&1; \
	  rc=$$?; \
	  took=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$log; then \
	    echo "formal-bank $$task: pass, $${took} s"; \
	  else \
	    echo "formal-bank $$task: FAIL (exit $$rc, $${took} s), see $$log"; \
	    grep -m3 'failed assertion\|DONE\|ERROR' $$log; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
