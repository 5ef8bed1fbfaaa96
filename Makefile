PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)

TOP = nc_top
FILELIST = rtl/nc_top.f

# the equalizer, a block of its own with its own top and file list
EQ_TOP = nc_eq_top
EQ_FILELIST = rtl/nc_eq_top.f

# the CD compensator, likewise a block of its own
CD_TOP = nc_cd_top
CD_FILELIST = rtl/nc_cd_top.f

SHIPPED_LANES = 128 8
SDC = syn/nc_top.sdc

# full-size synthesis, unit by unit
SYNTH_UNITS ?= nc_csr nc_polar nc_fot nc_metric nc_window nc_unwrap nc_out
SYNTH_LANES ?= 128
SYNTH_THREADS ?= $(JOBS)

# The metric array does not fit in memory flat at 128 lanes, so its lanes and
# cells are kept as modules of their own. Paths across their borders are
# timed only in a small enough unit, so a unit with kept modules is built
# again at SYNTH_BORDER_LANES for them.
SYNTH_KEEP_nc_metric = nc_metric_lane nc_metric_cell
SYNTH_BORDER_LANES ?= 16

# Synthesis misses the clock by under 1% in these two units at its default
# effort, so their full-size builds take the next effort level.
SYNTH_EFFORT_nc_metric = 3
SYNTH_EFFORT_nc_eq_grad = 3

# The equalizer's units are read from its own file list. Its filter is over six
# million cells flat at 128 lanes, so its lanes are kept in the same way.
EQ_SYNTH_UNITS ?= nc_eq_fir nc_eq_taps nc_eq_csr nc_eq_err nc_eq_grad
SYNTH_KEEP_nc_eq_fir = nc_eq_fir_lane

# The compensator's transform is built with its column stages kept, so that
# one transform fits beside the others. The forward transform is the unit, and
# the inverse differs only in the signs of its twiddle products.
CD_SYNTH_UNITS ?= nc_cd_frame nc_cd_fft nc_cd_coef nc_cd_out nc_cd_csr
SYNTH_KEEP_nc_cd_fft = nc_cd_fft_stage
synth_words = $(if $(filter $(1),$(EQ_SYNTH_UNITS)),-f $(EQ_FILELIST),\
  $(if $(filter $(1),$(CD_SYNTH_UNITS)),-f $(CD_FILELIST),$(RTL_WORDS)))

# sources of one layout unit, by its prefix
unit_words = $(if $(filter nc_eq_%,$(1)),-f $(EQ_FILELIST),$(if $(filter nc_cd_%,$(1)),-f $(CD_FILELIST),$(RTL_WORDS)))

SYNTH_ALL_UNITS = $(SYNTH_UNITS) $(EQ_SYNTH_UNITS) $(CD_SYNTH_UNITS)
SYNTH_BORDER_UNITS = $(foreach unit,$(SYNTH_ALL_UNITS),$(if $(SYNTH_KEEP_$(unit)),$(unit)))

# layout size and units
PNR_LANES = 8
PNR_DIR = $(BUILD)/pnr
NC_PNR_UNITS = nc_csr nc_polar nc_fot nc_metric_cell nc_metric_lane nc_metric_settings nc_window nc_unwrap nc_out
EQ_PNR_UNITS = nc_eq_csr nc_eq_taps nc_eq_grad nc_eq_fir nc_eq_search nc_eq_freq nc_eq_err

# the compensator is small enough at 8 lanes to be laid out whole
CD_PNR_UNITS = nc_cd_top

# The error unit places two copies of the routed search as macros, from the
# abstract and timing models that the search's layout writes.
PNR_ABSTRACT_UNITS = nc_eq_search
PNR_MACROS_nc_eq_err = nc_eq_search
PNR_ABSTRACT = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/$(1)
pnr_macro_libs = $(foreach macro,$(PNR_MACROS_$(1)),$(abspath $(call PNR_ABSTRACT,$(macro))_WC.lib))
PNR_UNITS ?= $(NC_PNR_UNITS) $(EQ_PNR_UNITS) $(CD_PNR_UNITS)
PNR_JOBS ?= $(JOBS)

# asap7 slow corner, macros last
ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/fakeregfile_64x64.lib \
	$(ASAP7_LIB)/fakeregfile_32x46.lib

VERILATOR_WAIVERS = rtl/lint/verilator.vlt
SLANG_WAIVERS = rtl/lint/slang.f

# the long top-level runs first, the short unit runs fill the end
NC_UNIT_DIRS = dv/tests/unit/metric dv/tests/unit/unwrap dv/tests/unit/window
EQ_TEST_DIRS = $(wildcard dv/tests/eq_top) $(wildcard dv/tests/unit/eq_*)
CD_TEST_DIRS = $(wildcard dv/tests/cd_top) $(wildcard dv/tests/unit/cd_*)
TEST_DIRS = dv/tests/chain dv/tests/top $(EQ_TEST_DIRS) $(CD_TEST_DIRS) $(NC_UNIT_DIRS)

# Neath-CPR's unit runs reach no line, branch or cover point that its top-level
# runs miss, so its coverage is taken from the top level alone. The equalizer's
# folders are taken from EQ_TEST_DIRS.
COVERAGE_DIRS = dv/tests/top
MODEL_TESTS = dv/model/tests

include tools/tools.mk
include mk/signoff.mk

# the file list once it exists, else every module file on its own
ifneq ($(wildcard $(FILELIST)),)
RTL_WORDS = -f $(FILELIST)
RTL_TOPS = $(TOP)
else
RTL_PACKAGES = rtl/nc_pkg.sv $(sort $(filter-out rtl/nc_pkg.sv,$(wildcard rtl/*_pkg.sv)))
RTL_MODULES = $(sort $(filter-out %_pkg.sv,$(wildcard rtl/*.sv)))
RTL_WORDS = $(RTL_PACKAGES) $(RTL_MODULES)
RTL_TOPS = $(basename $(notdir $(RTL_MODULES)))
endif

.PHONY: all lint elab test sweep eq-sweep eq-targets eq-settings synth pnr pnr-report versions clean

all: lint elab test

# one target per tool and build, so that make -j runs them side by side
LINT_TOPS = $(RTL_TOPS) $(if $(wildcard $(EQ_FILELIST)),$(EQ_TOP)) $(if $(wildcard $(CD_FILELIST)),$(CD_TOP))
LINT_BUILDS = $(foreach lanes,$(SHIPPED_LANES),$(addsuffix .$(lanes),$(LINT_TOPS)))
LINT_TARGETS = $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

lint: $(LINT_TARGETS)
	@echo "lint: $(words $(LINT_TARGETS)) passed"

# The metric's lane and cell are linted once each, as blocks of their own, and
# the full-size lint then takes a quarter of the time and under half the memory
# of a flat one. Verilator needs --cc for that and writes C++, which is dropped.
# Optimization stays off, because it deletes dead logic and any loop in it
# before the loop could be reported.
LINT_BLOCKS_nc_top = nc_metric_lane nc_metric_cell
LINT_BLOCKS_nc_eq_top = nc_eq_fir_lane
LINT_WORDS_nc_eq_top = -f $(EQ_FILELIST)
LINT_BLOCKS_nc_cd_top = nc_cd_fft
LINT_WORDS_nc_cd_top = -f $(CD_FILELIST)
lint_words = $(or $(LINT_WORDS_$(1)),$(RTL_WORDS))

comma = ,
EQ_ELAB = echo "elab $(EQ_TOP)$(comma) $$lanes lanes"; \
	$(ELAB_CHECK) --top $(EQ_TOP) -D NC_LANES=$$lanes -f $(EQ_FILELIST) || failed=$$((failed + 1));
CD_ELAB = echo "elab $(CD_TOP)$(comma) $$lanes lanes"; \
	$(ELAB_CHECK) --top $(CD_TOP) -D NC_LANES=$$lanes -f $(CD_FILELIST) || failed=$$((failed + 1));

lint-verilator-%:
	@echo "verilator lint $(basename $*), $(subst .,,$(suffix $*)) lanes"
	@rm -rf $(BUILD)/lint/$* && mkdir -p $(BUILD)/lint/$*
	@{ echo '`verilator_config'; $(foreach block,$(LINT_BLOCKS_$(basename $*)),echo 'hier_block -module "$(block)"';) } \
	  > $(BUILD)/lint/$*/blocks.vlt
	@verilator --cc --hierarchical -O0 -Wall --quiet --Mdir $(BUILD)/lint/$* --top-module $(basename $*) \
	  -DNC_LANES=$(subst .,,$(suffix $*)) $(VERILATOR_WAIVERS) $(BUILD)/lint/$*/blocks.vlt \
	  $(call lint_words,$(basename $*))
	@rm -rf $(BUILD)/lint/$*

lint-slang-%:
	@echo "slang lint $(basename $*), $(subst .,,$(suffix $*)) lanes"
	@slang --quiet -Wextra -Werror --top $(basename $*) \
	  -DNC_LANES=$(subst .,,$(suffix $*)) -f $(SLANG_WAIVERS) $(call lint_words,$(basename $*))

elab:
	@failed=0; \
	for lanes in $(SHIPPED_LANES); do \
	  for top in $(RTL_TOPS); do \
	    echo "elab $$top, $$lanes lanes"; \
	    $(ELAB_CHECK) --top $$top -D NC_LANES=$$lanes $(RTL_WORDS) || failed=$$((failed + 1)); \
	  done; \
	  $(if $(wildcard $(EQ_FILELIST)),$(EQ_ELAB)) \
	  $(if $(wildcard $(CD_FILELIST)),$(CD_ELAB)) \
	done; \
	echo "elab: $$failed failed"; \
	test $$failed -eq 0

test:
	@$(SIM_RUN) --jobs $(JOBS) --build $(BUILD)/test --suite $(TEST_DIRS) --pytest $(MODEL_TESTS)

sweep:
	PYTHONPATH=dv/model $(PYTHON) -m ncmodel.sweep

# the equalizer's word-length sweep, model targets and settings sweep, outside CI
eq-sweep:
	PYTHONPATH=dv/model $(PYTHON) -m eqmodel.sweep

eq-targets:
	PYTHONPATH=dv/model $(PYTHON) -m eqmodel.targets

eq-settings:
	PYTHONPATH=dv/model $(PYTHON) -m eqmodel.settings

# the CD compensator's word-length sweep and model targets, outside CI
.PHONY: cd-sweep cd-targets
cd-sweep:
	PYTHONPATH=dv/model $(PYTHON) -m cdmodel.sweep

cd-targets:
	PYTHONPATH=dv/model $(PYTHON) -m cdmodel.targets

synth:
	@mkdir -p $(BUILD)/synth
	@echo "unit lanes cells registers macros slack_ps borders worst_from worst_to" > $(BUILD)/synth/summary.txt
	@failed=0; \
	$(foreach unit,$(SYNTH_ALL_UNITS), \
	  SYNTH_KEEP="$(SYNTH_KEEP_$(unit))" SYNTH_EFFORT="$(SYNTH_EFFORT_$(unit))" \
	    $(SYNTH_UNIT) $(unit) $(SYNTH_LANES) $(BUILD)/synth/$(unit) \
	    $(call synth_words,$(unit)) >> $(BUILD)/synth/summary.txt || failed=$$((failed + 1)); \
	  tail -1 $(BUILD)/synth/summary.txt;) \
	$(foreach unit,$(SYNTH_BORDER_UNITS), \
	  SYNTH_KEEP="$(SYNTH_KEEP_$(unit))" $(SYNTH_UNIT) $(unit) $(SYNTH_BORDER_LANES) \
	    $(BUILD)/synth/$(unit).$(SYNTH_BORDER_LANES) $(call synth_words,$(unit)) >> $(BUILD)/synth/summary.txt \
	    || failed=$$((failed + 1)); \
	  tail -1 $(BUILD)/synth/summary.txt;) \
	column -t $(BUILD)/synth/summary.txt; \
	missed=$$(awk 'NR > 1 && $$6 ~ /^-/' $(BUILD)/synth/summary.txt | wc -l); \
	echo "synth: $$failed failed, $$missed missed the clock"; \
	test $$failed -eq 0 && test $$missed -eq 0

# One unit at a time, because the 8-lane top is far larger than the flow can
# place here. The metric is laid out as its settings unit, its lane and its cell.
# Every unit's folder is cleared first and -k keeps the others running after
# a unit fails, so that the report and the proofs cover every unit and read
# nothing of an earlier run. A unit of the block lists that is left out of
# PNR_UNITS, or a block with no unit in it, fails the target.
PNR_ALL_UNITS = $(NC_PNR_UNITS) $(EQ_PNR_UNITS) $(CD_PNR_UNITS)
PNR_LEFT_OUT = $(strip $(filter-out $(PNR_UNITS),$(PNR_ALL_UNITS)) \
  $(if $(wildcard $(EQ_FILELIST)),$(if $(filter nc_eq_%,$(PNR_UNITS)),,$(EQ_TOP))) \
  $(if $(wildcard $(CD_FILELIST)),$(if $(filter nc_cd_%,$(PNR_UNITS)),,$(CD_TOP))))

pnr:
	@$(if $(strip $(PNR_UNITS)),,echo "pnr: no units in PNR_UNITS"; exit 1;) \
	status=0; \
	rm -rf $(addprefix $(PNR_DIR)/,$(PNR_UNITS)); \
	$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	$(PYTHON) syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	$(MAKE) --no-print-directory equiv || status=1; \
	$(if $(PNR_LEFT_OUT),echo "pnr: not laid out: $(PNR_LEFT_OUT)"; status=1;) \
	exit $$status

pnr-report:
	@$(PYTHON) syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS)

# A unit with macros of its own waits for the whole layout of each macro that
# the same call lays out, because that layout deletes the old abstract first
# and writes the new one last. Otherwise it lays out any missing abstract.
define PNR_MACRO_RULE
$(call PNR_ABSTRACT,$(1)).lef:
	$$(MAKE) pnr-$(1)
endef
$(foreach macro,$(PNR_ABSTRACT_UNITS),$(eval $(call PNR_MACRO_RULE,$(macro))))
pnr_macro_laid = $(or $(filter pnr-$(1),$(MAKECMDGOALS)),$(and $(filter pnr,$(MAKECMDGOALS)),$(filter $(1),$(PNR_UNITS))))
pnr_macro_deps = $(foreach macro,$(PNR_MACROS_$(1)),\
  $(if $(call pnr_macro_laid,$(macro)),pnr-$(macro),$(call PNR_ABSTRACT,$(macro)).lef))
$(foreach unit,$(PNR_UNITS),$(if $(PNR_MACROS_$(unit)),$(eval pnr-$(unit): $(call pnr_macro_deps,$(unit)))))

# The step databases before the final one take about three quarters of a
# unit's folder, and a whole run with them needs more than 55 GB, so they are
# deleted once a unit is laid out unless PNR_KEEP_STAGES is set.
PLATFORM_NAME = asap7
pnr-%: SYNTH_THREADS = $(PNR_JOBS)
pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@SYNTH_STAGES=$(abspath $(PNR_DIR))/$*/stages SYNTH_BLACKBOX="$(PNR_MACROS_$*)" \
	  SYNTH_MACRO_LIBS="$(call pnr_macro_libs,$*)" $(PNR_SYNTH) $* $(PNR_LANES) $(PNR_DIR)/$*/synth \
	  $(call unit_words,$*)
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$* \
	  WORK_HOME=$(abspath $(PNR_DIR))/$* NUM_CORES=$(PNR_JOBS) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR))/$*/synth/$*.v $(PNR_FLOW_VARS) finish \
	  $(if $(filter $*,$(PNR_ABSTRACT_UNITS)),generate_abstract) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -20 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(if $(PNR_KEEP_STAGES),,@cd $(PNR_DIR)/$*/results/$(PLATFORM_NAME)/$*/base && \
	  rm -f [1-5]_*.odb 6_1_*.odb 6_1_merged.gds route.guide)

# Equivalence of each routed netlist with the RTL at the layout size. The
# flow writes no fill, tap or decap cells into its netlist, and they are
# listed so that one left in it is taken out before the proof.
EQUIV_DIR = $(BUILD)/equiv
PNR_NETLIST = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v
PNR_PHYSICAL_CELLS = TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
	DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R \
	DECAPx10_ASAP7_75t_R

.PHONY: equiv

equiv:
	@mkdir -p $(EQUIV_DIR)
	@echo "unit cells result seconds" > $(EQUIV_DIR)/summary.txt
	@failed=0; \
	$(foreach unit,$(PNR_UNITS), \
	  EQUIV_MACRO_LIBS="$(call pnr_macro_libs,$(unit))" \
	  $(EQUIV_UNIT) $(unit) $(PNR_LANES) $(call PNR_NETLIST,$(unit)) \
	    $(PNR_DIR)/$(unit)/stages $(EQUIV_DIR)/$(unit) $(call unit_words,$(unit)) >> $(EQUIV_DIR)/summary.txt \
	    || failed=$$((failed + 1)); \
	  tail -1 $(EQUIV_DIR)/summary.txt;) \
	column -t $(EQUIV_DIR)/summary.txt; \
	echo "equiv: $$failed of $(words $(PNR_UNITS)) failed"; \
	test $$failed -eq 0

equiv-%:
	@mkdir -p $(EQUIV_DIR)
	@echo "unit cells result seconds"
	@EQUIV_MACRO_LIBS="$(call pnr_macro_libs,$*)" \
	  $(EQUIV_UNIT) $* $(PNR_LANES) $(call PNR_NETLIST,$*) $(PNR_DIR)/$*/stages \
	  $(EQUIV_DIR)/$* $(call unit_words,$*)

# The synthesized top at 8 lanes in a plain testbench, from X and against the
# model. The metric's lanes and cells stay modules of their own, as in make
# synth. A netlist given as GLS_NETLIST is run without synthesis, and gls-rtl
# runs the same testbench on the RTL.
GLS_DIR = $(BUILD)/gls
GLS_LANES = 8
GLS_NETLIST ?=
GLS_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MACROS = dv/macros/fakeregfile_64x64.sv
GLS_TB = dv/tests/gate/tb_gate.sv
GLS_STIMULUS = $(PYTHON) dv/tests/gate/gate_stimulus.py --lanes $(GLS_LANES)
GLS_CHECK = $(PYTHON) dv/tests/gate/gate_check.py --lanes $(GLS_LANES)

# stimulus, simulation and check in one folder: $(call GLS_RUN,DIR,SOURCES,CELLS)
define GLS_RUN
@$(GLS_STIMULUS) --out $(1)/stimulus.txt
@GATE_CELLS="$(3)" GATE_DEFINES="NC_LANES=$(GLS_LANES)" $(GATE_SIM) $(1)/stimulus.txt $(1)/outputs.txt \
  $(2) $(GLS_TB)
@$(GLS_CHECK) --stimulus $(1)/stimulus.txt --output $(1)/outputs.txt
endef

# The equalizer's top runs in a testbench of its own, one line of stimulus a
# cycle, and its filter lanes stay modules as in make synth.
EQ_GLS_NETLIST ?=
EQ_GLS_TB = dv/tests/gate/tb_eq_gate.sv
EQ_GLS_STIMULUS = $(PYTHON) dv/tests/gate/eq_gate_stimulus.py --lanes $(GLS_LANES)
EQ_GLS_CHECK = $(PYTHON) dv/tests/gate/eq_gate_check.py --lanes $(GLS_LANES)

define EQ_GLS_RUN
@$(EQ_GLS_STIMULUS) --out $(1)/stimulus.txt
@GATE_TOP=tb_eq_gate GATE_CELLS="$(3)" GATE_DEFINES="NC_LANES=$(GLS_LANES)" $(GATE_SIM) $(1)/stimulus.txt \
  $(1)/outputs.txt $(2) $(EQ_GLS_TB)
@$(EQ_GLS_CHECK) --stimulus $(1)/stimulus.txt --output $(1)/outputs.txt
endef

.PHONY: gls gls-nc gls-rtl gls-eq gls-eq-rtl
gls: gls-nc gls-eq

gls-nc:
	@rm -rf $(GLS_DIR)/run && mkdir -p $(GLS_DIR)/run
ifeq ($(GLS_NETLIST),)
	@SYNTH_KEEP="$(SYNTH_KEEP_nc_metric)" $(SYNTH_UNIT) $(TOP) $(GLS_LANES) $(GLS_DIR)/synth $(RTL_WORDS)
	$(call GLS_RUN,$(GLS_DIR)/run,$(GLS_DIR)/synth/$(TOP).v $(GLS_MACROS),$(GLS_CELLS))
else
	$(call GLS_RUN,$(GLS_DIR)/run,$(GLS_NETLIST) $(GLS_MACROS),$(GLS_CELLS))
endif

gls-rtl:
	@rm -rf $(GLS_DIR)/rtl && mkdir -p $(GLS_DIR)/rtl
	$(call GLS_RUN,$(GLS_DIR)/rtl,$(RTL_WORDS),)

gls-eq:
	@rm -rf $(GLS_DIR)/eq_run && mkdir -p $(GLS_DIR)/eq_run
ifeq ($(EQ_GLS_NETLIST),)
	@SYNTH_KEEP="$(SYNTH_KEEP_nc_eq_fir)" $(SYNTH_UNIT) $(EQ_TOP) $(GLS_LANES) $(GLS_DIR)/eq_synth -f $(EQ_FILELIST)
	$(call EQ_GLS_RUN,$(GLS_DIR)/eq_run,$(GLS_DIR)/eq_synth/$(EQ_TOP).v $(GLS_MACROS),$(GLS_CELLS))
else
	$(call EQ_GLS_RUN,$(GLS_DIR)/eq_run,$(EQ_GLS_NETLIST) $(GLS_MACROS),$(GLS_CELLS))
endif

gls-eq-rtl:
	@rm -rf $(GLS_DIR)/eq_rtl && mkdir -p $(GLS_DIR)/eq_rtl
	$(call EQ_GLS_RUN,$(GLS_DIR)/eq_rtl,-f $(EQ_FILELIST),)

versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)/test $(BUILD)/synth $(PNR_DIR)
