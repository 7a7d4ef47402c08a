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

# synthesis at the ASAP7 slow corner, outside CI: make synth [SYNTH_TOPS=top]

SYNTH_TOPS ?= gmb_top_prod gmb_top_safety
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_EFFORT ?= medium
SYNTH_THREADS ?= $(JOBS)
SYNTH_SEED ?= 0

FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# worst case (SS, 0.63 V, 100 C) RVT cells; the sequential library comes first, because
# the first library sets the time unit (ps) and the macros' is in ns
SYNTH_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeregfile_64x64.lib)
SYNTH_LEFS := $(addprefix $(ASAP7_DIR)/lef/, \
  asap7_tech_1x_201209.lef \
  asap7sc7p5t_28_R_1x_220121a.lef \
  fakeregfile_64x64.lef)

# the platform's own list of cells kept out of synthesis
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# arrays over 4,096 bits become register file macros (rtl/gmb_ram_2p.sv)
SYNTH_DEFINES := GMB_RAM_MACROS

# SYNTH_TABLE=name builds the tops on the macro table dv/tables/gmb_table_<name>_pkg.sv
# in place of the full one, in build/synth/<top>_<name>; SYNTH_SEED=n other than 0 draws
# the gate order anew, into a folder ending in _seed<n>
SYNTH_TABLE ?=
SYNTH_TABLE_PKG := $(if $(SYNTH_TABLE),gmb_table_$(SYNTH_TABLE)_pkg)
SYNTH_PARAMETERS := $(if $(SYNTH_TABLE),NUM_MACROS=$(SYNTH_TABLE_PKG)::NUM_MACROS \
  MACRO_CFG=$(SYNTH_TABLE_PKG)::MACRO_CFG)
SYNTH_SUFFIX := $(if $(SYNTH_TABLE),_$(SYNTH_TABLE))$(if $(filter-out 0,$(SYNTH_SEED)),_seed$(SYNTH_SEED))

.PHONY: synth $(SYNTH_TOPS:%=synth-%)

synth: $(SYNTH_TOPS:%=synth-%)

$(SYNTH_TOPS:%=synth-%): synth-%: rtl/%.f syn/constraints.sdc syn/groups.tcl tools/synth.tcl
	@mkdir -p $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)
	sed '$(if $(SYNTH_TABLE),\#rtl/gmb_pkg.sv#a dv/tables/$(SYNTH_TABLE_PKG).sv)' rtl/$*.f \
	  > $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/files.f
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_DEFINES="$(SYNTH_DEFINES)" SYNTH_PARAMETERS="$(SYNTH_PARAMETERS)" \
	  SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_SEED=$(SYNTH_SEED) \
	  gatesyn --run-record $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/run.json tools/synth.tcl $* \
	  $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/files.f syn/constraints.sdc syn/groups.tcl \
	  $(SYNTH_DIR)/$*$(SYNTH_SUFFIX) 2>&1 | tee $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/synth.log
	@cat $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/area.txt $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/timing.txt
