# Self-checking testbench of the controller, its fail merge and log.
# make            all configurations and seeds below
# make one LOG_DEPTH=4 LINK_STAGES=1 SEED=3
# make RTL_ROOT=dir  takes the RTL from a copy of rtl/

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_diag_log
RTL_ROOT ?= $(ROOT)/rtl
SEEDS ?= 1 2 3 4 5 6
CONFIGS ?= 4_0 4_1 5_3 7_2 64_1

RTL := $(RTL_ROOT)/gmb_pkg.sv \
	$(RTL_ROOT)/gmb_ram_2p.sv \
	$(RTL_ROOT)/gmb_log_fifo.sv \
	$(RTL_ROOT)/gmb_fail_slots.sv \
	$(RTL_ROOT)/gmb_diag_group.sv \
	$(RTL_ROOT)/gmb_diag_log.sv \
	$(RTL_ROOT)/gmb_algo_store.sv \
	$(RTL_ROOT)/gmb_controller.sv \
	$(RTL_ROOT)/gmb_fail_slots_chk.sv \
	$(RTL_ROOT)/gmb_log_fifo_chk.sv \
	$(RTL_ROOT)/gmb_diag_log_chk.sv
TB := $(CURDIR)/tb_gmb_controller.sv

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 4 \
	--top-module tb_gmb_controller

.PHONY: all one clean

all:
	@pass=0; fail=0; for config in $(CONFIGS); do \
	  depth=$${config%_*}; link=$${config#*_}; \
	  $(MAKE) --no-print-directory build LOG_DEPTH=$$depth LINK_STAGES=$$link || exit 1; \
	  for seed in $(SEEDS); do \
	    $(BUILD)/d$${depth}_l$${link}/Vtb_gmb_controller +seed=$$seed > $(BUILD)/d$${depth}_l$${link}_s$$seed.log 2>&1; \
	    if grep -q "^1 passed, 0 failed" $(BUILD)/d$${depth}_l$${link}_s$$seed.log; then \
	      echo "pass depth $$depth link $$link seed $$seed"; pass=$$((pass + 1)); \
	    else \
	      echo "FAIL depth $$depth link $$link seed $$seed ($(BUILD)/d$${depth}_l$${link}_s$$seed.log)"; fail=$$((fail + 1)); \
	    fi; \
	  done; \
	done; echo "$$pass passed, $$fail failed"; test $$fail -eq 0

build:
	@mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) -GLOG_DEPTH=$(LOG_DEPTH) -GLINK_STAGES=$(LINK_STAGES) \
	  -Mdir $(BUILD)/d$(LOG_DEPTH)_l$(LINK_STAGES) $(RTL) $(TB) > $(BUILD)/build_d$(LOG_DEPTH)_l$(LINK_STAGES).log 2>&1 \
	  || (cat $(BUILD)/build_d$(LOG_DEPTH)_l$(LINK_STAGES).log; exit 1)

one: build
	$(BUILD)/d$(LOG_DEPTH)_l$(LINK_STAGES)/Vtb_gmb_controller +seed=$(SEED)

clean:
	rm -rf $(BUILD)
