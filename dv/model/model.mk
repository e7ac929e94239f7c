MODEL_DIR := dv/model
MODEL_BUILD := build/test-model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -Werror -I$(MODEL_DIR)
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/*.cc)
MODEL_TEST_SOURCES := $(wildcard $(MODEL_DIR)/tests/*.cc)
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h) $(wildcard $(MODEL_DIR)/tests/*.h)
MODEL_LIB := $(MODEL_BUILD)/libalymodel.a
MODEL_OBJECTS := $(patsubst $(MODEL_DIR)/%.cc,$(MODEL_BUILD)/%.o,$(MODEL_SOURCES))
MODEL_TEST_BIN := $(MODEL_BUILD)/model_test

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cc $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJECTS)
	@mkdir -p $(dir $@)
	ar rcs $@ $^

# the host FPU serves as an independent check of the soft FP core, so rounding must stay dynamic
$(MODEL_TEST_BIN): $(MODEL_TEST_SOURCES) $(MODEL_LIB) $(MODEL_HEADERS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -frounding-math -ffp-contract=off $(MODEL_TEST_SOURCES) \
	  $(MODEL_LIB) -lm -o $@

.PHONY: test-model
test-model: $(MODEL_TEST_BIN)
	$(MODEL_TEST_BIN)

# directed programs run on the ISA simulator and on the model, commit by commit
SPIKE ?= spike
RISCV_CC ?= riscv64-unknown-elf-gcc
MODEL_SPIKE_DIR := $(MODEL_DIR)/tests/spike
MODEL_SPIKE_PROGRAMS := $(basename $(notdir $(wildcard $(MODEL_SPIKE_DIR)/*.S)))
MODEL_SPIKE_LOGS := $(patsubst %,$(MODEL_BUILD)/spike/%.log,$(MODEL_SPIKE_PROGRAMS))
MODEL_SPIKE_COMPARE := $(MODEL_BUILD)/spike_compare

$(MODEL_SPIKE_COMPARE): $(MODEL_SPIKE_DIR)/spike_compare.cc $(MODEL_LIB) $(MODEL_HEADERS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

$(MODEL_BUILD)/spike/%.elf: $(MODEL_SPIKE_DIR)/%.S $(MODEL_SPIKE_DIR)/prologue.h $(MODEL_SPIKE_DIR)/link.ld
	@mkdir -p $(dir $@)
	$(RISCV_CC) -march=rv64gcv -mabi=lp64d -nostdlib -nostartfiles -Wl,--no-warn-rwx-segments \
	  -I$(MODEL_SPIKE_DIR) -T $(MODEL_SPIKE_DIR)/link.ld $< -o $@

$(MODEL_BUILD)/spike/%.log: $(MODEL_BUILD)/spike/%.elf
	timeout 120 $(SPIKE) --isa=rv64gcv_zvl512b_zve64d --log-commits $< > $@ 2>&1

.PRECIOUS: $(MODEL_BUILD)/spike/%.elf

.PHONY: test-model-spike
test-model-spike: $(MODEL_SPIKE_COMPARE) $(MODEL_SPIKE_LOGS)
	@status=0; for p in $(MODEL_SPIKE_PROGRAMS); do \
	  elf=$(MODEL_BUILD)/spike/$$p.elf; \
	  trap=$$(nm $$elf | awk '/ aly_trap$$/ {print $$1}'); \
	  $(MODEL_SPIKE_COMPARE) $$elf $(MODEL_BUILD)/spike/$$p.log $$trap || status=1; \
	done; exit $$status
