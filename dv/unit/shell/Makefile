# Self-checking testbench of the repair shells: each layout macro and one more geometry of
# each shell, the shell and macro model against the SRAM model of the other suites.
# make                  every seed below
# make one SEED=3
# make RTL_ROOT=dir     takes the RTL from a copy of rtl/

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/shell
RTL_ROOT ?= $(ROOT)/rtl
SEEDS ?= 1 2 3
SEED ?= 1

RTL := $(RTL_ROOT)/gmb_pkg.sv \
	$(RTL_ROOT)/cfg/gmb_table_layout_pkg.sv \
	$(RTL_ROOT)/layout/gmb_repair_shell.sv \
	$(RTL_ROOT)/layout/gmb_repair_shell_chk.sv \
	$(RTL_ROOT)/layout/gmb_repair_row.sv \
	$(RTL_ROOT)/layout/gmb_repair_col.sv \
	$(RTL_ROOT)/layout/gmb_repair_col_chk.sv \
	$(RTL_ROOT)/layout/gmb_repair_shell_2p.sv \
	$(RTL_ROOT)/layout/gmb_repair_shell_2p_chk.sv
TB := $(ROOT)/dv/tb/gmb_tb_pkg.sv \
	$(ROOT)/dv/tb/gmb_sram_model.sv \
	$(wildcard $(ROOT)/dv/tb/fakeram/*.sv) \
	$(CURDIR)/tb_shell_case.sv \
	$(CURDIR)/tb_shell_case_2p.sv \
	$(CURDIR)/tb_repair_shell.sv

# GMB_COVERAGE_DIR, set by the test runner for coverage, adds line and branch points to the
# build and names the folder where each run writes its data
COVERAGE_DIR := $(GMB_COVERAGE_DIR)
COVERAGE_FLAGS := $(if $(COVERAGE_DIR),--coverage-line)
coverage_file = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 2 \
	--unroll-count 8 --top-module tb_repair_shell -I$(CURDIR) -I$(ROOT)/dv/tb/fakeram $(COVERAGE_FLAGS)

SHELL := bash

include $(CURDIR)/../model_cache.mk

.PHONY: all one build clean

all: build
	@pass=0; fail=0; for seed in $(SEEDS); do \
	  log=$(BUILD)/seed$$seed.log; \
	  $(BUILD)/obj/Vtb_repair_shell +seed=$$seed $(call coverage_file,seed$$seed) > $$log 2>&1; \
	  count=$$(grep -E "^[0-9]+ passed, [0-9]+ failed" $$log); \
	  if [ -n "$$count" ] && grep -q " 0 failed" <<< "$$count" && \
	     ! grep -q -E "ERROR|%Error|Assertion failed" $$log; then \
	    echo "pass seed $$seed: $$count"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL seed $$seed ($$log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

build:
	@mkdir -p $(BUILD)
	@$(MODEL_FUNCTIONS) \
	command="verilator $(VERILATOR_FLAGS) --Mdir $(BUILD)/obj -o Vtb_repair_shell $(RTL) $(TB)"; \
	current "$$command" $(BUILD)/obj Vtb_repair_shell && exit 0; \
	rm -rf $(BUILD)/obj; \
	$$command > $(BUILD)/build.log 2>&1 || { cat $(BUILD)/build.log; exit 1; }; \
	prune "$$command" $(BUILD)/obj

one: build
	$(BUILD)/obj/Vtb_repair_shell +seed=$(SEED)

clean:
	rm -rf $(BUILD)
