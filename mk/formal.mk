# proofs of the bank arbiter, the AXI manager, the window and the store release

FORMAL_PROOFS ?= axi/bmc bank/bmc store/bmc window/bmc
FORMAL_SECONDS ?= 1800
FORMAL_JOBS ?= 4

# unbounded proofs of the bank queues at the harness's reduced size, outside CI
FORMAL_PROVE_PROOFS ?= bank/order bank/bound
FORMAL_PROVE_SECONDS ?= 3600

.PHONY: formal formal-prove formal-bank formal-axi formal-window

formal:
	FORMAL_SECONDS=$(FORMAL_SECONDS) FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(FORMAL_PROOFS)

formal-prove:
	FORMAL_SECONDS=$(FORMAL_PROVE_SECONDS) FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(FORMAL_PROVE_PROOFS)

formal-bank:
	FORMAL_SECONDS=$(FORMAL_SECONDS) dv/formal/run.sh bank/bmc

formal-axi:
	FORMAL_SECONDS=$(FORMAL_SECONDS) dv/formal/run.sh axi/bmc

formal-window:
	FORMAL_SECONDS=$(FORMAL_SECONDS) dv/formal/run.sh window/bmc
