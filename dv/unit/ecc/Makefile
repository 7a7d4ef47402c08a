# Self-checking testbench of the ecc encoder and decoder against the reference in
# ecc_vectors.py, with the encoder's checker bound.
# make                  every seed below
# make one SEED=3
# make RTL_ROOT=dir     takes the RTL from a copy of rtl/

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/ecc
RTL_ROOT ?= $(ROOT)/rtl
SEEDS ?= 1 2 3
SEED ?= 1
PYTHON ?= python3

RTL := $(RTL_ROOT)/gmb_pkg.sv \
	$(RTL_ROOT)/gmb_ecc_enc.sv \
	$(RTL_ROOT)/gmb_ecc_dec.sv \
	$(RTL_ROOT)/gmb_ecc_dec_chk.sv \
	$(RTL_ROOT)/gmb_ecc_enc_chk.sv
TB := $(CURDIR)/tb_ecc_case.sv \
	$(CURDIR)/tb_ecc.sv

# GMB_COVERAGE_DIR, set by the test runner for coverage, adds line and branch points to the
# build and names the folder where each run writes its data
COVERAGE_DIR := $(GMB_COVERAGE_DIR)
COVERAGE_FLAGS := $(if $(COVERAGE_DIR),--coverage-line)
coverage_file = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 2 \
	--top-module tb_ecc $(COVERAGE_FLAGS)

SHELL := bash

include $(CURDIR)/../model_cache.mk

.PHONY: all one build clean

all: build
	@pass=0; fail=0; for seed in $(SEEDS); do \
	  log=$(BUILD)/seed$$seed.log; \
	  { $(PYTHON) $(CURDIR)/ecc_vectors.py --seed $$seed --out $(BUILD)/seed$$seed && \
	    $(BUILD)/obj/Vtb_ecc +vectors=$(BUILD)/seed$$seed $(call coverage_file,seed$$seed); } \
	    > $$log 2>&1; \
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
	command="verilator $(VERILATOR_FLAGS) --Mdir $(BUILD)/obj -o Vtb_ecc $(RTL) $(TB)"; \
	current "$$command" $(BUILD)/obj Vtb_ecc && exit 0; \
	rm -rf $(BUILD)/obj; \
	$$command > $(BUILD)/build.log 2>&1 || { cat $(BUILD)/build.log; exit 1; }; \
	prune "$$command" $(BUILD)/obj

one: build
	$(PYTHON) $(CURDIR)/ecc_vectors.py --seed $(SEED) --out $(BUILD)/seed$(SEED)
	$(BUILD)/obj/Vtb_ecc +vectors=$(BUILD)/seed$(SEED)

clean:
	rm -rf $(BUILD)
