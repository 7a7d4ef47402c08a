# Self-checking testbench of the repair chain and the fuse controller with an eFuse model.
# make                  every configuration and seed below
# make one TABLE=full LINK_STAGES=2 SEED=3
# make RTL_ROOT=dir     takes the RTL from a copy of rtl/

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/repair
RTL_ROOT ?= $(ROOT)/rtl
SEEDS ?= 1 2 3
# table:link stages:longest acknowledge delay
CONFIGS ?= small:0:1 small:1:4 small:3:9 geom:2:3 full:1:2
TABLE ?= small
LINK_STAGES ?= 1
ACK_MAX ?= 4
SEED ?= 1

table_file = $(if $(filter full,$(1)),$(ROOT)/rtl/cfg/gmb_table_full_pkg.sv,$(ROOT)/dv/tables/gmb_table_$(1)_pkg.sv)

RTL := $(RTL_ROOT)/gmb_pkg.sv \
	$(RTL_ROOT)/gmb_pipe.sv \
	$(RTL_ROOT)/gmb_reset_sync.sv \
	$(RTL_ROOT)/gmb_repair_seg.sv \
	$(RTL_ROOT)/gmb_fuse_port.sv \
	$(RTL_ROOT)/gmb_fuse_ctrl.sv \
	$(RTL_ROOT)/gmb_reset_sync_chk.sv \
	$(RTL_ROOT)/gmb_repair_seg_chk.sv \
	$(RTL_ROOT)/gmb_fuse_ctrl_chk.sv \
	$(RTL_ROOT)/gmb_fuse_ctrl_bind.sv
TB := $(CURDIR)/tb_repair.sv

# GMB_COVERAGE_DIR, set by the test runner for coverage, adds line and branch points to the
# build and names the folder where each run writes its data
COVERAGE_DIR := $(GMB_COVERAGE_DIR)
COVERAGE_FLAGS := $(if $(COVERAGE_DIR),--coverage-line)
coverage_file = $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat)

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 2 \
	--top-module tb_repair $(COVERAGE_FLAGS)

SHELL := bash

include $(CURDIR)/../model_cache.mk

.PHONY: all one build clean

all:
	@pass=0; fail=0; for config in $(CONFIGS); do \
	  IFS=: read -r table link ack <<< "$$config"; \
	  $(MAKE) --no-print-directory build TABLE=$$table LINK_STAGES=$$link ACK_MAX=$$ack || exit 1; \
	  dir=$(BUILD)/$${table}_l$${link}_a$${ack}; \
	  for seed in $(SEEDS); do \
	    log=$$dir/seed$$seed.log; \
	    $$dir/Vtb_repair +seed=$$seed $(call coverage_file,$${table}_l$${link}_a$${ack}_s$${seed}) \
	      > $$log 2>&1; \
	    if grep -q " 0 failed" $$log && ! grep -q -E "ERROR|%Error|Assertion failed" $$log; then \
	      echo "pass table $$table link $$link ack $$ack seed $$seed"; pass=$$((pass + 1)); \
	    else \
	      echo "FAIL table $$table link $$link ack $$ack seed $$seed ($$log)"; fail=$$((fail + 1)); \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

build:
	@mkdir -p $(BUILD)
	@$(MODEL_FUNCTIONS) dir=$(BUILD)/$(TABLE)_l$(LINK_STAGES)_a$(ACK_MAX); \
	command="verilator $(VERILATOR_FLAGS) -GLINK_STAGES=$(LINK_STAGES) -GACK_MAX=$(ACK_MAX) \
	  +define+TB_TABLE_PKG=gmb_table_$(TABLE)_pkg --Mdir $$dir -o Vtb_repair \
	  $(RTL) $(call table_file,$(TABLE)) $(TB)"; \
	current "$$command" $$dir Vtb_repair && exit 0; \
	rm -rf $$dir; \
	$$command > $$dir.build.log 2>&1 || { cat $$dir.build.log; exit 1; }; \
	prune "$$command" $$dir

one: build
	$(BUILD)/$(TABLE)_l$(LINK_STAGES)_a$(ACK_MAX)/Vtb_repair +seed=$(SEED)

clean:
	rm -rf $(BUILD)
