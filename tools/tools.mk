BUILD_DIR ?= build
JOBS      ?= 2
SEED      ?= 1
FLOW_HOME ?= /opt/orfs/flow

TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR  := $(abspath $(TOOLS_DIR)/..)
BUILD_ABS  = $(abspath $(BUILD_DIR))

# DESIGN
TOP           ?= kt_mud
RTL_F         ?= rtl/kt_mud.f
PARAMS        ?=
SYNTH_DEFINES ?= KT_RAM_MACROS

ELAB_BUILDS    ?= default min
ELAB_F_default ?= rtl/kt_mud.f
ELAB_F_min     ?= rtl/kt_mud_min.f
CLOCK_GATE     ?=

PNR_UNITS  ?=
PNR_F      ?= $(RTL_F)
# A unit takes syn/<unit>.f when there is one, else PNR_F.
pnr_list    = $(or $(PNR_F_$(1)),$(wildcard syn/$(1).f),$(PNR_F))
PNR_CONFIG ?= $(REPO_DIR)/syn/config.mk

EQ_UNIT    ?=
EQ_F       ?= $(call pnr_list,$(EQ_UNIT))
EQ_NETLIST ?=
EQ_PARAMS  ?= $(PNR_PARAMS_$(EQ_UNIT))
EQ_CLOCKS  ?= clk
EQ_RESET   ?=
EQ_BUDGET  ?= 3600
EQ_GOLDEN_X ?= free
EQ_BOXES   ?=
# Boxes that are hard macros of the unit (PNR_MACROS_<unit>) keep the plain
# name of their cell, as in the layout, and the synthesis reads their models
# as the layout's does. Other boxes get a name for each set of parameters.
eq_macros     = $(filter $(PNR_MACROS_$(EQ_UNIT)),$(EQ_BOXES))
eq_box_args   = $(if $(EQ_BOXES),$(addprefix --blackbox ,$(EQ_BOXES)) $(if $(eq_macros),,--boxes-by-parameters))
eq_synth_args = $(eq_box_args) $(foreach macro,$(eq_macros),--lib $(ABSTRACT_DIR)/$(macro)/$(macro)_WC.lib)


# LIBRARIES
ASAP7_DIR  := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_, \
                AO_RVT_SS_nldm_211120.lib.gz \
                INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz \
                SEQ_RVT_SS_nldm_220123.lib \
                SIMPLE_RVT_SS_nldm_211120.lib.gz)
RAM_MACROS ?= $(sort $(shell grep -rhoE 'fake(ram7|ram|regfile)_[0-9]+x[0-9]+' $(REPO_DIR)/rtl 2>/dev/null))
SYNTH_LIBS  = $(ASAP7_LIBS) $(foreach macro,$(RAM_MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC        := $(REPO_DIR)/syn/constraints.sdc
# Some register arrays above 4,096 bits are meant to stay in flops, because
# they are read whole or from several ports at once (the Gram array's operand
# banks hold 64 kbit, the Cholesky engine's side information 8 kbit).
MEM_MAX_BITS ?= 65536
LAYPNR     ?= $(shell command -v laypnr)

RECORD_CHECK = python3 $(TOOLS_DIR)/run_record.py

empty :=
space := $(empty) $(empty)
comma := ,
yaml_list = $(subst $(space),$(comma)$(space),$(strip $(foreach word,$(1),'$(word)')))

# SYNTHESIS RUN
# Arguments are the output stem, top, file list, parameters and extra words.
# The macro libraries are read last because the first library sets the time
# unit. --same-polarity keeps each register in its written sense, which the
# equivalence check needs.
define gatesyn_run
rm -f $(1).run.json; gatesyn --run-record $(1).run.json --top $(2) $(addprefix --lib ,$(SYNTH_LIBS)) --sdc $(SDC) \
  $(foreach pattern,$(DONT_USE),--dont-use '$(pattern)') --same-polarity --mem-max-bits $(MEM_MAX_BITS) --threads $(JOBS) \
  --stat $(1).stat -o $(1).v $(addprefix -D,$(SYNTH_DEFINES)) $(addprefix -G,$(4)) $(5) -f $(3) > $(1).log 2>&1; \
  status=$$?; grep -E '^(ERROR|Warning|Note: \[FLOW-04)' $(1).log; $(RECORD_CHECK) $(1).run.json $$status
endef

.PHONY: elab synth synth-paths pnr equiv equiv-ref

# ELABORATION CHECK
# A build also fails on a read whose index can pass the end of its array
# (SV-276) or always does (SV-250), because simulation gives x there and the
# netlist any value. elab_gate.py counts these warnings in the log and checks
# the count against the run record.
ELAB_BARRED ?= SV-250 SV-276

elab: $(addprefix elab-,$(ELAB_BUILDS))

elab-%:
	$(if $(ELAB_F_$*),,$(error ELAB_F_$* names no file list))
	@mkdir -p $(BUILD_DIR)/elab
	@rm -f $(BUILD_DIR)/elab/$*.run.json
	@gatesyn --run-record $(BUILD_DIR)/elab/$*.run.json lint --top $(TOP) --rules chip --no-latches \
	  $(if $(CLOCK_GATE),--blackbox $(CLOCK_GATE) --gate $(CLOCK_GATE)) \
	  $(addprefix -G,$(PARAMS) $(ELAB_PARAMS_$*)) -f $(ELAB_F_$*) > $(BUILD_DIR)/elab/$*.log 2>&1; \
	  status=$$?; grep -E '^(ERROR|Warning|Note: \[[A-Z]+-[0-9]+\] [0-9]+ more like these)' $(BUILD_DIR)/elab/$*.log; \
	  $(RECORD_CHECK) $(BUILD_DIR)/elab/$*.run.json $$status && \
	  python3 $(TOOLS_DIR)/elab_gate.py $(BUILD_DIR)/elab/$*.log $(BUILD_DIR)/elab/$*.run.json $(ELAB_BARRED)

# SYNTHESIS
synth:
	@mkdir -p $(BUILD_DIR)/synth
	@$(call gatesyn_run,$(BUILD_DIR)/synth/$(TOP),$(TOP),$(RTL_F),$(PARAMS))
	@rm -f $(BUILD_DIR)/synth/report.run.json
	@gatesyn --run-record $(BUILD_DIR)/synth/report.run.json $(TOOLS_DIR)/synth_report.tcl \
	  $(TOP) $(BUILD_DIR)/synth/$(TOP).v $(SDC) $(BUILD_DIR)/synth/$(TOP).stat \
	  $(BUILD_DIR)/synth/summary.txt $(SYNTH_LIBS) > $(BUILD_DIR)/synth/timing.rpt 2>&1; \
	  $(RECORD_CHECK) $(BUILD_DIR)/synth/report.run.json $$?
	@grep -q '^Note: \[FLOW-040\]' $(BUILD_DIR)/synth/$(TOP).log || { echo "no FLOW-040 result line"; exit 1; }
	@sed -n 's/^Note: \[FLOW-040\] /estimate         /p' $(BUILD_DIR)/synth/$(TOP).log >> $(BUILD_DIR)/synth/summary.txt
	@cat $(BUILD_DIR)/synth/summary.txt

# PATHS FROM REGISTERS AND MACROS, AND PER UNIT
# A unit synthesized alone takes its inputs as chip ports, so its worst slack
# is often that of a port. This times the netlist of the last synth run from
# its registers and from its RAM macros only, and then gives the path to the
# worst endpoint of each instance of the top (paths.txt). PATH_UNITS names
# the groups that must have a timed endpoint.
PATH_UNITS ?=

synth-paths:
	@test -f $(BUILD_DIR)/synth/$(TOP).v || { echo "no netlist of $(TOP) in $(BUILD_DIR)/synth"; exit 1; }
	@rm -f $(BUILD_DIR)/synth/paths.run.json $(BUILD_DIR)/synth/paths.txt
	@gatesyn --run-record $(BUILD_DIR)/synth/paths.run.json $(TOOLS_DIR)/synth_paths.tcl \
	  $(TOP) $(BUILD_DIR)/synth/$(TOP).v $(SDC) $(SYNTH_LIBS) > $(BUILD_DIR)/synth/paths.rpt 2>&1; \
	  $(RECORD_CHECK) $(BUILD_DIR)/synth/paths.run.json $$?
	@grep -q '^Endpoint' $(BUILD_DIR)/synth/paths.rpt || { echo "no timed path in $(BUILD_DIR)/synth/paths.rpt"; exit 1; }
	@python3 $(TOOLS_DIR)/synth_paths.py $(BUILD_DIR)/synth/paths.rpt $(BUILD_DIR)/synth/paths.txt $(PATH_UNITS)

# LAYOUT
# The flow's own make is started with an empty MAKEFLAGS, so that the
# variables given to this make do not reach it.
pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(if $(PNR_UNITS),,$(error PNR_UNITS names no unit))

# HARD MACROS
# A unit of PNR_ABSTRACTS also gets the abstract of its routed layout, a LEF
# and a Liberty model for each corner, which is copied to ABSTRACT_DIR/<unit>
# so that the flow database can be deleted. A unit that holds others as hard
# macros names them in PNR_MACROS_<unit>. Its synthesis keeps them as black
# boxes and reads their slow-corner models, so that the boxes are written as
# cells without parameters, and its layout needs their abstracts first: the
# layout of the macro when it is in PNR_UNITS as well, else its abstract.
PNR_ABSTRACTS  ?=
ABSTRACT_DIR   ?= $(BUILD_ABS)/abstract
ABSTRACT_CORNERS := WC BC
abstract_files  = $(ABSTRACT_DIR)/$(1)/$(1).lef $(foreach corner,$(ABSTRACT_CORNERS),$(ABSTRACT_DIR)/$(1)/$(1)_$(corner).lib)
pnr_macro_args  = $(foreach macro,$(PNR_MACROS_$(1)),--blackbox $(macro) --lib $(ABSTRACT_DIR)/$(macro)/$(macro)_WC.lib)
pnr_macro_needs = $(foreach macro,$(PNR_MACROS_$(1)),$(if $(filter $(macro),$(PNR_UNITS)),pnr-$(macro),$(ABSTRACT_DIR)/$(macro)/$(macro).lef))

flow_make = MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  DESIGN_NAME=$(1) WORK_HOME=$(BUILD_ABS)/pnr/$(1) FLOW_HOME=$(FLOW_HOME) \
  SYNTH_NETLIST_FILES=$(BUILD_ABS)/pnr/$(1)/netlist/$(1).v ABSTRACT_DIR=$(ABSTRACT_DIR) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS)

$(ABSTRACT_DIR)/%.lef:
	$(if $(filter $(notdir $*),$(PNR_ABSTRACTS)),,$(error $(notdir $*) is not in PNR_ABSTRACTS))
	@$(MAKE) --no-print-directory pnr-$(notdir $*)

.SECONDEXPANSION:
pnr-%: $$(call pnr_macro_needs,$$*)
	@rm -rf $(BUILD_DIR)/pnr/$* $(if $(filter $*,$(PNR_ABSTRACTS)),$(ABSTRACT_DIR)/$*)
	@mkdir -p $(BUILD_DIR)/pnr/$*/netlist
	@$(call gatesyn_run,$(BUILD_DIR)/pnr/$*/netlist/$*,$*,$(call pnr_list,$*),$(PNR_PARAMS_$*),$(call pnr_macro_args,$*))
	@test -x "$(LAYPNR)" || { echo "router not found"; exit 1; }
	$(call flow_make,$*) > $(BUILD_DIR)/pnr/$*/flow.log 2>&1 || \
	  { tail -30 $(BUILD_DIR)/pnr/$*/flow.log; exit 1; }
	@python3 $(TOOLS_DIR)/pnr_summary.py $(BUILD_DIR)/pnr/$* $* > $(BUILD_DIR)/pnr/$*/summary.txt; \
	  status=$$?; cat $(BUILD_DIR)/pnr/$*/summary.txt; exit $$status
	$(if $(filter $*,$(PNR_ABSTRACTS)),@$(MAKE) --no-print-directory abstract-$*)

# The abstract is written from the routed database of the last layout. The
# flow's target generate_abstract would first rerun the flow from synthesis,
# because its own rules take the netlist as new, so its recipe is run alone.
# The models of both corners name their library after the cell, and the timer
# warns of a library read twice, so each gets the name of its corner.
abstract-%:
	@test -f $(BUILD_DIR)/pnr/$*/results/asap7/$*/base/6_final.odb || { echo "no routed layout of $*"; exit 1; }
	$(call flow_make,$*) do-generate_abstract > $(BUILD_DIR)/pnr/$*/abstract.log 2>&1 || \
	  { tail -30 $(BUILD_DIR)/pnr/$*/abstract.log; exit 1; }
	@mkdir -p $(ABSTRACT_DIR)/$*
	@cp $(BUILD_DIR)/pnr/$*/results/asap7/$*/base/$*.lef $(ABSTRACT_DIR)/$*/
	@for corner in $(ABSTRACT_CORNERS); do \
	  sed '0,/^library *($*)/s//library ($*_'$$corner')/' $(BUILD_DIR)/pnr/$*/results/asap7/$*/base/$*_$$corner.lib \
	    > $(ABSTRACT_DIR)/$*/$*_$$corner.lib; \
	  grep -q "^library ($*_$$corner)" $(ABSTRACT_DIR)/$*/$*_$$corner.lib || { echo "no library line in the $$corner model"; exit 1; }; \
	done
	@ls -l $(call abstract_files,$*)

# HOLD BUFFERS
# The router names the delay buffers of its hold repair hold<n>. hold_trace.py
# follows each chain of them in a routed netlist back to the registers, macros
# or ports that start its path and forward to those that end it, and counts
# the buffers per pair of start and end groups.
HOLD_UNIT    ?= $(firstword $(PNR_UNITS))
HOLD_NETLIST ?= $(BUILD_DIR)/pnr/$(HOLD_UNIT)/results/asap7/$(HOLD_UNIT)/base/6_final.v

.PHONY: hold-trace
hold-trace:
	@test -f $(HOLD_NETLIST) || { echo "no routed netlist $(HOLD_NETLIST)"; exit 1; }
	@python3 $(TOOLS_DIR)/hold_trace.py $(HOLD_NETLIST) $(SYNTH_LIBS)

# SIMULATION
# fourstate_run compiles and runs a testbench at once, with the arguments of tb_run in the Makefile.
# Plusargs may follow the call. The C++ sources of the DPI model are compiled into a library in
# FOURSTATE_DPI_DIR once for all runs, which the mutant runner points at one folder for every copy.
FOURSTATE_DPI_DIR ?= $(BUILD_ABS)/fourstate_dpi
fourstate_run = FOURSTATE_DPI_DIR=$(FOURSTATE_DPI_DIR) $(TOOLS_DIR)/fourstate_run.sh $(1) $(2) '$(6)' $(SEED) \
                $(3) $(4)

# NETLIST SIMULATION
# The netlist runs take the default build with the Gram array at 64 lanes,
# because the full-size netlist is too large to simulate here. Synthesis of
# the netlist is a target of its own, and the runs fail when it is missing.
NETLIST_PARAMS ?= KT_GRAM_LANES=64
NETLIST_DIR    ?= $(BUILD_DIR)/netlist
NETLIST        ?= $(NETLIST_DIR)/kt_mud.v
# The flat netlist of the top ran out of memory past 13 GB, so every module
# (NETLIST_KEEP=all) or the modules named are kept with the ports of their
# text. Each is then built on its own, once for all its instances, and nothing
# is optimised across their borders.
NETLIST_KEEP   ?= all
netlist_keep    = $(if $(filter all,$(NETLIST_KEEP)),--hierarchical,$(addprefix --keep ,$(NETLIST_KEEP))) \
                  $(if $(NETLIST_KEEP),--keep-ports)

NETLIST_TEST   ?= top_smoke
NETLIST_PROGRESS ?= 50
ASAP7_CELLS    := $(ASAP7_DIR)/verilog/stdcell
netlist_run     = $(TOOLS_DIR)/netlist_run.sh $(1) $(2) $(NETLIST) $(ASAP7_CELLS) $(SEED) $(JOBS) $(3) $(4)

.PHONY: netlist netlist-xstart netlist-test
netlist:
	@mkdir -p $(NETLIST_DIR)
	@$(call gatesyn_run,$(NETLIST_DIR)/kt_mud,kt_mud,$(RTL_F),$(NETLIST_PARAMS), \
	  $(netlist_keep))

netlist-xstart:
	@$(call netlist_run,$(NETLIST_DIR)/xstart,kt_tb_xstart,'\[xstart\] PASSED',-f dv/tb/kt_tb_xstart.f)

netlist-test:
	@$(call netlist_run,$(NETLIST_DIR)/$(NETLIST_TEST),kt_tb_top,'\[tb\] $(NETLIST_TEST) PASSED', \
	  -f dv/tb/kt_tb_netlist.f -f $(TOP_TB_DPI) +seed=$(SEED) +test=$(NETLIST_TEST) +progress=$(NETLIST_PROGRESS))

# EQUIVALENCE
# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real folder with everything under out/.
EQ_DIR = $(BUILD_ABS)/equiv/$(EQ_UNIT)

# The reference of the RTL and its findings, of which those that name x, z or
# undriven nets are printed.
define eq_reference
rm -f $(EQ_DIR)/ref.run.json; gatesyn --run-record $(EQ_DIR)/ref.run.json ref --top $(EQ_UNIT) $(addprefix --lib ,$(SYNTH_LIBS)) \
  -o $(EQ_DIR)/out/ref.v --findings $(EQ_DIR)/out/ref.findings $(eq_box_args) \
  $(addprefix -D,$(SYNTH_DEFINES)) $(addprefix -G,$(EQ_PARAMS)) -f $(EQ_F) > $(EQ_DIR)/ref.log 2>&1; \
  $(RECORD_CHECK) $(EQ_DIR)/ref.run.json $$? && \
  { grep -E '^(x|z|undriven|full_case|parallel_case|latch) ' $(EQ_DIR)/out/ref.findings || true; }
endef

equiv-ref:
	$(if $(EQ_UNIT),,$(error EQ_UNIT names no unit))
	@mkdir -p $(EQ_DIR)/out
	@rm -f $(EQ_DIR)/out/ref.v.boxes
	@$(eq_reference)

equiv:
	$(if $(EQ_UNIT),,$(error EQ_UNIT names no unit))
	$(if $(and $(eq_macros),$(filter-out $(eq_macros),$(EQ_BOXES))),$(error EQ_BOXES mixes hard macros and other boxes))
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/out
	@$(call gatesyn_run,$(EQ_DIR)/out/net,$(EQ_UNIT),$(EQ_F),$(EQ_PARAMS),--stages $(EQ_DIR)/out/st $(eq_synth_args))
	$(if $(EQ_NETLIST),@cp $(EQ_NETLIST) $(EQ_DIR)/out/net.v)
	@$(eq_reference)
	@{ echo "input_paths:"; \
	   echo "  - ['out/ref.v', 'out/ref.v.boxes']"; \
	   echo "  - ['out/net.v', 'out/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(EQ_UNIT)'"; \
	   echo "verilog_design2_top: '$(EQ_UNIT)'"; \
	   echo "liberty_files: [$(call yaml_list,$(realpath $(SYNTH_LIBS)))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: $(EQ_GOLDEN_X)"; \
	   echo "coarse_cells: true"; \
	   echo "clock: [$(call yaml_list,$(EQ_CLOCKS))]"; \
	   echo "hints: ['out/st']"; \
	   $(if $(EQ_RESET),echo "reset: {$(EQ_RESET)}"; echo "reset_cycles: 2";) \
	   echo "threads: $(JOBS)"; \
	   echo "budget_wall_s: $(EQ_BUDGET)"; \
	   echo "report_json: 'report.json'"; } > $(EQ_DIR)/job.yaml
	cd $$(realpath $(EQ_DIR)) && eqcheck --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; grep -E 'Verdict|ERROR|error' $(EQ_DIR)/eqcheck.log; exit $$status

# TOOL PRESENCE
.PHONY: tools-check
tools-check:
	@for tool in gatesyn poppy; do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
