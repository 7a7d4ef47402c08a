# make test runs every test of the online engine and the collar's window path at each
# LINK_STAGES; RTL_ROOT=dir takes the RTL from a copy

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/online
RTL_ROOT ?= $(ROOT)/rtl
RTL := $(abspath $(RTL_ROOT))
LINKS ?= 0 1 2 3
TESTS ?= basic short faults resets grant run enable offline start settings
SEED ?= 1
VERILATOR ?= verilator

SRCS := $(RTL)/gmb_pkg.sv $(RTL)/gmb_online_pkg.sv tb_online_pkg.sv \
        $(RTL)/gmb_sync.sv $(RTL)/gmb_reset_sync.sv $(RTL)/gmb_pipe.sv $(RTL)/gmb_ram_2p.sv \
        $(RTL)/gmb_online_seq.sv $(RTL)/gmb_online_sig.sv $(RTL)/gmb_online.sv \
        $(RTL)/gmb_collar.sv $(RTL)/gmb_collar_chk.sv $(RTL)/gmb_online_chk.sv \
        $(RTL)/gmb_online_bind.sv tb_online_bind.sv tb_online.sv

# GMB_COVERAGE_DIR, set by the test runner for coverage, adds line and branch points to the
# build and names the folder where each run writes its data
COVERAGE_DIR := $(GMB_COVERAGE_DIR)
COVERAGE_FLAGS := $(if $(COVERAGE_DIR),--coverage-line)
coverage_file = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
          --top-module tb_online -j 2 $(COVERAGE_FLAGS)

include $(CURDIR)/../model_cache.mk

.PHONY: test build
build:
	@$(MODEL_FUNCTIONS) mkdir -p $(BUILD); set -e; for link in $(LINKS); do \
	  dir=$(BUILD)/l$$link; \
	  command="$(VERILATOR) $(VFLAGS) -GLINK_STAGES=$$link --Mdir $$dir -o Vtb_online $(SRCS)"; \
	  if current "$$command" $$dir Vtb_online; then continue; fi; \
	  rm -rf $$dir; \
	  $$command > $$dir.log 2>&1 || { cat $$dir.log; exit 1; }; \
	  prune "$$command" $$dir; \
	done

test: build
	@pass=0; fail=0; \
	for link in $(LINKS); do for test in $(TESTS); do \
	  name="$$test link $$link"; log=$(BUILD)/l$$link/$$test.log; \
	  if timeout 900 $(BUILD)/l$$link/Vtb_online +verilator+seed+$(SEED) +test=$$test \
	       $(call coverage_file,l$${link}_$${test}) \
	       > $$log 2>&1 && grep -q "TEST PASSED" $$log; then \
	    pass=$$((pass + 1)); echo "PASS $$name"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$name ($$log)"; \
	  fi; \
	done; done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
