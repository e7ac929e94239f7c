# proofs of the bank arbiter, the AXI manager, the window and the store release

FORMAL_PROOFS ?= axi/bmc bank/bmc store/bmc
FORMAL_SECONDS ?= 900
FORMAL_JOBS ?= 4

.PHONY: formal formal-bank formal-axi

formal:
	FORMAL_SECONDS=$(FORMAL_SECONDS) FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(FORMAL_PROOFS)

formal-bank:
	FORMAL_SECONDS=$(FORMAL_SECONDS) dv/formal/run.sh bank/bmc

formal-axi:
	FORMAL_SECONDS=$(FORMAL_SECONDS) dv/formal/run.sh axi/bmc
