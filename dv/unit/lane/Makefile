# make test ISSUE=rtl runs the lane on the issue stage and data generator of rtl/,
# ISSUE=standin on the behavioural ones kept here; RTL_ROOT=dir takes the RTL from a copy.
# COLLAR=standin puts the behavioural collar kept here, with the bench's own code, in place
# of rtl/gmb_collar.sv and leaves out the collar's checker.

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/lane
RTL_ROOT ?= $(ROOT)/rtl
RTL := $(abspath $(RTL_ROOT))
ISSUE ?= rtl
SEEDS ?= 1 2 3
VERILATOR ?= verilator

# configuration:link stages[:1 for the safety build, which adds online windows];
# configurations 3 and 4 are two-port macros, run by test-twoport
BUILDS ?= 0:3 1:3 2:1 1:0
BUILDS_TWOPORT ?= 3:3 4:1 3:0 3:2:1 4:0:1
# configurations 5 to 8 are ecc entries, run by test-ecc on the stand-in collar and by
# test-ecc-rtl on the collar and codec of rtl/
BUILDS_ECC ?= 5:3 6:1 7:3 8:0 5:1
FAULTS ?= 0 1
FAULTS_ECC ?= 0 1 2 3 4
COLLAR ?= rtl
JOBS ?= 4

ifeq ($(ISSUE),standin)
ISSUE_SRCS := gmb_data_gen_standin.sv gmb_issue_standin.sv
else
ISSUE_SRCS := $(RTL)/gmb_data_gen.sv $(RTL)/gmb_addr_gen.sv \
              $(RTL)/gmb_sequencer.sv $(RTL)/gmb_issue.sv \
              $(RTL)/gmb_issue_chk.sv
endif

ifeq ($(COLLAR),standin)
COLLAR_SRCS := gmb_collar_standin.sv
BIND_SRC := $(BUILD)/bind_standin.sv
COLLAR_TAG := _collar
else
COLLAR_SRCS := $(wildcard $(RTL)/gmb_ecc_enc.sv $(RTL)/gmb_ecc_dec.sv) $(RTL)/gmb_collar.sv \
               $(RTL)/gmb_collar_chk.sv
BIND_SRC := $(RTL)/gmb_mem_wrap_bind.sv
COLLAR_TAG :=
endif

SRCS := $(RTL)/gmb_pkg.sv $(RTL)/gmb_chk_pkg.sv tb_lane_pkg.sv $(RTL)/gmb_pipe.sv $(ISSUE_SRCS) \
        $(RTL)/gmb_fail_fifo.sv $(RTL)/gmb_compare.sv $(COLLAR_SRCS) \
        $(RTL)/gmb_lane.sv $(RTL)/gmb_mem_wrap.sv \
        $(RTL)/gmb_fail_fifo_chk.sv $(RTL)/gmb_lane_chk.sv \
        $(RTL)/gmb_mem_wrap_chk.sv $(BIND_SRC) tb_lane.sv

# GMB_COVERAGE_DIR, set by the test runner for coverage, adds line and branch points to the
# build and names the folder where each run writes its data
COVERAGE_DIR := $(GMB_COVERAGE_DIR)
COVERAGE_FLAGS := $(if $(COVERAGE_DIR),--coverage-line)
coverage_file = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
          --top-module tb_lane -j $(JOBS) $(COVERAGE_FLAGS)

include $(CURDIR)/../model_cache.mk

.PHONY: test build test-twoport test-ecc test-ecc-rtl
test-twoport:
	@$(MAKE) -s test BUILDS="$(BUILDS_TWOPORT)"

test-ecc:
	@$(MAKE) -s test BUILDS="$(BUILDS_ECC)" COLLAR=standin FAULTS="$(FAULTS_ECC)"

test-ecc-rtl:
	@$(MAKE) -s test BUILDS="$(BUILDS_ECC)" COLLAR=rtl FAULTS="$(FAULTS_ECC)"

# the wrapper's binds without the collar's checker, which reads the RTL collar's own flops
$(BUILD)/bind_standin.sv: $(RTL)/gmb_mem_wrap_bind.sv
	@mkdir -p $(BUILD)
	@awk '/^bind gmb_collar /{skip = 1} !skip {print} skip && /^\);/ {skip = 0}' $< > $@

build: $(if $(filter standin,$(COLLAR)),$(BUILD)/bind_standin.sv)
	@$(MODEL_FUNCTIONS) mkdir -p $(BUILD); set -e; for b in $(BUILDS); do \
	  cfg=$${b%%:*}; rest=$${b#*:}; link=$${rest%%:*}; safety=$${rest#$$link}; \
	  safety=$${safety#:}; name=$(ISSUE)$(COLLAR_TAG)_c$${cfg}_l$${link}$${safety:+_s$$safety}; \
	  dir=$(BUILD)/$$name; \
	  command="$(VERILATOR) $(VFLAGS) -GCONFIG=$$cfg -GLINK_STAGES=$$link -GSAFETY=$${safety:-0} \
	    --Mdir $$dir -o Vtb_lane $(SRCS)"; \
	  if current "$$command" $$dir Vtb_lane; then continue; fi; \
	  rm -rf $$dir; \
	  $$command > $$dir.log 2>&1 || { mkdir -p $$dir; cat $$dir.log; exit 1; }; \
	  prune "$$command" $$dir; \
	done

test: build
	@pass=0; fail=0; \
	for b in $(BUILDS); do \
	  cfg=$${b%%:*}; rest=$${b#*:}; link=$${rest%%:*}; safety=$${rest#$$link}; \
	  safety=$${safety#:}; name=$(ISSUE)$(COLLAR_TAG)_c$${cfg}_l$${link}$${safety:+_s$$safety}; \
	  dir=$(BUILD)/$$name; \
	  for seed in $(SEEDS); do for fault in $(FAULTS); do \
	    test="config $$cfg link $$link$${safety:+ safety} seed $$seed fault $$fault"; \
	    log=$$dir/run_s$${seed}_f$${fault}.log; \
	    if $$dir/Vtb_lane +verilator+seed+$$seed +fault=$$fault \
	         $(call coverage_file,$${name}_s$${seed}_f$${fault}) > $$log 2>&1 && \
	       grep -q "TEST PASSED" $$log; then \
	      pass=$$((pass + 1)); echo "PASS $$test"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL $$test ($$log)"; \
	    fi; \
	  done; done; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
