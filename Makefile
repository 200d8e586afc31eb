# =============================================================================
# Makefile : lint, test, elaboration and implementation targets
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:

BUILD  := build
NPROC  ?= $(shell nproc)
SEED   ?= 1
PYTHON ?= python3

.DEFAULT_GOAL := all

include tools/tools.mk

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

BUILDS         := lpm4 rpf2
SIZES          := full reduced
REDUCED_PARAMS := NUM_VRF=2 LF1_WORDS=1024 C2_WORDS=1024 LF2_WORDS=2048 C3_WORDS=1024 LF3_WORDS=1024
SIM_LIST       := rtl/sim.f
MACRO          := fakeram7_2048x39
MACRO_MODEL    := dv/models/$(MACRO).sv
KNOWN_ISSUES   := dv/known_issues.txt

top_of    = chn_$(1)_top
build_of  = $(word 1,$(subst _, ,$(1)))
params_of = $(if $(filter reduced,$(word 2,$(subst _, ,$(1)))),$(REDUCED_PARAMS))

# -----------------------------------------------------------------------------
# Process kit
# -----------------------------------------------------------------------------

PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR       := $(PLATFORM_DIR)/lib/NLDM
MACRO_LIBS    := $(LIB_DIR)/$(MACRO).lib
SLOW_LIBS     := $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz,$(LIB_DIR)/asap7sc7p5t_$(group)) \
                 $(MACRO_LIBS)
DONT_USE      := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC           := syn/chn_lpm.sdc

.PHONY: all ci lint test elab coverage formal mutants synth pnr model capacity clean format FORCE

all: ci

ci: lint test elab formal mutants coverage

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

LINT_VARIANTS := $(foreach build,$(BUILDS),$(addprefix $(build)_,$(SIZES))) ecmp
LINT_STAMPS   := $(foreach variant,$(LINT_VARIANTS),$(BUILD)/lint/$(variant).verilator.ok \
                   $(BUILD)/lint/$(variant).slang.ok)

# The resolver has one size and its own simulation list
sim_list_of = $(if $(filter ecmp,$(1)),rtl/ecmp_sim.f,$(SIM_LIST))

lint: $(LINT_STAMPS)
	@echo "lint: $(words $(LINT_STAMPS)) runs clean"

$(BUILD)/lint/%.verilator.ok: FORCE
	@mkdir -p $(@D)
	@$(call lint_verilator,$(call top_of,$(call build_of,$*)),rtl/$(call build_of,$*).f $(call sim_list_of,$*),$(call params_of,$*),rtl/waivers.vlt) \
	  > $(@D)/$*.verilator.log 2>&1 || { cat $(@D)/$*.verilator.log; echo "lint: $* fails Verilator"; exit 1; }
	@touch $@

$(BUILD)/lint/%.slang.ok: FORCE
	@mkdir -p $(@D)
	@$(call lint_slang,$(call top_of,$(call build_of,$*)),rtl/$(call build_of,$*).f $(call sim_list_of,$*),$(call params_of,$*),rtl/waivers.slang) \
	  > $(@D)/$*.slang.log 2>&1 || { cat $(@D)/$*.slang.log; echo "lint: $* fails slang"; exit 1; }
	@touch $@

format:
	@$(call format_check,$(sort $(shell find rtl -name '*.sv')))

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

ELAB_STAMPS := $(BUILDS:%=$(BUILD)/elab/%.ok) $(BUILD)/elab/ecmp.ok

elab: $(ELAB_STAMPS)
	@echo "elab: $(words $(ELAB_STAMPS)) builds clean"

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@$(call elab_check,$(call top_of,$*),rtl/$*.f,$(MACRO_MODEL),$(MACRO),$(@D)/$*_) \
	  > $(@D)/$*.log 2>&1 || { cat $(@D)/$*.log; echo "elab: $* fails"; exit 1; }
	@touch $@

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# A unit bench never stops the run. Its log and exit code go to the results
# checker, which decides against the known-issues list.
UNIT_BENCHES := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
UNIT_LOGS    := $(UNIT_BENCHES:%=$(BUILD)/test/unit/%.log)

# tools/cocotb.mk runs the top-level suite into COCOTB_RESULTS
ifneq ($(wildcard tools/cocotb.mk),)
include tools/cocotb.mk
COCOTB_ABSENT :=
else
COCOTB_ABSENT := --absent "cocotb=tools/cocotb.mk is missing, so the top-level suite cannot run"
endif
COCOTB_RESULTS ?=

test:
	@rm -rf $(BUILD)/test
	@mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k test-run || true
	@$(PYTHON) scripts/check_results.py --known $(KNOWN_ISSUES) \
	  $(foreach log,$(UNIT_LOGS),--unit $(log)) \
	  $(foreach results,$(COCOTB_RESULTS),--junit $(results)) $(COCOTB_ABSENT) \
	  | tee $(BUILD)/test/summary.txt

.PHONY: test-run
test-run: $(UNIT_LOGS) $(COCOTB_RESULTS)

$(BUILD)/test/unit/%.log: FORCE
	@mkdir -p $(@D)
	@echo "test: unit $*"
	@$(call sim_unit,dv/unit/$*/tb.f,$(SEED)) > $@ 2>&1; echo $$? > $(@:.log=.rc)

.PHONY: print-cocotb-results
unit-build-%: FORCE
	@$(call sim_unit_build,dv/unit/$*/tb.f)

print-cocotb-results:
	@echo $(COCOTB_RESULTS)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------

# tools/coverage.mk gives COVERAGE_DATA, the RTL points after the exclusions
COVERAGE_GOAL := 90
include tools/coverage.mk

coverage: $(COVERAGE_DATA)
	@test -n "$(COVERAGE_DATA)" || { echo "coverage: no coverage data defined (COVERAGE_DATA)"; exit 1; }
	@mkdir -p $(BUILD)/coverage
	@$(call coverage_report,$(COVERAGE_DATA),$(BUILD)/coverage/annotated) > $(BUILD)/coverage/summary.txt 2>&1 \
	  || { cat $(BUILD)/coverage/summary.txt; exit 1; }
	@$(PYTHON) scripts/check_coverage.py --goal $(COVERAGE_GOAL) $(BUILD)/coverage/summary.txt

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------

FORMAL_JOBS   := $(wildcard formal/*/*.sby)
FORMAL_STAMPS := $(foreach job,$(FORMAL_JOBS),$(BUILD)/formal/$(notdir $(patsubst %/,%,$(dir $(job))))_$(basename $(notdir $(job))).ok)

formal: $(FORMAL_STAMPS)
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no proofs under formal/"; exit 1; }
	@echo "formal: $(words $(FORMAL_STAMPS)) proofs pass"

# One proof a target, so make runs them side by side
$(BUILD)/formal/%.ok: FORCE
	@mkdir -p $(@D)
	@job=formal/$(firstword $(subst _, ,$*))/$(patsubst $(firstword $(subst _, ,$*))_%,%,$*).sby; \
	work=$(CURDIR)/$(BUILD)/formal/$*; \
	if $(call formal_run,$$job,$$work) > $$work.log 2>&1 && grep -q "^PASS" $$work/status 2>/dev/null; then \
	  echo "formal: $$job PASS"; touch $@; \
	else \
	  echo "formal: $$job $$(cat $$work/status 2>/dev/null || echo ERROR)"; exit 1; \
	fi

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

MUTANT_TABLE := dv/mutants/mutants.tsv

mutants:
	@test -f $(MUTANT_TABLE) || { echo "mutants: no table at $(MUTANT_TABLE)"; exit 1; }
	@$(PYTHON) scripts/mutants_run.py --table $(MUTANT_TABLE) --work $(BUILD)/mutants \
	  --known $(KNOWN_ISSUES) --jobs $(NPROC)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

SYNTH_SUMMARIES := $(BUILDS:%=$(BUILD)/synth/%/summary.txt)

synth: $(SYNTH_SUMMARIES)
	@for summary in $^; do echo "== $$summary"; cat $$summary; done

$(BUILD)/synth/%/summary.txt: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "synth: $*"
	@$(call synth_run,$(call top_of,$*),$(@D),$(SDC),rtl/$*.f,$(SLOW_LIBS),,$(DONT_USE),) \
	  > $(@D)/synth.log 2>&1 || { tail -40 $(@D)/synth.log; echo "synth: $* fails"; exit 1; }
	@$(call synth_log_excerpt,$(@D)/synth.log,$@)

# -----------------------------------------------------------------------------
# Layout of the reduced lpm4
# -----------------------------------------------------------------------------

# The netlist of one synthesis run goes to the router and to the netlist
# simulations side by side. The layout figures are checked apart from the
# routing, so the equivalence check still runs when a figure is missed.
PNR_BUILD   := lpm4
PNR_TOP     ?= $(call top_of,$(PNR_BUILD))
PNR_DIR     := $(abspath $(BUILD)/pnr)
PNR_NETLIST := $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_FLOW    := DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR)/flow \
               SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(NPROC)
PNR_FILES   ?= rtl/$(PNR_BUILD).f
PNR_PARAMS  ?= $(REDUCED_PARAMS)
ROUTED      := $(PNR_DIR)/flow/results/asap7/chn_lpm/base/6_final.v
PNR_STEPS   := $(addprefix $(PNR_DIR)/,figures.ok equivalence.ok gate.ok)

.PHONY: pnr-steps gate

pnr:
	@rm -rf $(PNR_DIR)
	@$(MAKE) --no-print-directory -k -j2 pnr-steps
	@echo "pnr: $(PNR_TOP) routed, sign-off figures met, routed netlist equal to the RTL, netlist runs clean"

pnr-steps: $(PNR_STEPS)

$(PNR_DIR)/synth.ok:
	@mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/check/in
	@echo "pnr: synthesis of $(PNR_TOP)"
	@$(call synth_run,$(PNR_TOP),$(PNR_DIR)/synth,$(SDC),$(PNR_FILES),$(SLOW_LIBS),$(PNR_PARAMS),$(DONT_USE),$(PNR_DIR)/check/in/stages) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -40 $(PNR_DIR)/synth/synth.log; echo "pnr: synthesis fails"; exit 1; }
	@touch $@

$(PNR_DIR)/layout.ok: $(PNR_DIR)/synth.ok
	@echo "pnr: floorplan to routing"
	@$(call layout_flow,$(PNR_FLOW) DESIGN_NAME=$(PNR_TOP),finish) > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; echo "pnr: the layout flow fails"; exit 1; }
	@touch $@

$(PNR_DIR)/figures.ok: $(PNR_DIR)/layout.ok
	@$(PYTHON) scripts/check_layout.py $(PNR_DIR)/flow | tee $(PNR_DIR)/figures.txt
	@touch $@

$(PNR_DIR)/equivalence.ok: $(PNR_DIR)/layout.ok
	@echo "pnr: routed netlist against the RTL"
	@$(call synth_reference,$(PNR_TOP),$(PNR_DIR)/check/in/ref.v,$(PNR_FILES),$(PNR_PARAMS),$(MACRO_LIBS)) \
	  > $(PNR_DIR)/check/ref.log 2>&1 || { tail -20 $(PNR_DIR)/check/ref.log; echo "pnr: no reference"; exit 1; }
	@cp $(ROUTED) $(PNR_DIR)/check/in/routed.v
	@$(call equivalence_job,$(PNR_DIR)/check/job.yaml,$(PNR_TOP),in/ref.v,in/routed.v,$(SLOW_LIBS),in/stages)
	@$(call equivalence_run,$(PNR_DIR)/check) > $(PNR_DIR)/check/equivalence.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/check/equivalence.log; echo "pnr: routed netlist not proven equal"; exit 1; }
	@touch $@

$(PNR_DIR)/gate.ok: $(PNR_DIR)/synth.ok
	@$(MAKE) --no-print-directory gate GATE_NETLIST=$(PNR_NETLIST) GATE_DIR=$(PNR_DIR)/gate
	@touch $@

# -----------------------------------------------------------------------------
# Netlist simulations of the reduced lpm4
# -----------------------------------------------------------------------------

# One top-level test on the synthesized netlist, and a reset from unknown
# state. An unknown value on a control output, or on data while its valid is
# high, fails both runs.
GATE_NETLIST ?= $(PNR_NETLIST)
GATE_DIR     ?= $(PNR_DIR)/gate
GATE_TEST    := test_init_registers
GATE_LISTS   := dv/gate/gate.f
GATE_CELLS   := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) \
                $(PLATFORM_DIR)/verilog/stdcell/empty.v

include tools/gate.mk

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST)"; exit 1; }
	@test -n "$(COCOTB_VPI)" || { echo "gate: cocotb is not installed"; exit 1; }
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)/reset_x $(GATE_DIR)/$(GATE_TEST)
	@echo "gate: reset from unknown state"
	@$(call gate_sim,$(GATE_NETLIST),$(GATE_CELLS),$(GATE_LISTS) dv/gate/reset_x.f,tb) \
	  > $(GATE_DIR)/reset_x/sim.log 2>&1 || { tail -20 $(GATE_DIR)/reset_x/sim.log; echo "gate: reset run fails"; exit 1; }
	@grep -E '^[1-9][0-9]* cycles checked, 0 failed' $(GATE_DIR)/reset_x/sim.log \
	  || { echo "gate: reset run did not finish"; exit 1; }
	@echo "gate: $(GATE_TEST)"
	@$(call gate_cocotb,$(GATE_NETLIST),$(GATE_CELLS),$(GATE_LISTS),$(GATE_TEST),$(GATE_DIR)/$(GATE_TEST)/results.xml) \
	  > $(GATE_DIR)/$(GATE_TEST)/sim.log 2>&1; echo $$? > $(GATE_DIR)/$(GATE_TEST)/sim.rc
	@$(PYTHON) dv/cocotb/merge_results.py --build lpm4_netlist --out $(GATE_DIR)/results.xml \
	  $(GATE_TEST)=$(GATE_DIR)/$(GATE_TEST)/results.xml | tee $(GATE_DIR)/summary.txt
	@! grep -q '^FAIL' $(GATE_DIR)/summary.txt

# -----------------------------------------------------------------------------
# Capacity of the full build, outside CI
# -----------------------------------------------------------------------------

include tools/capacity.mk

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------

ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model:
	@echo "model: model/model.mk is missing"; exit 1
endif

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------

clean:
	rm -rf $(BUILD)

FORCE:
