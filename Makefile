# abate-feed build: lint, test, elab (see README for the targets).
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
BUILD ?= build
SEEDS ?= 1 2 3
JOBS ?= $(shell nproc)

# RTL present on disk, in file-list order.
RTL_LIST := rtl/feed_ctrl.f
RTL := $(foreach f,$(shell cat $(RTL_LIST)),$(wildcard $(f)))

# A test is a folder tests/unit/<name> or tests/top/<name> holding tb_<name>.sv
# and files.f (its testbench sources, one path per line from the repo root).
TEST_DIRS := $(sort $(dir $(wildcard tests/unit/*/files.f tests/top/*/files.f)))
TESTS := $(notdir $(patsubst %/,%,$(TEST_DIRS)))
test_dir = $(patsubst %/,%,$(filter %/$(1)/,$(TEST_DIRS)))
test_src = $(shell cat $(call test_dir,$(1))/files.f)

VL_FLAGS := --binary --timing --assert -DFEED_SVA -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -O1 --build-jobs 2 -CFLAGS -O1
IV_FLAGS := -g2012

.PHONY: all lint test elab clean $(addprefix test-,$(TESTS))
all: lint test elab

# --- simulation -------------------------------------------------------------
# Verilator build and runs: build/vl/<test>/; Icarus: build/iv/<test>/.
# Each run writes seed<N>.log; a run passes when the simulator exits 0 and the
# log has a line starting with "PASS". Known failing tests are listed in
# tests/known_issues.txt and do not fail the target.
define TEST_RULES
$(BUILD)/vl/$(1)/obj/Vtb_$(1): $(RTL) $(call test_src,$(1)) $(RTL_LIST) $(call test_dir,$(1))/files.f
	@mkdir -p $(BUILD)/vl/$(1)
	verilator $(VL_FLAGS) --Mdir $(BUILD)/vl/$(1)/obj --top-module tb_$(1) \
	  -Itests/bfm $(RTL) $(call test_src,$(1)) > $(BUILD)/vl/$(1)/build.log 2>&1 \
	  || (tail -30 $(BUILD)/vl/$(1)/build.log; exit 1)

$(BUILD)/iv/$(1)/sim.vvp: $(RTL) $(call test_src,$(1)) $(RTL_LIST) $(call test_dir,$(1))/files.f
	@mkdir -p $(BUILD)/iv/$(1)
	iverilog $(IV_FLAGS) -s tb_$(1) -Itests/bfm -o $$@ $(RTL) $(call test_src,$(1)) \
	  > $(BUILD)/iv/$(1)/build.log 2>&1 || (tail -30 $(BUILD)/iv/$(1)/build.log; exit 1)

test-$(1)-vl: $(BUILD)/vl/$(1)/obj/Vtb_$(1)
	@for s in $(SEEDS); do \
	  log=$(BUILD)/vl/$(1)/seed$$$$s.log; \
	  timeout 600 $$< +verilator+rand+reset+2 +verilator+seed+$$$$s +seed=$$$$s > $$$$log 2>&1; rc=$$$$?; \
	  tests/check_log $(1) vl $$$$s $$$$rc $$$$log || exit 1; \
	done

test-$(1)-iv: $(BUILD)/iv/$(1)/sim.vvp
	@for s in $(SEEDS); do \
	  log=$(BUILD)/iv/$(1)/seed$$$$s.log; \
	  timeout 600 vvp -n $$< +seed=$$$$s > $$$$log 2>&1; rc=$$$$?; \
	  tests/check_log $(1) iv $$$$s $$$$rc $$$$log || exit 1; \
	done

test-$(1): test-$(1)-vl test-$(1)-iv
endef
$(foreach t,$(TESTS),$(eval $(call TEST_RULES,$(t))))

test: $(addprefix test-,$(TESTS))
	@echo "test: $(words $(TESTS)) testbenches, seeds $(SEEDS), Verilator and Icarus"

clean:
	rm -rf $(BUILD)
