# proofs of the bank arbiter, the AXI manager, the window and the store release, and the
# window environment reaching its cover points

# the AXI write timeout has a task of its own, without reads and at depth 16, because in the
# manager's full task at depth 20 it made that task half as long again
FORMAL_PROOFS ?= axi/bmc axi/timeout bank/prove bank/order bank/bound bank/bmc bank/retire store/prove store/bmc window/bmc window/cover
FORMAL_SECONDS ?= 1800
FORMAL_JOBS ?= 4

# unbounded proofs of the bank queues and the store release at the harness's reduced size, outside
# CI; the sequence properties go to pdr one by one, and each one left undecided is listed; the
# errors check, the grant bound with read errors, fails until a partial word whose read failed is
# sealed when a load of its word waits ahead of the next store word; bank/prove and store/prove
# assume the sequence window, which bank/bmc and store/bmc check to their depth only
FORMAL_PROVE_PROOFS ?= bank/prove bank/order store/prove bank/seq bank/retire bank/errors
FORMAL_PROVE_SECONDS ?= 3600

.PHONY: formal formal-prove formal-bank formal-axi formal-window

formal:
	FORMAL_SECONDS=$(FORMAL_SECONDS) FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(FORMAL_PROOFS)

formal-prove:
	FORMAL_SECONDS=$(FORMAL_PROVE_SECONDS) FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(FORMAL_PROVE_PROOFS)

formal-bank:
	FORMAL_SECONDS=$(FORMAL_SECONDS) dv/formal/run.sh bank/prove bank/order bank/bound bank/bmc bank/retire

formal-axi:
	FORMAL_SECONDS=$(FORMAL_SECONDS) dv/formal/run.sh axi/bmc axi/timeout

formal-window:
	FORMAL_SECONDS=$(FORMAL_SECONDS) dv/formal/run.sh window/bmc
