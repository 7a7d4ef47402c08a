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

# the layout top: the platform macros are black boxes declared by their port lists
elab-layout: $(LAYOUT_FILELIST) $(LAYOUT_BLACKBOX)
	@mkdir -p $(BUILD_DIR)/elab
	@rm -f $(BUILD_DIR)/elab/$(LAYOUT_TOP).run.json
	gatesyn --run-record $(BUILD_DIR)/elab/$(LAYOUT_TOP).run.json lint --top $(LAYOUT_TOP) $(ELAB_RULES) \
	  --ours $(LAYOUT_BLACKBOX) --empty-blackboxes \
	  $(foreach box,$(ELAB_BLACKBOX),--blackbox $(box)) -f $(LAYOUT_FILELIST) 2>&1 \
	  | tee $(BUILD_DIR)/elab/$(LAYOUT_TOP).log
	@if grep -q -E '^(Warning|ERROR|Error)' $(BUILD_DIR)/elab/$(LAYOUT_TOP).log; then \
	  echo "elab $(LAYOUT_TOP): findings in $(BUILD_DIR)/elab/$(LAYOUT_TOP).log"; exit 1; fi
	@echo "elab $(LAYOUT_TOP): clean"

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
  NUM_CTRLS=$(SYNTH_TABLE_PKG)::NUM_CTRLS MACRO_CFG=$(SYNTH_TABLE_PKG)::MACRO_CFG)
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
	@! grep -n 'SDC-002' $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/synth.log || \
	  { echo "synth $*: a constraint failed or was not read as written"; exit 1; }
	@cat $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/area.txt $(SYNTH_DIR)/$*$(SYNTH_SUFFIX)/timing.txt

# layout of the reduced build under the OpenROAD flow scripts, outside CI:
# make pnr, make equivalence, make gatesim

PNR_TOP ?= gmb_top_layout
PNR_FILES ?= rtl/layout/gmb_top_layout.f
PNR_DIR ?= $(abspath $(BUILD_DIR))/pnr
PNR_CORES ?= 4
PNR_EFFORT ?= medium
PNR_SDC ?= syn/constraints.sdc
PNR_CONFIG ?= syn/layout/config.mk
PNR_FLOW_HOME ?= /opt/orfs/flow
PNR_PLATFORM := $(PNR_FLOW_HOME)/platforms/asap7

include syn/layout/macros.mk

# synthesis at the slow corner with the macros' Liberty last, as for make synth
PNR_LIBS := $(addprefix $(PNR_PLATFORM)/lib/NLDM/, \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(LAYOUT_MACROS:%=%.lib))
PNR_LEFS := $(addprefix $(PNR_PLATFORM)/lef/, \
  asap7_tech_1x_201209.lef \
  asap7sc7p5t_28_R_1x_220121a.lef \
  $(LAYOUT_MACROS:%=%.lef))
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
PNR_DEFINES := GMB_RAM_MACROS

PNR_SYNTH_DIR := $(PNR_DIR)/synth
PNR_NETLIST := $(PNR_SYNTH_DIR)/$(PNR_TOP).v
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_TOP)/base

PNR_FLOW := $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(PNR_FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(PNR_TOP) WORK_HOME=$(PNR_DIR) \
  FLOW_HOME=$(PNR_FLOW_HOME) OPENROAD_EXE=$(shell command -v laypnr) \
  LAYOUT_NETLIST=$(PNR_NETLIST) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-synth pnr-flow pnr-report

pnr: pnr-synth
	$(MAKE) --no-print-directory pnr-flow
	$(MAKE) --no-print-directory pnr-report

# --same-polarity keeps every register as written, and --stages guides the equivalence check
pnr-synth: $(PNR_FILES) $(PNR_SDC)
	@mkdir -p $(PNR_SYNTH_DIR)
	@rm -rf $(PNR_SYNTH_DIR)/stages
	gatesyn --run-record $(PNR_SYNTH_DIR)/run.json --top $(PNR_TOP) \
	  $(foreach lib,$(PNR_LIBS),--lib $(lib)) $(foreach lef,$(PNR_LEFS),--lef $(lef)) \
	  $(foreach cell,$(PNR_DONT_USE),--dont-use '$(cell)') $(foreach define,$(PNR_DEFINES),-D $(define)) \
	  --sdc $(PNR_SDC) --same-polarity --effort $(PNR_EFFORT) --threads $(PNR_CORES) \
	  --stages $(PNR_SYNTH_DIR)/stages -o $(PNR_NETLIST) -f $(PNR_FILES) 2>&1 \
	  | tee $(PNR_SYNTH_DIR)/synth.log
	@! grep -n 'SDC-002' $(PNR_SYNTH_DIR)/synth.log || \
	  { echo "pnr-synth: a constraint failed or was not read as written"; exit 1; }

# The netlist stands in for the flow's own synthesis. -o keeps make from rebuilding it,
# and also from redoing any later stage, so every run starts from empty folders.
pnr-flow:
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run make pnr-synth"; exit 1; }
	rm -rf $(addprefix $(PNR_DIR)/,results logs reports objects)
	@mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp syn/layout/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish 2>&1 \
	  | tee $(PNR_DIR)/flow.log

# The floorplan step reads the hand-written constraints. Its only timer warnings that name
# no constraint come from reading the libraries (STA-1140, STA-1122).
PNR_SDC_LOG := $(PNR_DIR)/logs/asap7/$(PNR_TOP)/base/2_1_floorplan.log

pnr-report:
	$(PYTHON) scripts/layout_report.py $(PNR_DIR)/reports/asap7/$(PNR_TOP)/base \
	  $(PNR_DIR)/logs/asap7/$(PNR_TOP)/base | tee $(PNR_DIR)/figures.txt
	@test -s $(PNR_SDC_LOG) || { echo "pnr-report: no log $(PNR_SDC_LOG)"; exit 1; }
	@! grep -E '^\[(WARNING|ERROR) STA-' $(PNR_SDC_LOG) | grep -v -E 'STA-(1140|1122)\]' || \
	  { echo "pnr-report: the router warned while reading the constraints"; exit 1; }

# Equivalence of the routed netlist with the RTL, in two steps that meet at the synthesized
# netlist from which the router started. gatesyn ref writes the reference of the RTL, and
# scripts/paired_reference.py a copy of it whose registers pair by name with the flip-flops of
# the synthesized netlist, by the record of the synthesis (stages/ladder.txt). equivalence-rtl
# proves the synthesized netlist against both: the reference with registers free and the
# stages as hints, which proves but cannot show a difference, and the copy with registers
# paired, which decides either way. equivalence-route proves the synthesized netlist against
# the routed one with registers paired by name, which --same-polarity allows. eqcheck refuses
# inputs in its working folder, so every job keeps them in in/ below it, and
# tools/equivalence.sh writes and judges each job. equivalence-rtl needs only make pnr-synth.

EQ_DIR ?= $(abspath $(BUILD_DIR))/eq
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQ_SYNTH_NETLIST := $(PNR_RESULTS)/1_2_yosys.v
EQ_LADDER := $(PNR_SYNTH_DIR)/stages/ladder.txt
EQ_BUDGET_RTL ?= 3600
EQ_BUDGET_PAIRED ?= 900
EQ_THREADS ?= $(PNR_CORES)
EQ_CLOCKS := clk tck
EQ_BUGS := dv/gate/netlist_bugs.tsv
EQ_RTL_BUGS := dv/gate/rtl_bugs.tsv
EQ_JOB = tools/equivalence.sh $(1) $(2) $(3) $(4) $(EQ_THREADS) $(PNR_TOP) '$(EQ_CLOCKS)' $(PNR_LIBS)
# the reference of the sources of file list $(2) and its paired copy, into folder $(1)
EQ_REF = { gatesyn --run-record $(1)/run.json ref --top $(PNR_TOP) \
  $(foreach lib,$(PNR_LIBS),--lib $(lib)) $(foreach define,$(PNR_DEFINES),-D $(define)) \
  --findings $(1)/ref.findings -o $(1)/ref.v -f $(2) > $(1)/ref.log 2>&1 \
  || { tail -n 20 $(1)/ref.log; false; }; } && $(PYTHON) scripts/paired_reference.py $(1)/ref.v $(EQ_LADDER) $(1)/paired.v > $(1)/paired.log \
  && cat $(1)/paired.log

.PHONY: equivalence equivalence-ref equivalence-layout equivalence-rtl equivalence-route \
  equivalence-bugs equivalence-bugs-rtl equivalence-bugs-route

equivalence: equivalence-layout equivalence-rtl equivalence-route
	@cat $(EQ_DIR)/rtl/result.txt $(EQ_DIR)/rtl-paired/result.txt $(EQ_DIR)/route/result.txt

# the routed netlist exists and the layout started from the synthesized netlist
equivalence-layout:
	@test -s $(EQ_NETLIST) || { echo "equivalence: no netlist $(EQ_NETLIST), run make pnr"; exit 1; }
	@cmp -s $(PNR_NETLIST) $(EQ_SYNTH_NETLIST) || { echo "equivalence: the layout did not start from $(PNR_NETLIST)"; exit 1; }

equivalence-ref:
	@test -s $(PNR_NETLIST) || { echo "equivalence: no netlist $(PNR_NETLIST), run make pnr-synth"; exit 1; }
	@test -s $(EQ_LADDER) || { echo "equivalence: no stages in $(PNR_SYNTH_DIR)"; exit 1; }
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/ref
	$(call EQ_REF,$(EQ_DIR)/ref,$(PNR_FILES))

# The RTL against the synthesized netlist, in two jobs that must both end equal: rtl with
# registers free, rtl-paired with registers paired. Both run, whatever the first gives.
equivalence-rtl: equivalence-ref
	mkdir -p $(EQ_DIR)/rtl/in $(EQ_DIR)/rtl-paired/in
	cp $(EQ_DIR)/ref/ref.v $(EQ_DIR)/rtl/in/golden.v
	cp $(EQ_DIR)/ref/ref.v.boxes $(EQ_DIR)/rtl/in/golden.v.boxes
	cp $(PNR_NETLIST) $(EQ_DIR)/rtl/in/net.v
	cp -r $(PNR_SYNTH_DIR)/stages $(EQ_DIR)/rtl/in/stages
	cp $(EQ_DIR)/ref/paired.v $(EQ_DIR)/rtl-paired/in/golden.v
	cp $(EQ_DIR)/ref/ref.v.boxes $(EQ_DIR)/rtl-paired/in/golden.v.boxes
	cp $(PNR_NETLIST) $(EQ_DIR)/rtl-paired/in/net.v
	@status=0; \
	$(call EQ_JOB,$(EQ_DIR)/rtl,rtl,equal,$(EQ_BUDGET_RTL)) || status=1; \
	$(call EQ_JOB,$(EQ_DIR)/rtl-paired,rtl-paired,equal,$(EQ_BUDGET_PAIRED)) || status=1; \
	exit $$status

# the synthesized netlist against the routed one
equivalence-route: equivalence-layout equivalence-ref
	mkdir -p $(EQ_DIR)/route/in
	cp $(EQ_SYNTH_NETLIST) $(EQ_DIR)/route/in/golden.v
	cp $(EQ_DIR)/ref/ref.v.boxes $(EQ_DIR)/route/in/golden.v.boxes
	cp $(EQ_NETLIST) $(EQ_DIR)/route/in/net.v
	$(call EQ_JOB,$(EQ_DIR)/route,paired,equal,$(EQ_BUDGET_PAIRED))

# The deliberate test bugs of dv/gate/rtl_bugs.tsv and dv/gate/netlist_bugs.tsv, each planted
# in a copy under build/eq/bugs/<id>/ and checked as the job that checks the real design
# checks it, within the same budget: a copy of the RTL and a copy of the synthesized netlist
# as equivalence-rtl's paired job, a copy of the routed netlist as equivalence-route. Every
# copy must end not equivalent with a counterexample. Both halves run, whatever the first
# gives; each needs the reference of make equivalence-ref (or make equivalence).
equivalence-bugs:
	@rm -rf $(EQ_DIR)/bugs; status=0; \
	$(MAKE) --no-print-directory equivalence-bugs-rtl || status=1; \
	$(MAKE) --no-print-directory equivalence-bugs-route || status=1; \
	echo "equivalence-bugs:"; cat $(EQ_DIR)/bugs/*/result.txt 2>/dev/null; exit $$status

EQ_BUGS_READY = @test -s $(EQ_DIR)/ref/paired.v || { echo "$@: no $(EQ_DIR)/ref, run make equivalence-ref"; exit 1; }

equivalence-bugs-rtl:
	$(EQ_BUGS_READY)
	@test -s $(PNR_NETLIST) || { echo "$@: no netlist $(PNR_NETLIST), run make pnr-synth"; exit 1; }
	@rtl_bugs="$$($(PYTHON) scripts/rtl_bug.py $(EQ_RTL_BUGS) --list)" && \
	netlist_bugs="$$($(PYTHON) scripts/netlist_bug.py $(EQ_BUGS) --list synthesized)" || exit 1; \
	test -n "$$rtl_bugs" && test -n "$$netlist_bugs" || { echo "$@: no rows in $(EQ_RTL_BUGS) or for the synthesized netlist in $(EQ_BUGS)"; exit 1; }; \
	status=0; \
	for bug in $$rtl_bugs; do \
	  folder=$(EQ_DIR)/bugs/$$bug; rm -rf $$folder; mkdir -p $$folder/in; \
	  if ! $(PYTHON) scripts/rtl_bug.py $(EQ_RTL_BUGS) $$bug $(PNR_FILES) $$folder/src; then \
	    echo "$$bug: FAIL the bug could not be planted" | tee $$folder/result.txt; status=1; continue; fi; \
	  if ! { $(call EQ_REF,$$folder,$$folder/src/files.f); }; then \
	    echo "$$bug: FAIL no reference of the copy, see $$folder/ref.log" | tee $$folder/result.txt; status=1; continue; fi; \
	  cp $$folder/paired.v $$folder/in/golden.v; \
	  cp $$folder/ref.v.boxes $$folder/in/golden.v.boxes; \
	  cp $(PNR_NETLIST) $$folder/in/net.v; \
	  $(call EQ_JOB,$$folder,rtl-paired,different,$(EQ_BUDGET_PAIRED)) || status=1; \
	done; \
	for bug in $$netlist_bugs; do \
	  folder=$(EQ_DIR)/bugs/$$bug; rm -rf $$folder; mkdir -p $$folder/in; \
	  cp $(EQ_DIR)/ref/paired.v $$folder/in/golden.v; \
	  cp $(EQ_DIR)/ref/ref.v.boxes $$folder/in/golden.v.boxes; \
	  if ! $(PYTHON) scripts/netlist_bug.py $(EQ_BUGS) $$bug $(PNR_NETLIST) $$folder/in/net.v; then \
	    echo "$$bug: FAIL the bug could not be planted" | tee $$folder/result.txt; status=1; continue; fi; \
	  $(call EQ_JOB,$$folder,rtl-paired,different,$(EQ_BUDGET_PAIRED)) || status=1; \
	done; exit $$status

equivalence-bugs-route: equivalence-layout
	$(EQ_BUGS_READY)
	@netlist_bugs="$$($(PYTHON) scripts/netlist_bug.py $(EQ_BUGS) --list routed)" || exit 1; \
	test -n "$$netlist_bugs" || { echo "$@: no rows for the routed netlist in $(EQ_BUGS)"; exit 1; }; \
	status=0; \
	for bug in $$netlist_bugs; do \
	  folder=$(EQ_DIR)/bugs/$$bug; rm -rf $$folder; mkdir -p $$folder/in; \
	  cp $(EQ_SYNTH_NETLIST) $$folder/in/golden.v; \
	  cp $(EQ_DIR)/ref/ref.v.boxes $$folder/in/golden.v.boxes; \
	  if ! $(PYTHON) scripts/netlist_bug.py $(EQ_BUGS) $$bug $(EQ_NETLIST) $$folder/in/net.v; then \
	    echo "$$bug: FAIL the bug could not be planted" | tee $$folder/result.txt; status=1; continue; fi; \
	  $(call EQ_JOB,$$folder,paired,different,$(EQ_BUDGET_PAIRED)) || status=1; \
	done; exit $$status

# Gate-level runs of the synthesized netlist in Poppy, with the platform's cell models,
# the testbench's macro models and no timing: the netlist starts from X and every control
# output must be known from the release of reset on.

GATESIM_DIR ?= $(abspath $(BUILD_DIR))/gatesim
GATESIM_NETLIST ?= $(PNR_NETLIST)
GATESIM_CYCLES ?= 5000
GATESIM_CELLS := $(wildcard $(PNR_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(PNR_PLATFORM)/verilog/stdcell/empty.v
GATESIM_MODELS := dv/tb/gmb_tb_pkg.sv dv/tb/gmb_sram_model.sv dv/tb/gmb_efuse_model.sv \
  $(sort $(wildcard dv/tb/fakeram/*.sv))
GATESIM_SUITE_MODULE ?= test_gate
GATESIM_TEST ?= march_cm_apb
GATESIM_SEED ?= 26
GATESIM_TIMEOUT ?= 14400

.PHONY: gatesim gatesim-netlist gatesim-reset gatesim-test

# make gatesim synthesizes first where the netlist of pnr-synth is missing or older than a
# file of its file list or its constraints; a netlist given by GATESIM_NETLIST is taken as it is
GATESIM_SOURCES := $(shell sed -n '/^[^+-]/p' $(PNR_FILES) 2>/dev/null) $(PNR_SDC)

gatesim: gatesim-netlist
	$(MAKE) --no-print-directory gatesim-reset
	$(MAKE) --no-print-directory gatesim-test

gatesim-netlist:
	@if [ "$(GATESIM_NETLIST)" = "$(PNR_NETLIST)" ] && { [ ! -s $(PNR_NETLIST) ] || \
	  [ -n "$$(find $(GATESIM_SOURCES) -newer $(PNR_NETLIST) 2>&1)" ]; }; then \
	  echo "gatesim: synthesizing $(PNR_NETLIST) first"; $(MAKE) --no-print-directory pnr-synth || exit 1; fi

gatesim-reset:
	@test -s $(GATESIM_NETLIST) || { echo "gatesim: no netlist $(GATESIM_NETLIST), run make pnr-synth"; exit 1; }
	@test -n "$(filter dv/tb/fakeram/fakeram7_%,$(GATESIM_MODELS))" || { echo "gatesim: no macro models in dv/tb/fakeram"; exit 1; }
	@mkdir -p $(GATESIM_DIR)/reset
	poppy sim rtl/gmb_pkg.sv $(GATESIM_MODELS) dv/gate/gmb_tb_gate_reset.sv \
	  $(GATESIM_NETLIST) $(GATESIM_CELLS) --top gmb_tb_gate_reset \
	  -nospecify --timescale 1ns/1ps --seed 1 +cycles=$(GATESIM_CYCLES) 2>&1 \
	  | tee $(GATESIM_DIR)/reset/sim.log
	@grep -q '^gate reset: PASS' $(GATESIM_DIR)/reset/sim.log || { echo "gatesim-reset: no pass line"; exit 1; }

# The test of the gate suite on the netlist, with cocotb attached through the icarus VPI
# library. The simulator exits 0 after a failed test, so the results file decides, and an
# ERROR or FATAL line of the simulator fails the run too.
gatesim-test:
	@test -s $(GATESIM_NETLIST) || { echo "gatesim: no netlist $(GATESIM_NETLIST), run make pnr-synth"; exit 1; }
	@rm -rf $(GATESIM_DIR)/test
	@mkdir -p $(GATESIM_DIR)/test
	COCOTB_TEST_MODULES=$(GATESIM_SUITE_MODULE) COCOTB_TOPLEVEL=gmb_tb_layout \
	  COCOTB_TEST_FILTER='^$(GATESIM_SUITE_MODULE)\.$(GATESIM_TEST)$$' \
	  COCOTB_RANDOM_SEED=$(GATESIM_SEED) COCOTB_RESULTS_FILE=$(GATESIM_DIR)/test/results.xml \
	  COCOTB_ANSI_OUTPUT=0 PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  PYTHONPATH=$(CURDIR):$(CURDIR)/dv/tests PYTHONDONTWRITEBYTECODE=1 GMB_TABLE=layout \
	  timeout $(GATESIM_TIMEOUT) poppy sim rtl/gmb_pkg.sv rtl/cfg/gmb_table_layout_pkg.sv \
	  -f dv/tb/tb_layout.f $(GATESIM_NETLIST) $(GATESIM_CELLS) --top gmb_tb_layout \
	  -nospecify --timescale 1ns/1ps --seed $(GATESIM_SEED) \
	  -vpi $$(cocotb-config --lib-name-path vpi icarus) 2>&1 | tee $(GATESIM_DIR)/test/sim.log
	@! grep -E '^(ERROR|FATAL)' $(GATESIM_DIR)/test/sim.log || { echo "gatesim-test: simulator errors"; exit 1; }
	@$(PYTHON) -c 'import sys, xml.etree.ElementTree as et; \
	  cases = et.parse(sys.argv[1]).getroot().iter("testcase"); \
	  results = [(case.get("name"), case.find("failure") is None and case.find("error") is None) for case in cases]; \
	  [print(("PASS " if ok else "FAIL ") + name) for name, ok in results]; \
	  sys.exit(0 if results and all(ok for _, ok in results) else 1)' $(GATESIM_DIR)/test/results.xml
