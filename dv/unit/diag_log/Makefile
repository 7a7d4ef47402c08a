# Self-checking testbench of the controller, its fail merge and log.
# make            all configurations and seeds below, JOBS compiles or runs at a time
# make one LOG_DEPTH=4 LINK_STAGES=1 SEED=3
# make RTL_ROOT=dir  takes the RTL from a copy of rtl/

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_diag_log
RTL_ROOT ?= $(ROOT)/rtl
SEEDS ?= 1 2 3 4 5 6
# log depth_link stages
CONFIGS ?= 4_0 4_1 5_3 7_2 64_1
JOBS ?= 2

RTL := $(RTL_ROOT)/gmb_pkg.sv \
	$(RTL_ROOT)/gmb_ram_2p.sv \
	$(RTL_ROOT)/gmb_log_fifo.sv \
	$(RTL_ROOT)/gmb_fail_slots.sv \
	$(RTL_ROOT)/gmb_fail_pool.sv \
	$(RTL_ROOT)/gmb_diag_group.sv \
	$(RTL_ROOT)/gmb_diag_log.sv \
	$(RTL_ROOT)/gmb_algo_store.sv \
	$(RTL_ROOT)/gmb_controller.sv \
	$(RTL_ROOT)/gmb_fail_slots_chk.sv \
	$(RTL_ROOT)/gmb_fail_pool_chk.sv \
	$(RTL_ROOT)/gmb_log_fifo_chk.sv \
	$(RTL_ROOT)/gmb_diag_log_chk.sv
TB := $(CURDIR)/tb_gmb_controller.sv

# GMB_COVERAGE_DIR, set by the test runner for coverage, adds line and branch points to the
# build and names the folder where each run writes its data
COVERAGE_DIR := $(GMB_COVERAGE_DIR)
COVERAGE_FLAGS := $(if $(COVERAGE_DIR),--coverage-line)
coverage_file = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

VERILATOR_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 1 \
	--top-module tb_gmb_controller $(COVERAGE_FLAGS)
MODEL := Vtb_gmb_controller

# The simulator's run-time library takes half of a build and does not depend on the
# parameters, so it is compiled once and linked into every configuration.
RUNTIME := $(BUILD)/runtime

SHELL := bash

include $(CURDIR)/../model_cache.mk

# d<depth>_l<link> per configuration
config_dirs := $(foreach config,$(CONFIGS),d$(subst _,_l,$(config)))
runs := $(foreach dir,$(config_dirs),$(foreach seed,$(SEEDS),$(dir)_s$(seed)))
depth_of = $(patsubst d%,%,$(firstword $(subst _l, ,$(1))))
link_of = $(lastword $(subst _l, ,$(1)))
dir_of = $(firstword $(subst _s, ,$(1)))
seed_of = $(lastword $(subst _s, ,$(1)))
name_of = depth $(call depth_of,$(call dir_of,$(1))) link $(call link_of,$(call dir_of,$(1))) seed $(call seed_of,$(1))

.PHONY: all one build runtime clean $(config_dirs:%=build-%) $(runs:%=run-%)

all:
	@mkdir -p $(BUILD)
	@rm -f $(runs:%=$(BUILD)/%.result)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(config_dirs:%=build-%) $(runs:%=run-%); \
	status=$$?; pass=0; fail=0; \
	for run in $(runs); do \
	  result=$(BUILD)/$$run.result; \
	  if [ -s $$result ]; then cat $$result; else echo "FAIL $$run not run"; fi; \
	  if grep -q "^pass" $$result 2>/dev/null; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	for dir in $(config_dirs); do \
	  test -s $(BUILD)/$$dir/built || { echo "FAIL build of $$dir ($(BUILD)/build_$$dir.log)"; fail=$$((fail + 1)); }; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0 -a $$status -eq 0

$(config_dirs:%=build-%): build-%: runtime
	@$(MAKE) --no-print-directory build LOG_DEPTH=$(call depth_of,$*) LINK_STAGES=$(call link_of,$*)

# every seed of a configuration reuses its one build
$(foreach dir,$(config_dirs),$(foreach seed,$(SEEDS),$(eval run-$(dir)_s$(seed): build-$(dir))))

$(runs:%=run-%): run-%:
	@$(BUILD)/$(call dir_of,$*)/$(MODEL) +seed=$(call seed_of,$*) $(call coverage_file,$*) \
	  > $(BUILD)/$*.log 2>&1; \
	if grep -q "^1 passed, 0 failed" $(BUILD)/$*.log; then \
	  echo "pass $(call name_of,$*)" > $(BUILD)/$*.result; \
	else \
	  echo "FAIL $(call name_of,$*) ($(BUILD)/$*.log)" > $(BUILD)/$*.result; \
	fi

# A build is skipped while its command, this file, the simulator version, the run-time
# library and every source are as they were, so that a later make with the same RTL
# reuses it. A configuration keeps only its binary once linked, so the precompiled headers
# (two of about 80 MB each) do not pile up. A rebuild starts in an empty folder, because a
# build stopped part way can leave a precompiled header that make takes as current.
runtime:
	@mkdir -p $(RUNTIME)
	@command="verilator $(VERILATOR_FLAGS) -Mdir $(RUNTIME) $(RTL) $(TB)"; \
	signature=$$({ echo "$$command"; verilator --version; cat $(CURDIR)/Makefile; } | md5sum); \
	if [ "$$(cat $(RUNTIME)/built 2>/dev/null)" = "$$signature" ]; then exit 0; fi; \
	rm -f $(RUNTIME)/built; \
	{ MAKEFLAGS= $$command && \
	  objects=$$($(MAKE) -s --no-print-directory -C $(RUNTIME) -f $(MODEL).mk \
	    --eval '.PHONY: list-global-objects' --eval 'list-global-objects: ; @echo $$(VK_GLOBAL_OBJS)' \
	    list-global-objects) && \
	  test -n "$$objects" && \
	  $(MAKE) --no-silent -C $(RUNTIME) -f $(MODEL).mk $$objects && \
	  echo "$$objects" > $(RUNTIME)/global_objects; } > $(BUILD)/build_runtime.log 2>&1 \
	  || { cat $(BUILD)/build_runtime.log; exit 1; }; \
	echo "$$signature" > $(RUNTIME)/built

build: runtime
	@$(MODEL_FUNCTIONS) dir=$(BUILD)/d$(LOG_DEPTH)_l$(LINK_STAGES); \
	command="verilator $(VERILATOR_FLAGS) -GLOG_DEPTH=$(LOG_DEPTH) -GLINK_STAGES=$(LINK_STAGES) -Mdir $$dir $(RTL) $(TB)"; \
	signature=$$({ echo "$$command"; verilator --version; cat $(CURDIR)/Makefile $(RUNTIME)/built $(RTL) $(TB); } | md5sum); \
	if [ -x $$dir/$(MODEL) ] && [ "$$(cat $$dir/built 2>/dev/null)" = "$$signature" ]; then exit 0; fi; \
	rm -rf $$dir; \
	libs=$$(for object in $$(cat $(RUNTIME)/global_objects); do echo -n "$(RUNTIME)/$$object "; done); \
	test -n "$$libs" || { echo "no run-time objects in $(RUNTIME)"; exit 1; }; \
	{ MAKEFLAGS= $$command && \
	  $(MAKE) --no-silent -C $$dir -f $(MODEL).mk VM_GLOBAL_FAST= VM_GLOBAL_SLOW= LIBS="$$libs"; } \
	  > $(BUILD)/build_d$(LOG_DEPTH)_l$(LINK_STAGES).log 2>&1 \
	  || { cat $(BUILD)/build_d$(LOG_DEPTH)_l$(LINK_STAGES).log; exit 1; }; \
	clear_generated $$dir; \
	echo "$$signature" > $$dir/built

one: build
	$(BUILD)/d$(LOG_DEPTH)_l$(LINK_STAGES)/$(MODEL) +seed=$(SEED)

clean:
	rm -rf $(BUILD)
