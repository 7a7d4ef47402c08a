# commands of the synthesis tool and the simulator, included by the Makefile

SIM_RUN := $(PYTHON) tools/run_tests.py

# modules that elab keeps as black boxes: the clock gate wrapper once it exists
ELAB_BLACKBOX ?=

ELAB_RULES := --rules chip --no-latches

# gatesyn lint ends with 1 on a refused rule; warnings are findings here too
$(BUILDS:%=elab-%): elab-%: rtl/%.f
	@mkdir -p $(BUILD_DIR)/elab
	@rm -f $(BUILD_DIR)/elab/$*.run.json
	gatesyn --run-record $(BUILD_DIR)/elab/$*.run.json lint --top $* $(ELAB_RULES) \
	  $(foreach box,$(ELAB_BLACKBOX),--blackbox $(box)) -f rtl/$*.f 2>&1 \
	  | tee $(BUILD_DIR)/elab/$*.log
	@if grep -q -E '^(Warning|ERROR|Error)' $(BUILD_DIR)/elab/$*.log; then \
	  echo "elab $*: findings in $(BUILD_DIR)/elab/$*.log"; exit 1; fi
	@echo "elab $*: clean"
