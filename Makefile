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
params_of = $(if $(filter reduced,$(word 2,$(subst _, ,$(1)))),$(REDUCED_PARAMS_$(call build_of,$(1))))

# The IPv6 engine sizes its pools from one shift
REDUCED_PARAMS_lpm4 := $(REDUCED_PARAMS)
REDUCED_PARAMS_rpf2 := $(REDUCED_PARAMS)
REDUCED_PARAMS_lpm6 := NUM_VRF=2 POOL_SHIFT=4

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

LINT_VARIANTS := $(foreach build,$(BUILDS),$(addprefix $(build)_,$(SIZES))) ecmp lpm6_full lpm6_reduced
LINT_STAMPS   := $(foreach variant,$(LINT_VARIANTS),$(BUILD)/lint/$(variant).verilator.ok \
                   $(BUILD)/lint/$(variant).slang.ok)

# The resolver has one size and its own simulation list, as has the IPv6 engine
sim_list_of = $(if $(filter ecmp,$(1)),rtl/ecmp_sim.f,$(if $(filter lpm6,$(call build_of,$(1))),rtl/lpm6_sim.f,$(SIM_LIST)))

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

ELAB_STAMPS := $(BUILDS:%=$(BUILD)/elab/%.ok) $(BUILD)/elab/ecmp.ok $(BUILD)/elab/lpm6.ok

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

# Benches run a second time with their unit from a random start state, and
# the module whose instances start at random
UNIT_START_BENCHES           := lpm6_merge
UNIT_START_MODULE_lpm6_merge := chn_lpm6_merge
UNIT_START_LOGS              := $(UNIT_START_BENCHES:%=$(BUILD)/test/unit/%_start.log)
UNIT_LOGS                    += $(UNIT_START_LOGS)

# tools/cocotb.mk runs the top-level suite into COCOTB_RESULTS
ifneq ($(wildcard tools/cocotb.mk),)
include tools/cocotb.mk
COCOTB_ABSENT :=
else
COCOTB_ABSENT := --absent "cocotb=tools/cocotb.mk is missing, so the top-level suite cannot run"
endif
COCOTB_RESULTS ?=

# The reference models' own checks, judged with the other results
MODEL_RESULTS := $(BUILD)/test/model/results.xml

test:
	@rm -rf $(BUILD)/test
	@mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k test-run || true
	@$(PYTHON) scripts/check_results.py --known $(KNOWN_ISSUES) \
	  $(foreach log,$(UNIT_LOGS),--unit $(log)) \
	  $(foreach results,$(COCOTB_RESULTS) $(MODEL_RESULTS),--junit $(results)) $(COCOTB_ABSENT) \
	  | tee $(BUILD)/test/summary.txt

.PHONY: test-run
test-run: $(UNIT_LOGS) $(COCOTB_RESULTS) $(MODEL_RESULTS)

$(MODEL_RESULTS): FORCE
	@mkdir -p $(@D)
	@echo "test: reference models"
	@$(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=$@ dv/model > $(@D)/pytest.log 2>&1 || true

$(BUILD)/test/unit/%.log: FORCE
	@mkdir -p $(@D)
	@echo "test: unit $*"
	@TIMEFORMAT='%U %S %R'; { time $(call sim_unit,dv/unit/$*/tb.f,$(SEED)) > $@ 2>&1; } 2> $(@:.log=.cpu); \
	  echo $$? > $(@:.log=.rc)

$(UNIT_START_LOGS): $(BUILD)/test/unit/%_start.log: FORCE
	@mkdir -p $(@D)
	@echo "test: unit $* from a random start state"
	@TIMEFORMAT='%U %S %R'; { time $(call sim_unit_random_start,dv/unit/$*/tb.f,$(SEED),$(UNIT_START_MODULE_$*)) \
	  > $@ 2>&1; } 2> $(@:.log=.cpu); echo $$? > $(@:.log=.rc)

# Processor time of the timed runs under the build folder, per suite
.PHONY: cpu-report
cpu-report:
	@$(PYTHON) scripts/cpu_report.py $(BUILD) --runs 20

.PHONY: print-cocotb-results
unit-build-%: FORCE
	@$(call sim_unit_build,dv/unit/$*/tb.f)

print-cocotb-results:
	@echo $(COCOTB_RESULTS)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------

# tools/coverage.mk gives COVERAGE_DATA, the RTL points after the exclusions,
# and COVERAGE_COVERS, the verdict of every cover point of the checkers. A
# cover point that no run hits fails the target unless dv/known_issues.txt
# lists it as cover.<checker>.<label> with its reason.
COVERAGE_GOAL := 90
include tools/coverage.mk

coverage: $(COVERAGE_DATA)
	@test -n "$(COVERAGE_DATA)" || { echo "coverage: no coverage data defined (COVERAGE_DATA)"; exit 1; }
	@mkdir -p $(BUILD)/coverage
	@$(call coverage_report,$(COVERAGE_DATA),$(BUILD)/coverage/annotated) > $(BUILD)/coverage/summary.txt 2>&1 \
	  || { cat $(BUILD)/coverage/summary.txt; exit 1; }
	@$(PYTHON) scripts/check_coverage.py --goal $(COVERAGE_GOAL) --covers $(COVERAGE_COVERS) $(BUILD)/coverage/summary.txt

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

# Under make -j the runs take the caller's job slots, the top-level tests
# first. Each test has the wall clock of a suite run.
mutants:
	@test -f $(MUTANT_TABLE) || { echo "mutants: no table at $(MUTANT_TABLE)"; exit 1; }
	@$(PYTHON) scripts/mutants_run.py --table $(MUTANT_TABLE) --work $(BUILD)/mutants \
	  --known $(KNOWN_ISSUES) --jobs $(NPROC) --timeout $(or $(COCOTB_TIMEOUT),900)

# The equivalence jobs of the rows proved equivalent, each on every core. The
# rows whose test column names a test after "equiv:" take too long to prove in
# every CI run. There the mutants target checks that the named test still lets
# them live, and this target proves them again.
MUTANT_PROOFS = $(shell awk -F'\t' '$$6 ~ /^equiv/ {print $$1}' $(MUTANT_TABLE))

.PHONY: mutants-proofs
mutants-proofs:
	@$(PYTHON) scripts/mutants_run.py --table $(MUTANT_TABLE) --work $(BUILD)/mutants-proofs \
	  --known $(KNOWN_ISSUES) --proofs --ids $(MUTANT_PROOFS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# Both LPM builds, the ECMP resolver and the IPv6 engine, at full size. Each
# block takes the SDC of its layout (PNR_SDC_<block>), and rpf2, which has
# none, takes the LPM constraints.
SYNTH_BLOCKS    := $(BUILDS) ecmp lpm6
SYNTH_SUMMARIES := $(SYNTH_BLOCKS:%=$(BUILD)/synth/%/summary.txt)

synth: $(SYNTH_SUMMARIES)
	@for summary in $^; do echo "== $$summary"; cat $$summary; done

$(BUILD)/synth/%/summary.txt: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "synth: $*"
	@$(call synth_run,$(call top_of,$*),$(@D),$(or $(PNR_SDC_$*),$(SDC)),rtl/$*.f,$(SLOW_LIBS),,$(DONT_USE),) \
	  > $(@D)/synth.log 2>&1 || { tail -40 $(@D)/synth.log; echo "synth: $* fails"; exit 1; }
	@$(call synth_log_excerpt,$(@D)/synth.log,$@)

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

# One block is laid out a run (PNR_BUILD). Each block has its layout config
# and SDC in syn/. The routed netlist is proven equal to the RTL in two
# steps. The RTL is proven equal to the synthesized netlist in one job a
# unit, with the other units as boxes, and in one job for the top's own logic
# with every unit as a box. The synthesized netlist is then proven equal to
# the routed netlist whole, register by register. A unit in PNR_ALONE lies
# inside another unit and is proven from its own ports, with the parameters
# given in PNR_PARAMS_<unit>. A unit in PNR_UNRESET has no reset of its own
# and is compared from power-up.
PNR_BUILD ?= lpm4

PNR_TOP_lpm4     := chn_lpm4_top
PNR_FILES_lpm4   := rtl/lpm4.f
PNR_PARAMS_lpm4  := $(REDUCED_PARAMS)
PNR_SDC_lpm4     := syn/chn_lpm.sdc
PNR_ALONE_lpm4   := chn_delta_match chn_delta_offer chn_delta_find chn_merge_step chn_merge_seq \
                    chn_merge_build chn_merge_cover chn_merge_reloc
PNR_UNITS_lpm4   := chn_fe chn_l1_stage chn_chunk_stage chn_resolve chn_upd_proc chn_delta_buf \
                    chn_merge chn_alloc chn_regs $(PNR_ALONE_lpm4)
PNR_UNRESET_lpm4 := chn_delta_find

PNR_PARAMS_chn_delta_offer := NUM_VRF=2

# The reference cannot box a unit that takes a type parameter from its
# parent, so the delta buffer's job keeps its entry match and offer inside
PNR_INSIDE_lpm4_chn_delta_buf := chn_delta_match chn_delta_offer

PNR_TOP_lpm6     := chn_lpm6_top
PNR_FILES_lpm6   := rtl/lpm6.f
PNR_PARAMS_lpm6  := $(REDUCED_PARAMS_lpm6)
PNR_SDC_lpm6     := syn/chn_lpm6.sdc
# A unit proven alone takes its default types, which are the IPv4 ones, so
# the shared units inside the IPv6 delta buffer and merge engine are proven
# with their parents
PNR_ALONE_lpm6   := chn_delta_find chn_lpm6_merge_seq chn_lpm6_merge_cover chn_lpm6_merge_reloc \
                    chn_lpm6_merge_store
PNR_UNITS_lpm6   := chn_fe chn_l1_stage chn_chunk_stage chn_resolve chn_upd_proc chn_delta_buf \
                    chn_lpm6_merge chn_alloc chn_lpm6_regs $(PNR_ALONE_lpm6)
PNR_UNRESET_lpm6 := chn_delta_find

PNR_TOP_ecmp     := chn_ecmp_top
PNR_FILES_ecmp   := rtl/ecmp.f
PNR_PARAMS_ecmp  :=
PNR_SDC_ecmp     := syn/chn_ecmp.sdc
PNR_UNITS_ecmp   :=
PNR_ALONE_ecmp   :=
PNR_UNRESET_ecmp :=

# Wall budget of each equivalence job in seconds, with their own for the
# delta buffer and its entry selection, the IPv6 merge sequencer and
# relocation, and the routed netlist. A budget named with the build goes
# before one named with the unit alone.
PNR_BUDGET                           := 1200
PNR_BUDGET_chn_delta_buf             := 3600
PNR_BUDGET_chn_delta_offer           := 900
PNR_BUDGET_chn_delta_find            := 600
PNR_BUDGET_lpm6_chn_delta_buf        := 3600
PNR_BUDGET_lpm6_chn_lpm6_merge_seq   := 3600
PNR_BUDGET_lpm6_chn_lpm6_merge_reloc := 3600
PNR_BUDGET_routed                    := 2400

PNR_TOP     := $(PNR_TOP_$(PNR_BUILD))
PNR_FILES   := $(PNR_FILES_$(PNR_BUILD))
PNR_PARAMS  := $(PNR_PARAMS_$(PNR_BUILD))
PNR_SDC     := $(PNR_SDC_$(PNR_BUILD))
PNR_UNITS   := $(PNR_UNITS_$(PNR_BUILD))
PNR_ALONE   := $(PNR_ALONE_$(PNR_BUILD))
PNR_UNRESET := $(PNR_UNRESET_$(PNR_BUILD))
PNR_CONFIG  := syn/$(PNR_BUILD).mk

# Registers without a reset keep their unknown first value in the netlist for
# as many clocks as the reset is held in the equivalence check, so that no
# power-up value is chosen that the RTL does not have.
PNR_POWER_UP := 8

# The netlist of one synthesis run goes to the router and to the netlist
# simulations side by side. The layout figures are checked apart from the
# routing, so the equivalence check still runs when a figure is missed.
PNR_DIR     := $(abspath $(BUILD)/pnr/$(PNR_BUILD))
PNR_NETLIST := $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_FLOW    := DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) WORK_HOME=$(PNR_DIR)/flow \
               SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(NPROC)
ROUTED      := $(PNR_DIR)/flow/results/asap7/$(PNR_BUILD)/base/6_final.v
PNR_JOBS    := top $(PNR_UNITS)
PNR_STEPS   := $(addprefix $(PNR_DIR)/,figures.ok equivalence.ok gate.ok)

.PHONY: pnr-steps gate

pnr:
	@test -f $(PNR_CONFIG) || { echo "pnr: no layout config $(PNR_CONFIG)"; exit 1; }
	@test -f $(PNR_FILES) || { echo "pnr: no file list $(PNR_FILES)"; exit 1; }
	@rm -rf $(PNR_DIR)
	@$(MAKE) --no-print-directory -k -j3 pnr-steps
	@echo "pnr: $(PNR_TOP) routed, sign-off figures met, routed netlist equal to the RTL, netlist runs clean"

pnr-steps: $(PNR_STEPS)

$(PNR_DIR)/synth.ok:
	@mkdir -p $(PNR_DIR)/synth
	@echo "pnr: synthesis of $(PNR_TOP)"
	@$(call synth_run,$(PNR_TOP),$(PNR_DIR)/synth,$(PNR_SDC),$(PNR_FILES),$(SLOW_LIBS),$(PNR_PARAMS),$(DONT_USE),,$(PNR_UNITS),$(PNR_POWER_UP)) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -40 $(PNR_DIR)/synth/synth.log; echo "pnr: synthesis fails"; exit 1; }
	@touch $@

# The layout is the longest step, so it takes the first job slot after
# synthesis, and the equivalence jobs and netlist simulations share the rest
$(PNR_DIR)/layout.ok: $(PNR_DIR)/synth.ok
	@echo "pnr: floorplan to routing"
	@$(call layout_flow,$(PNR_FLOW) DESIGN_NAME=$(PNR_TOP),finish) > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; echo "pnr: the layout flow fails"; exit 1; }
	@touch $@

$(PNR_DIR)/figures.ok: $(PNR_DIR)/layout.ok
	@$(PYTHON) scripts/check_layout.py $(PNR_DIR)/flow $(PNR_SDC) | tee $(PNR_DIR)/figures.txt
	@touch $@

# -----------------------------------------------------------------------------
# Equivalence chain
# -----------------------------------------------------------------------------

# Each job lists its verdict and wall time in check/JOB/result.txt, and
# check/summary.txt gathers them, the routed job last. A job that does not
# end in a proof fails. The unit jobs need only the synthesized netlist, so
# they run beside the layout.
equivalence_top_of = $(if $(filter $(1),$(PNR_ALONE)),$(1),$(PNR_TOP))
equivalence_params = $(if $(filter $(1),$(PNR_ALONE)),$(PNR_PARAMS_$(1)),$(PNR_PARAMS))
equivalence_mode   = $(if $(filter $(1),$(PNR_UNRESET)),settled,reset)

# $(1) job folder, $(2) job name, $(3) netlist; the exit code and wall time
# go to result.txt
define equivalence_result
start=$$(date +%s); $(call equivalence_run,$(1)) > $(1)/equivalence.log 2>&1; \
  code=$$?; took=$$(( $$(date +%s) - start )); \
  printf '%-18s %-10s %6d s  %s\n' $(2) "exit $$code" $$took "$$(grep -c . $(3)) netlist lines" > $(1)/result.txt; \
  if [ $$code -ne 0 ]; then tail -5 $(1)/equivalence.log; cat $(1)/result.txt; \
    echo "pnr: $(2) not proven equal"; exit 1; fi
endef

$(PNR_DIR)/equivalence.ok: $(PNR_JOBS:%=$(PNR_DIR)/check/%.ok) $(PNR_DIR)/check/routed.ok
	@cat $(PNR_JOBS:%=$(PNR_DIR)/check/%/result.txt) $(PNR_DIR)/check/routed/result.txt \
	  | tee $(PNR_DIR)/check/summary.txt
	@touch $@

# The references are kept with the jobs that read them
.SECONDARY: $(PNR_JOBS:%=$(PNR_DIR)/check/%/in/ref.v)

$(PNR_DIR)/check/%/in/ref.v: $(PNR_DIR)/synth.ok
	@mkdir -p $(@D)
	@$(call synth_reference,$(call equivalence_top_of,$*),$@,$(PNR_FILES),$(call \
	  equivalence_params,$*),$(MACRO_LIBS),$(filter-out $* $(PNR_INSIDE_$(PNR_BUILD)_$*),$(PNR_UNITS))) \
	  > $(PNR_DIR)/check/$*/ref.log 2>&1 || { tail -20 $(PNR_DIR)/check/$*/ref.log; echo "pnr: no reference for $*"; exit 1; }
	@test -f $@.boxes || : > $@.boxes

# RTL against the synthesized netlist, one unit a job
$(PNR_DIR)/check/%.ok: $(PNR_DIR)/check/%/in/ref.v
	@echo "pnr: synthesized $* against the RTL"
	@$(PYTHON) scripts/unit_netlist.py --netlist $(PNR_NETLIST) --ref $(PNR_DIR)/check/$*/in/ref.v \
	  --top $(call equivalence_top_of,$*) --out $(PNR_DIR)/check/$*/in/synth.v > $(PNR_DIR)/check/$*/cut.log
	@$(call equivalence_job,$(PNR_DIR)/check/$*/job.yaml,$(call equivalence_top_of,$*),in/ref.v,in/synth.v,$(SLOW_LIBS),$(call \
	  equivalence_mode,$*),$(or $(PNR_BUDGET_$(PNR_BUILD)_$*),$(PNR_BUDGET_$*),$(PNR_BUDGET)))
	@$(call equivalence_result,$(PNR_DIR)/check/$*,$*,$(PNR_DIR)/check/$*/in/synth.v)
	@touch $@

# Synthesized against routed netlist, whole. The check's own folder must not
# hold its inputs, so they are copied one folder below it.
$(PNR_DIR)/check/routed.ok: $(PNR_DIR)/layout.ok
	@echo "pnr: routed netlist against the synthesized one"
	@mkdir -p $(PNR_DIR)/check/routed/in
	@cp $(PNR_NETLIST) $(PNR_DIR)/check/routed/in/synth.v
	@cp $(ROUTED) $(PNR_DIR)/check/routed/in/routed.v
	@$(call equivalence_netlists_job,$(PNR_DIR)/check/routed/job.yaml,$(PNR_TOP),in/synth.v,in/routed.v,$(SLOW_LIBS),$(PNR_BUDGET_routed))
	@$(call equivalence_result,$(PNR_DIR)/check/routed,routed,$(PNR_DIR)/check/routed/in/routed.v)
	@touch $@

# -----------------------------------------------------------------------------
# Netlist simulations of the reduced lpm4 and lpm6
# -----------------------------------------------------------------------------

# The synthesized netlist runs a reset from unknown state, and replays its
# build's test_small_table. That test runs on the RTL with a recorder, which
# writes the inputs of every cycle and the model's prediction of every lookup
# result (never an output of the design). A plain testbench then drives the
# netlist with the inputs and checks each result against the prediction. An
# unknown value on a control output, or on data while its valid is high,
# fails both runs.
GATE_NETLIST ?= $(PNR_NETLIST)
GATE_DIR     ?= $(PNR_DIR)/gate
GATE_BUILD   ?= $(if $(filter lpm6,$(PNR_BUILD)),lpm6,lpm4)
GATE_TEST    := test_small_table
GATE_LISTS   := $(if $(filter lpm6,$(GATE_BUILD)),dv/gate/lpm6.f,dv/gate/gate.f)
GATE_FILES   := $(PNR_FILES_$(GATE_BUILD)) $(call sim_list_of,$(GATE_BUILD))
GATE_PARAMS  := $(PNR_PARAMS_$(GATE_BUILD))
GATE_CELLS   := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) \
                $(PLATFORM_DIR)/verilog/stdcell/empty.v

include tools/gate.mk

$(PNR_DIR)/gate.ok: $(PNR_DIR)/synth.ok
	@$(MAKE) --no-print-directory $(if $(filter ecmp,$(PNR_BUILD)),gate-ecmp,gate) GATE_NETLIST=$(PNR_NETLIST) \
	  GATE_DIR=$(PNR_DIR)/gate
	@touch $@

.PHONY: gate-steps

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST)"; exit 1; }
	@test -n "$(COCOTB_VPI)" || { echo "gate: cocotb is not installed"; exit 1; }
	@rm -rf $(GATE_DIR)
	@$(MAKE) --no-print-directory -k gate-steps
	@cat $(GATE_DIR)/reset_x/result.txt $(GATE_DIR)/replay/result.txt

gate-steps: $(GATE_DIR)/reset_x.ok $(GATE_DIR)/replay.ok

$(GATE_DIR)/reset_x.ok:
	@mkdir -p $(GATE_DIR)/reset_x
	@echo "gate: reset from unknown state"
	@$(call gate_sim,$(GATE_NETLIST),$(GATE_CELLS),$(GATE_LISTS) dv/gate/reset_x.f,tb,) \
	  > $(GATE_DIR)/reset_x/sim.log 2>&1 || { tail -20 $(GATE_DIR)/reset_x/sim.log; echo "gate: reset run fails"; exit 1; }
	@grep -E '^[1-9][0-9]* cycles checked, 0 failed' $(GATE_DIR)/reset_x/sim.log > $(GATE_DIR)/reset_x/result.txt \
	  || { echo "gate: reset run did not finish"; exit 1; }
	@touch $@

# The recording run's results file and exit code decide, as in the suite
$(GATE_DIR)/record.ok:
	@mkdir -p $(GATE_DIR)/record
	@echo "gate: $(GATE_BUILD) $(GATE_TEST) on the RTL, recorded"
	@$(call gate_record,$(GATE_BUILD),$(GATE_FILES),$(GATE_PARAMS),$(GATE_TEST),$(GATE_DIR)/record/results.xml,$(GATE_DIR)/record) \
	  > $(GATE_DIR)/record/sim.log 2>&1; echo $$? > $(GATE_DIR)/record/sim.rc
	@$(PYTHON) dv/cocotb/merge_results.py --build $(GATE_BUILD)_rtl --out $(GATE_DIR)/record/merged.xml \
	  $(GATE_TEST)=$(GATE_DIR)/record/results.xml | tee $(GATE_DIR)/record/summary.txt
	@! grep -q '^FAIL' $(GATE_DIR)/record/summary.txt
	@test -s $(GATE_DIR)/record/stimulus.txt || { echo "gate: no stimulus recorded"; exit 1; }
	@touch $@

$(GATE_DIR)/replay.ok: $(GATE_DIR)/record.ok
	@mkdir -p $(GATE_DIR)/replay
	@echo "gate: $(GATE_TEST) replayed on the netlist"
	@$(call gate_sim,$(GATE_NETLIST),$(GATE_CELLS),$(GATE_LISTS) dv/gate/replay.f,tb,+stimulus=$(GATE_DIR)/record/stimulus.txt \
	  +expected=$(GATE_DIR)/record/expected.txt) \
	  > $(GATE_DIR)/replay/sim.log 2>&1 || { tail -20 $(GATE_DIR)/replay/sim.log; echo "gate: replay fails"; exit 1; }
	@grep -E '^[1-9][0-9]* cycles replayed, [1-9][0-9]* results checked, 0 failed' $(GATE_DIR)/replay/sim.log \
	  > $(GATE_DIR)/replay/result.txt || { echo "gate: replay did not finish"; exit 1; }
	@touch $@

# The ECMP netlist runs a reset from unknown state and, under cocotb, the
# top-level test GATE_TEST_ecmp, whose results file decides as in the suite.
GATE_TEST_ecmp := test_init_registers

.PHONY: gate-ecmp

gate-ecmp:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST)"; exit 1; }
	@test -n "$(COCOTB_VPI)" || { echo "gate: cocotb is not installed"; exit 1; }
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)/reset_x $(GATE_DIR)/$(GATE_TEST_ecmp)
	@echo "gate: ECMP reset from unknown state"
	@$(call gate_sim,$(GATE_NETLIST),$(GATE_CELLS),dv/gate/ecmp_reset_x.f,tb,) \
	  > $(GATE_DIR)/reset_x/sim.log 2>&1 || { tail -20 $(GATE_DIR)/reset_x/sim.log; echo "gate: reset run fails"; exit 1; }
	@grep -E '^[1-9][0-9]* cycles checked, 0 failed' $(GATE_DIR)/reset_x/sim.log \
	  || { echo "gate: reset run did not finish"; exit 1; }
	@echo "gate: ECMP $(GATE_TEST_ecmp)"
	@$(call gate_cocotb_ecmp,$(GATE_NETLIST),$(GATE_CELLS),dv/gate/ecmp.f,$(GATE_TEST_ecmp),$(GATE_DIR)/$(GATE_TEST_ecmp)/results.xml) \
	  > $(GATE_DIR)/$(GATE_TEST_ecmp)/sim.log 2>&1; echo $$? > $(GATE_DIR)/$(GATE_TEST_ecmp)/sim.rc
	@$(PYTHON) dv/cocotb/merge_results.py --build ecmp_netlist --out $(GATE_DIR)/results.xml \
	  $(GATE_TEST_ecmp)=$(GATE_DIR)/$(GATE_TEST_ecmp)/results.xml | tee $(GATE_DIR)/summary.txt
	@! grep -q '^FAIL' $(GATE_DIR)/summary.txt

# -----------------------------------------------------------------------------
# Capacity of the full build, outside CI
# -----------------------------------------------------------------------------

include tools/capacity.mk

# -----------------------------------------------------------------------------
# Shared units against their IPv4 originals, outside CI
# -----------------------------------------------------------------------------

# A unit that the IPv4 and IPv6 engines share keeps the name and file of its
# IPv4 copy, and its default parameters and types are the IPv4 ones. Each
# unit in EQUIV_UNITS is proven equal to the module that it replaced, in one
# job for each parameter set that the IPv4 builds give it. The replaced
# module is read from the base revision with that revision's package and
# sub-units, and synthesized as the layout's netlist is. The new RTL is the
# reference. Jobs are compared from reset, as the chain's unit jobs are, and
# macros at their pins. Where the new RTL holds a macro one or more levels of
# hierarchy deeper (inside the trie RAM unit, say), the copy of the netlist
# takes the reference's name for it, because the checker pairs macros by
# name. Registers that the new RTL holds under another instance are renamed
# there too, by the prefixes of EQUIV_RENAME_<unit>, because a search that
# pairs them by behaviour alone can run past its budget. A name changes no
# logic, so a wrong pairing can fail a proof but never make one. Each job
# writes its verdict and wall time to JOB/result.txt, equiv/summary.txt
# gathers them, and a job that ends in anything but a proof fails the
# target. A unit in EQUIV_UNRESET has no reset of its own and is compared
# after it settles from power-up, as in the chain.

# Last revision before the IPv4 and IPv6 units were shared
EQUIV_BASE := e4674ff

EQUIV_DIR     := $(abspath $(BUILD)/equiv)
EQUIV_FILES   := rtl/lpm4.f
EQUIV_UNITS   := chn_fe chn_l1_stage chn_chunk_stage chn_resolve chn_delta_offer chn_delta_match chn_upd_proc \
                 chn_merge_build chn_merge chn_alloc chn_alloc_charge chn_alloc_reclaim chn_regs
EQUIV_UNRESET :=
EQUIV_BUDGET  := 1200
EQUIV_THREADS := 2

# The delta buffer is left out, because its IPv4 behaviour changed on purpose
# (adds and modifies leave the last reserved and the last shared entry for
# deletes). The first command that it answers otherwise needs the shared
# entries filled to their last, over a hundred commands deep, and its jobs
# ended undecided at their budget. Its parameter sets stay below, so that
# make equiv-shared EQUIV_UNITS=chn_delta_buf runs it alone.

# Instance prefixes of the base module, each with the new RTL's: the update
# processor's parser was split into the frame parser and the check, and the
# merge engine's request queues moved into a unit of their own
EQUIV_RENAME_chn_upd_proc := u_parse.parse_=u_check.parse_ u_parse.=g_parse.u_parse.
EQUIV_RENAME_chn_merge    := g_ramq[=u_ramq.g_ramq[

# Wall budget in seconds of the delta offer and buffer, whose full-size jobs
# run longest, and of the register block
EQUIV_BUDGET_chn_delta_offer := 2400
EQUIV_BUDGET_chn_delta_buf   := 2400
EQUIV_BUDGET_chn_regs        := 1800

# Parameter sets of each unit. Those named full take the sizes of
# chn_lpm_core, and those named reduced the sizes of REDUCED_PARAMS.
reduced_value = $(patsubst $(1)=%,%,$(filter $(1)=%,$(REDUCED_PARAMS)))

EQUIV_SETS_chn_l1_stage                     := full reduced
EQUIV_PARAMS_chn_l1_stage.full              :=
EQUIV_PARAMS_chn_l1_stage.reduced           := $(filter NUM_VRF=% LF1_WORDS=%,$(REDUCED_PARAMS))

EQUIV_SETS_chn_chunk_stage                  := level2 level3 level2_reduced level3_reduced
EQUIV_PARAMS_chn_chunk_stage.level2         := LEVEL=2 CHUNK_WORDS=16384 LEAF_WORDS=32768
EQUIV_PARAMS_chn_chunk_stage.level3         := LEVEL=3 CHUNK_WORDS=16384 LEAF_WORDS=16384
EQUIV_PARAMS_chn_chunk_stage.level2_reduced := LEVEL=2 CHUNK_WORDS=$(call reduced_value,C2_WORDS) \
                                               LEAF_WORDS=$(call reduced_value,LF2_WORDS)
EQUIV_PARAMS_chn_chunk_stage.level3_reduced := LEVEL=3 CHUNK_WORDS=$(call reduced_value,C3_WORDS) \
                                               LEAF_WORDS=$(call reduced_value,LF3_WORDS)

EQUIV_SETS_chn_resolve                      := lpm4 rpf2 lpm4_reduced rpf2_reduced
EQUIV_PARAMS_chn_resolve.lpm4               :=
EQUIV_PARAMS_chn_resolve.rpf2               := NUM_PORTS=2 RPF=1
EQUIV_PARAMS_chn_resolve.lpm4_reduced       := $(filter NUM_VRF=%,$(REDUCED_PARAMS))
EQUIV_PARAMS_chn_resolve.rpf2_reduced       := NUM_PORTS=2 RPF=1 $(filter NUM_VRF=%,$(REDUCED_PARAMS))

EQUIV_SETS_chn_fe                           := lpm4 rpf2 lpm4_reduced rpf2_reduced
EQUIV_PARAMS_chn_fe.lpm4                    :=
EQUIV_PARAMS_chn_fe.rpf2                    := NUM_PORTS=2 RPF=1
EQUIV_PARAMS_chn_fe.lpm4_reduced            := $(filter NUM_VRF=%,$(REDUCED_PARAMS))
EQUIV_PARAMS_chn_fe.rpf2_reduced            := NUM_PORTS=2 RPF=1 $(filter NUM_VRF=%,$(REDUCED_PARAMS))

EQUIV_SETS_chn_delta_offer                  := full reduced
EQUIV_PARAMS_chn_delta_offer.full           :=
EQUIV_PARAMS_chn_delta_offer.reduced        := $(filter NUM_VRF=%,$(REDUCED_PARAMS))

EQUIV_SETS_chn_delta_match                  := full
EQUIV_PARAMS_chn_delta_match.full           :=

EQUIV_SETS_chn_delta_buf                    := full reduced
EQUIV_PARAMS_chn_delta_buf.full             :=
EQUIV_PARAMS_chn_delta_buf.reduced          := $(filter NUM_VRF=%,$(REDUCED_PARAMS))

EQUIV_SETS_chn_upd_proc                     := full reduced
EQUIV_PARAMS_chn_upd_proc.full              :=
EQUIV_PARAMS_chn_upd_proc.reduced           := $(filter NUM_VRF=%,$(REDUCED_PARAMS))

EQUIV_SETS_chn_alloc                        := full reduced
EQUIV_PARAMS_chn_alloc.full                 :=
EQUIV_PARAMS_chn_alloc.reduced              := $(REDUCED_PARAMS)

EQUIV_SETS_chn_alloc_charge                 := full reduced
EQUIV_PARAMS_chn_alloc_charge.full          :=
EQUIV_PARAMS_chn_alloc_charge.reduced       := $(filter NUM_VRF=%,$(REDUCED_PARAMS))

EQUIV_SETS_chn_alloc_reclaim                := full
EQUIV_PARAMS_chn_alloc_reclaim.full         :=

# The register block's full-size lpm4 and rpf2 jobs ended undecided at the
# 1,200 s budget, so it is proven at the reduced size alone
EQUIV_SETS_chn_regs                         := lpm4_reduced rpf2_reduced
EQUIV_PARAMS_chn_regs.lpm4_reduced          := $(REDUCED_PARAMS)
EQUIV_PARAMS_chn_regs.rpf2_reduced          := NUM_PORTS=2 RPF=1 $(REDUCED_PARAMS)

EQUIV_SETS_chn_merge_build                  := full
EQUIV_PARAMS_chn_merge_build.full           :=

EQUIV_SETS_chn_merge                        := full reduced
EQUIV_PARAMS_chn_merge.full                 :=
EQUIV_PARAMS_chn_merge.reduced              := $(REDUCED_PARAMS)

EQUIV_JOBS := $(foreach unit,$(EQUIV_UNITS),$(addprefix $(unit).,$(EQUIV_SETS_$(unit))))

equiv_unit   = $(word 1,$(subst ., ,$(1)))
equiv_params = $(EQUIV_PARAMS_$(1))
equiv_mode   = $(if $(filter $(call equiv_unit,$(1)),$(EQUIV_UNRESET)),settled,reset)

include tools/equiv_shared.mk

.PHONY: equiv-shared equiv-shared-jobs

equiv-shared:
	@rm -rf $(EQUIV_DIR)
	@$(MAKE) --no-print-directory -k -j3 equiv-shared-jobs || true
	@printf '%-34s %-10s %7s %7s  %s\n' job verdict "wall s" "cpu s" "parameters; reason" > $(EQUIV_DIR)/summary.txt
	@for job in $(EQUIV_JOBS); do \
	  cat $(EQUIV_DIR)/$$job/result.txt 2> /dev/null || printf '%-34s %s\n' $$job "no result"; \
	done >> $(EQUIV_DIR)/summary.txt
	@cat $(EQUIV_DIR)/summary.txt
	@failed=0; \
	for job in $(EQUIV_JOBS); do \
	  verdict=$$(cat $(EQUIV_DIR)/$$job/verdict.txt 2> /dev/null); \
	  if [ "$$verdict" = proven ]; then continue; fi; \
	  echo "equiv-shared: $$job not proven ($${verdict:-no result})"; failed=1; \
	done; \
	exit $$failed

equiv-shared-jobs: $(EQUIV_JOBS:%=$(EQUIV_DIR)/%/result.txt)

# The base revision's sources, with their file lists pointed at this copy
$(EQUIV_DIR)/base.ok:
	@git rev-parse --verify -q $(EQUIV_BASE)^{commit} > /dev/null \
	  || { echo "equiv-shared: no revision $(EQUIV_BASE)"; exit 1; }
	@mkdir -p $(EQUIV_DIR)/base
	@for path in $$(git ls-tree -r --name-only $(EQUIV_BASE) rtl); do \
	  mkdir -p $(EQUIV_DIR)/base/$$(dirname $$path); \
	  git show $(EQUIV_BASE):$$path > $(EQUIV_DIR)/base/$$path || exit 1; \
	done
	@find $(EQUIV_DIR)/base -name '*.f' | xargs sed -i 's#^\(-f \)\?rtl/#\1$(EQUIV_DIR)/base/rtl/#'
	@touch $@

# One job: the base module synthesized, the new RTL written as the reference
# at the same parameters, then the check. A step that fails ends the job with
# the verdict "not run" and the step as its reason, so that every job has a
# result line.
$(EQUIV_DIR)/%/result.txt: NPROC := $(EQUIV_THREADS)
$(EQUIV_DIR)/%/result.txt: $(EQUIV_DIR)/base.ok
	@mkdir -p $(@D)/old $(@D)/check/in
	@echo "equiv-shared: $*"
	@unit=$(call equiv_unit,$*); cpu=0; took=0; reason=; \
	if ! $(call synth_run,$(call equiv_unit,$*),$(@D)/old,$(SDC),$(EQUIV_DIR)/base/$(EQUIV_FILES),$(SLOW_LIBS),$(call \
	     equiv_params,$*),$(DONT_USE),,,$(PNR_POWER_UP)) > $(@D)/old/synth.log 2>&1; then \
	  verdict="not run"; reason="synthesis of the base module fails (old/synth.log)"; \
	elif ! $(call synth_reference,$(call equiv_unit,$*),$(@D)/check/in/ref.v,$(EQUIV_FILES),$(call \
	       equiv_params,$*),$(MACRO_LIBS),) > $(@D)/ref.log 2>&1; then \
	  verdict="not run"; reason="no reference of the RTL (ref.log)"; \
	elif ! $(PYTHON) scripts/equiv_names.py --netlist $(@D)/old/$$unit.v --ref $(@D)/check/in/ref.v \
	       --cell $(MACRO) --out $(@D)/check/in/old.v --rename $(EQUIV_RENAME_$(call equiv_unit,$*)) \
	       > $(@D)/names.txt 2>&1; then \
	  verdict="not run"; reason="macros of the netlist and the reference do not pair (names.txt)"; \
	else \
	  test -f $(@D)/check/in/ref.v.boxes || : > $(@D)/check/in/ref.v.boxes; \
	  $(call equivalence_traced_job,$(@D)/check/job.yaml,$$unit,in/ref.v,in/old.v,$(SLOW_LIBS),$(call \
	    equiv_mode,$*),$(or $(EQUIV_BUDGET_$(call equiv_unit,$*)),$(EQUIV_BUDGET))); \
	  TIMEFORMAT='%R %U %S'; \
	  { time ( $(call equivalence_run,$(@D)/check) > $(@D)/check/equivalence.log 2>&1; \
	           echo $$? > $(@D)/check/exit.txt ) ; } 2> $(@D)/check/time.txt; \
	  code=$$(cat $(@D)/check/exit.txt); \
	  took=$$(awk '{printf "%d", $$1 + 0.5}' $(@D)/check/time.txt); \
	  cpu=$$(awk '{printf "%d", $$2 + $$3 + 0.5}' $(@D)/check/time.txt); \
	  verdict=$$($(call equivalence_verdict,$$code)); \
	  [ "$$verdict" = proven ] || reason=$$($(call equivalence_why,$(@D)/check)); \
	fi; \
	echo "$$verdict" > $(@D)/verdict.txt; \
	printf '%-34s %-10s %7d %7d  %s%s\n' $* "$$verdict" $$took $$cpu "$(or $(call equiv_params,$*),defaults)" \
	  "$${reason:+; $$reason}" > $@
	@cat $@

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
