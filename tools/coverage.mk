# =============================================================================
# coverage.mk : line, branch and cover point runs on Verilator
# =============================================================================

# Included by the main Makefile after tools/cocotb.mk and ahead of its
# coverage rule, which summarizes COVERAGE_DATA and checks it against the goal.
# That file holds the RTL points alone, after the exclusions.

COVERAGE_DIR        := $(BUILD)/coverage
COVERAGE_MERGED     := $(COVERAGE_DIR)/merged.dat
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TIMEOUT    ?= 3600

# The alloc and merge benches stay on the simulator. Verilator's front end
# took 4 to 13 minutes on the alloc bench and did not finish the merge bench
# in 27, and the suite already reaches every point that the alloc bench does.
COVERAGE_UNITS := $(filter-out alloc merge $(COVERAGE_LEFT_OUT_UNITS),$(UNIT_BENCHES))

# Builds whose runs are left out here, each named with its reason where its
# test list sets COVERAGE_LEFT_OUT
COVERAGE_BUILDS := $(filter-out $(COVERAGE_LEFT_OUT),$(COCOTB_BUILDS))

# A failed assertion or $error would end the run at its first failure and
# leave the rest of the stimulus uncounted. Pass and fail are judged by the
# test target, so the runs here go on past every failure.
COVERAGE_RUN_ARGS := +verilator+error+limit+1000000

# The models are verilated here and compiled by make, so the compile takes
# job slots of the calling make as every other run does
COVERAGE_UNIT_ARGS  := --cc --exe --main --timing --assert --coverage-line --coverage-user --top-module tb \
                       -Wno-fatal -Wno-lint -Wno-style

# Every model is compiled at -O1 in place of the default -Os. The maintenance
# engine's bench took 155 s of CPU time to compile at -Os and 75 s at -O1, and
# ran 29 s against 32 s, with the same counts. The lpm6 top-level model took
# 225 s against 160 s, and lpm6 test_fairness and lpm4 test_pool_quota_exact
# ran as fast on it as on the -Os model, with the same coverage data.
COVERAGE_OPT        := OPT_FAST=-O1 OPT_GLOBAL=-O1

COVERAGE_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*.f rtl/*.f dv/models/*.sv)

# Verilator's runtime compiles alike for every model of one kind, for about
# 40 CPU-seconds a model. The first cocotb model and the first unit bench
# compile it, and every other model of their kind copies its objects before
# its own compile, which then leaves them be. The wait is order-only, so that
# a model is never rebuilt for the first one's time stamp.
COVERAGE_FIRST_BUILD := $(firstword $(COVERAGE_BUILDS))
COVERAGE_FIRST_UNIT  := $(firstword $(COVERAGE_UNITS))

# $(1) folder of the first model, $(2) folder of this model
coverage_runtime = cp $(1)/verilated*.o $(1)/verilated*.d $(2)/

# COVERAGE_SKIP_<build>, set with the test lists, names long runs left out here
COVERAGE_COCOTB_RUNS := $(foreach build,$(COVERAGE_BUILDS),$(foreach test,$(filter-out $(COVERAGE_SKIP_$(build)),\
                          $(call cocotb_order,$(build))),cocotb/$(build)/$(test)))
COVERAGE_UNIT_RUNS   := $(COVERAGE_UNITS:%=unit/%)
COVERAGE_RUNS        := $(COVERAGE_COCOTB_RUNS) $(COVERAGE_UNIT_RUNS)
COVERAGE_RUN_DATA    := $(COVERAGE_RUNS:%=$(COVERAGE_DIR)/%/coverage.dat)

# New runs start first, then the rest from the slowest of the last time
COVERAGE_DURATIONS := $(COVERAGE_DIR)/durations.txt
COVERAGE_SLOWEST   := $(filter $(COVERAGE_RUNS),$(shell cut -d' ' -f2 $(COVERAGE_DURATIONS) 2>/dev/null))
COVERAGE_ORDER     := $(filter-out $(COVERAGE_SLOWEST),$(COVERAGE_RUNS)) $(COVERAGE_SLOWEST)

# The main Makefile's coverage rule summarizes this file and checks the goal,
# and checks the cover point verdicts written beside it
COVERAGE_DATA   := $(COVERAGE_DIR)/rtl.dat
COVERAGE_COVERS := $(COVERAGE_DIR)/covers.txt

.PHONY: coverage-models coverage-runs

# -----------------------------------------------------------------------------
# cocotb suite
# -----------------------------------------------------------------------------

# $(1) build
define coverage_cocotb
$(COVERAGE_DIR)/cocotb/$(1)/model/Vtop: $(COVERAGE_SOURCES) \
  | $(if $(filter-out $(COVERAGE_FIRST_BUILD),$(1)),$(COVERAGE_DIR)/cocotb/$(COVERAGE_FIRST_BUILD)/model/Vtop)
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@echo "coverage: compiling the $(1) model"
	@TIMEFORMAT='%U %S %R'; { time $(VERILATOR) -cc --exe -Mdir $$(@D) --top-module chn_$(1)_top \
	  $(COCOTB_VERILATOR_ARGS) $(addprefix -G,$(COCOTB_PARAMS_$(1))) $(COCOTB_FILES_$(1)) \
	  $(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	  > $$(@D)/build.log 2>&1; } 2> $$(@D)/cpu_verilate.txt \
	  || { tail -30 $$(@D)/build.log; echo "coverage: the $(1) model does not verilate"; exit 1; }
	$(if $(filter-out $(COVERAGE_FIRST_BUILD),$(1)),@$(call coverage_runtime,$(COVERAGE_DIR)/cocotb/$(COVERAGE_FIRST_BUILD)/model,$$(@D)))
	@TIMEFORMAT='%U %S %R'; { time $$(MAKE) --no-print-directory $$(SUBMAKE_JOBS) -C $$(@D) -f Vtop.mk $(COVERAGE_OPT) \
	  >> $$(@D)/build.log 2>&1; } 2> $$(@D)/cpu_compile.txt \
	  || { tail -30 $$(@D)/build.log; echo "coverage: the $(1) model does not compile"; exit 1; }

$(COVERAGE_DIR)/cocotb/$(1)/%/coverage.dat: $(COVERAGE_DIR)/cocotb/$(1)/model/Vtop FORCE
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@echo "coverage: $(1) $$*"
	@start=$$$$(date +%s); TIMEFORMAT='%U %S %R'; \
	{ time $(call COCOTB_ENV,$(1),$$*,$$(abspath $$(@D))/results.xml) timeout $(COVERAGE_TIMEOUT) \
	  $$< +verilator+coverage+file+$$@ $(COVERAGE_RUN_ARGS) > $$(@D)/sim.log 2>&1; } 2> $$(@D)/cpu.txt; \
	echo $$$$? > $$(@D)/sim.rc; \
	echo $$$$(( $$$$(date +%s) - start )) > $$(@D)/seconds
	@test -f $$@ || { echo "coverage: $(1) $$* wrote no coverage data (exit code $$$$(cat $$(@D)/sim.rc))"; exit 1; }
endef

$(foreach build,$(COVERAGE_BUILDS),$(eval $(call coverage_cocotb,$(build))))

# -----------------------------------------------------------------------------
# Unit benches
# -----------------------------------------------------------------------------

# $(1) unit
define coverage_unit
$(COVERAGE_DIR)/unit/$(1)/model/Vtb: $(COVERAGE_SOURCES) $(wildcard dv/unit/$(1)/*) \
  | $(if $(filter-out $(COVERAGE_FIRST_UNIT),$(1)),$(COVERAGE_DIR)/unit/$(COVERAGE_FIRST_UNIT)/model/Vtb)
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@echo "coverage: compiling the $(1) bench"
	@TIMEFORMAT='%U %S %R'; { time $(VERILATOR) $(COVERAGE_UNIT_ARGS) -Mdir $$(@D) -f dv/unit/$(1)/tb.f \
	  > $$(@D)/build.log 2>&1; } 2> $$(@D)/cpu_verilate.txt \
	  || { tail -30 $$(@D)/build.log; echo "coverage: the $(1) bench does not verilate"; exit 1; }
	$(if $(filter-out $(COVERAGE_FIRST_UNIT),$(1)),@$(call coverage_runtime,$(COVERAGE_DIR)/unit/$(COVERAGE_FIRST_UNIT)/model,$$(@D)))
	@TIMEFORMAT='%U %S %R'; { time $$(MAKE) --no-print-directory $$(SUBMAKE_JOBS) -C $$(@D) -f Vtb.mk $(COVERAGE_OPT) \
	  >> $$(@D)/build.log 2>&1; } 2> $$(@D)/cpu_compile.txt \
	  || { tail -30 $$(@D)/build.log; echo "coverage: the $(1) bench does not compile"; exit 1; }

$(COVERAGE_DIR)/unit/$(1)/coverage.dat: $(COVERAGE_DIR)/unit/$(1)/model/Vtb FORCE
	@rm -f $$@ $$(@D)/sim.log $$(@D)/sim.rc $$(@D)/seconds
	@echo "coverage: unit $(1)"
	@start=$$$$(date +%s); TIMEFORMAT='%U %S %R'; \
	{ time timeout $(COVERAGE_TIMEOUT) $$< +verilator+coverage+file+$$@ $(COVERAGE_RUN_ARGS) +seed=$(SEED) \
	  > $$(@D)/sim.log 2>&1; } 2> $$(@D)/cpu.txt; echo $$$$? > $$(@D)/sim.rc; \
	echo $$$$(( $$$$(date +%s) - start )) > $$(@D)/seconds
	@test -f $$@ || { echo "coverage: unit $(1) wrote no coverage data (exit code $$$$(cat $$(@D)/sim.rc))"; exit 1; }
endef

$(foreach unit,$(COVERAGE_UNITS),$(eval $(call coverage_unit,$(unit))))

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

coverage-models: $(foreach build,$(COVERAGE_BUILDS),$(COVERAGE_DIR)/cocotb/$(build)/model/Vtop) \
                 $(foreach unit,$(COVERAGE_UNITS),$(COVERAGE_DIR)/unit/$(unit)/model/Vtb)

coverage-runs: $(COVERAGE_ORDER:%=$(COVERAGE_DIR)/%/coverage.dat)

# The models come first, so that the runs start in the order given. Every run
# is tried before a missing data file stops the target, and only a complete
# set of runs replaces the durations.
$(COVERAGE_MERGED): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(MAKE) --no-print-directory -k $(SUBMAKE_JOBS) coverage-models
	@$(MAKE) --no-print-directory -k $(SUBMAKE_JOBS) coverage-runs
	@for run in $(COVERAGE_RUNS); do \
	  echo "$$(cat $(COVERAGE_DIR)/$$run/seconds) $$run"; \
	done | sort -rn > $(COVERAGE_DURATIONS)
	@$(VERILATOR_COVERAGE) --write $@ $(COVERAGE_RUN_DATA) > $(COVERAGE_DIR)/merge.log 2>&1 \
	  || { cat $(COVERAGE_DIR)/merge.log; echo "coverage: the data does not merge"; exit 1; }

$(COVERAGE_DATA): $(COVERAGE_MERGED) $(COVERAGE_EXCLUSIONS) $(KNOWN_ISSUES)
	@$(PYTHON) dv/coverage/report.py --data $< --exclusions $(COVERAGE_EXCLUSIONS) --goal $(COVERAGE_GOAL) \
	  --known $(KNOWN_ISSUES) --covers $(COVERAGE_COVERS) \
	  --report $(COVERAGE_DIR)/report.txt --out $@ $(foreach run,$(COVERAGE_RUNS),--run $(run)=$(COVERAGE_DIR)/$(run))
