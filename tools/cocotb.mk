# =============================================================================
# cocotb.mk : top-level cocotb suite on poppy and on Verilator
# =============================================================================

# Included by the main Makefile after BUILD, NPROC, PYTHON and REDUCED_PARAMS.
# Every test runs in its own simulation, so the suite spreads over the cores,
# and the results of one build are merged into build/cocotb/<build>/results.xml.
# A failed cocotb test still exits 0, while a failed assertion in the design
# exits 1 with the test passed, so the merge step reads both the results file
# and the exit code. A crash, a time-out or a missing file is a failure.

COCOTB_DIR        := $(BUILD)/cocotb

# Each query below starts Python, about 2 CPU-seconds for the six, so the
# first make exports the answers and every sub-make and mutant copy takes them
# from the environment. An empty answer is asked again.
ifndef COCOTB_PYTHON
COCOTB_PYTHON     := $(shell cocotb-config --python-bin 2>/dev/null)
endif
ifndef COCOTB_LIB_DIR
COCOTB_LIB_DIR    := $(shell cocotb-config --lib-dir 2>/dev/null)
endif
ifndef COCOTB_VPI
COCOTB_VPI        := $(shell cocotb-config --lib-name-path vpi icarus 2>/dev/null)
endif
ifndef COCOTB_SHARE
COCOTB_SHARE      := $(shell cocotb-config --share 2>/dev/null)
endif
ifndef COCOTB_LIBPYTHON
COCOTB_LIBPYTHON  := $(shell cocotb-config --libpython 2>/dev/null)
endif
ifndef COCOTB_ENTRY
COCOTB_ENTRY      := $(shell cd / && $(COCOTB_PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)
endif
export COCOTB_PYTHON COCOTB_LIB_DIR COCOTB_VPI COCOTB_SHARE COCOTB_LIBPYTHON COCOTB_ENTRY
COCOTB_SEED       ?= 1
COCOTB_TIMEOUT    ?= 3600
COCOTB_RANDOM_SEEDS ?= --two-state=random:7

# Start states of the tests named in COCOTB_RANDOM_STATES_<build>, each run
# once from every state below as well as from the one above
COCOTB_START_STATES ?= 3 11 19 29 41

# Builds of the suite, each with its parameters, its core for a random start
# state and its runs from that state. Further blocks add theirs in their own
# test lists.
COCOTB_BUILDS          := lpm4 rpf2
COCOTB_PARAMS_lpm4     := $(REDUCED_PARAMS)
COCOTB_PARAMS_rpf2     := $(REDUCED_PARAMS)
COCOTB_CORE_lpm4       := chn_lpm_core
COCOTB_CORE_rpf2       := chn_lpm_core

# Test lists and test modules of each build live with the testbench
COCOTB_MODULES_lpm4 := test_lpm4
COCOTB_MODULES_rpf2 := test_rpf2
include $(sort $(wildcard dv/cocotb/tests*.mk))

# Tests run again from a random start state of every flop and memory
COCOTB_RANDOM_INIT_lpm4 := test_small_table test_reset_first_cycle
COCOTB_RANDOM_INIT_rpf2 := test_small_table test_reset_first_cycle

COCOTB_FILES_lpm4 := -f rtl/lpm4.f -f rtl/sim.f
COCOTB_FILES_rpf2 := -f rtl/rpf2.f -f rtl/sim.f

COCOTB_ENV = COCOTB_TOPLEVEL=chn_$(1)_top COCOTB_TEST_MODULES=$(subst $(eval) ,$(comma),$(strip $(COCOTB_MODULES_$(1)))) COCOTB_TEST_FILTER='\.$(2)\Z' \
             COCOTB_RANDOM_SEED=$(COCOTB_SEED) COCOTB_RESULTS_FILE=$(3) COCOTB_ANSI_OUTPUT=0 \
             PYGPI_PYTHON_BIN=$(COCOTB_PYTHON) GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)' \
             PYTHONPATH=dv/cocotb:dv/model:dv/tests/cases PYTHONDONTWRITEBYTECODE=1 CHN_BUILD=$(1)

COCOTB_RESULTS  += $(COCOTB_BUILDS:%=$(COCOTB_DIR)/%/results.xml)

.PHONY: cocotb $(COCOTB_BUILDS:%=cocotb-%) $(COCOTB_BUILDS:%=cocotb-verilator-%)

cocotb: $(COCOTB_BUILDS:%=cocotb-%)

$(foreach build,$(COCOTB_BUILDS),$(eval cocotb-$(build): $(COCOTB_DIR)/$(build)/results.xml))

# -----------------------------------------------------------------------------
# Simulator runs
# -----------------------------------------------------------------------------

comma := ,

# Under make -j every run takes a slot of the calling make, so that the
# targets of make ci share the cores and no run waits on an overloaded
# machine. Alone, the suite takes NPROC.
SUBMAKE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(NPROC))

# The runs named in COCOTB_SLOW_<build> start first, so the longest runs
# overlap the rest of the suite
cocotb_order = $(foreach test,$(COCOTB_SLOW_$(1)),$(filter $(test),$(COCOTB_TESTS_$(1)))) \
               $(filter-out $(COCOTB_SLOW_$(1)),$(COCOTB_TESTS_$(1)))

# $(1) build
cocotb_start_runs = $(foreach test,$(COCOTB_RANDOM_STATES_$(1)),$(foreach state,$(COCOTB_START_STATES),\
                      $(COCOTB_DIR)/$(1)/random_init_$(state)/$(test)/results.xml))

# Each run leaves its user, system and wall seconds in cpu.txt beside its log,
# from the shell's timer, which counts the simulator and all that it starts.
# $(1) build
define cocotb_build
$(COCOTB_DIR)/$(1)/results.xml: FORCE
	@rm -rf $(COCOTB_DIR)/$(1)
	@mkdir -p $(COCOTB_DIR)/$(1)
	@$$(MAKE) --no-print-directory -k $$(SUBMAKE_JOBS) \
	  $(foreach test,$(call cocotb_order,$(1)),$(COCOTB_DIR)/$(1)/$(test)/results.xml) \
	  $(foreach test,$(COCOTB_RANDOM_INIT_$(1)),$(COCOTB_DIR)/$(1)/random_init/$(test)/results.xml) \
	  $(call cocotb_start_runs,$(1)) || true
	@$(PYTHON) dv/cocotb/merge_results.py --build $(1) --out $$@ \
	  $(foreach test,$(COCOTB_TESTS_$(1)),$(test)=$(COCOTB_DIR)/$(1)/$(test)/results.xml) \
	  $(foreach test,$(COCOTB_RANDOM_INIT_$(1)),$(test)[random_init]=$(COCOTB_DIR)/$(1)/random_init/$(test)/results.xml) \
	  $(foreach test,$(COCOTB_RANDOM_STATES_$(1)),$(foreach state,$(COCOTB_START_STATES),\
	    $(test)[random_init_$(state)]=$(COCOTB_DIR)/$(1)/random_init_$(state)/$(test)/results.xml))

$(COCOTB_DIR)/$(1)/random_init/%/results.xml: FORCE
	@mkdir -p $$(@D)
	@echo "cocotb: $(1) $$* from a random start state"
	@TIMEFORMAT='%U %S %R'; { time $(call COCOTB_ENV,$(1),$$*,$$(abspath $$@)) timeout $(COCOTB_TIMEOUT) \
	  $(SIMULATOR) sim $(COCOTB_FILES_$(1)) --top chn_$(1)_top $(addprefix -G ,$(COCOTB_PARAMS_$(1))) \
	  --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(COCOTB_SEED) $(COCOTB_RANDOM_SEEDS) --two-state-module $(COCOTB_CORE_$(1)) \
	  > $$(@D)/sim.log 2>&1; } 2> $$(@D)/cpu.txt; echo $$$$? > $$(@D)/sim.rc

# The stem is <state>/<test>
$(COCOTB_DIR)/$(1)/random_init_%/results.xml: FORCE
	@mkdir -p $$(@D)
	@echo "cocotb: $(1) $$(notdir $$*) from random start state $$(patsubst %/,%,$$(dir $$*))"
	@TIMEFORMAT='%U %S %R'; { time $(call COCOTB_ENV,$(1),$$(notdir $$*),$$(abspath $$@)) timeout $(COCOTB_TIMEOUT) \
	  $(SIMULATOR) sim $(COCOTB_FILES_$(1)) --top chn_$(1)_top $(addprefix -G ,$(COCOTB_PARAMS_$(1))) \
	  --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(COCOTB_SEED) --two-state=random:$$(patsubst %/,%,$$(dir $$*)) \
	  --two-state-module $(COCOTB_CORE_$(1)) > $$(@D)/sim.log 2>&1; } 2> $$(@D)/cpu.txt; echo $$$$? > $$(@D)/sim.rc

$(COCOTB_DIR)/$(1)/%/results.xml: FORCE
	@mkdir -p $$(@D)
	@echo "cocotb: $(1) $$*"
	@TIMEFORMAT='%U %S %R'; { time $(call COCOTB_ENV,$(1),$$*,$$(abspath $$@)) timeout $(COCOTB_TIMEOUT) \
	  $(SIMULATOR) sim $(COCOTB_FILES_$(1)) --top chn_$(1)_top $(addprefix -G ,$(COCOTB_PARAMS_$(1))) \
	  --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(COCOTB_SEED) \
	  > $$(@D)/sim.log 2>&1; } 2> $$(@D)/cpu.txt; echo $$$$? > $$(@D)/sim.rc
endef

$(foreach build,$(COCOTB_BUILDS),$(eval $(call cocotb_build,$(build))))

# -----------------------------------------------------------------------------
# Runs of record
# -----------------------------------------------------------------------------

# The suite sizes its long measurement runs to reach each figure once. The
# tests named in COCOTB_RECORD_<build> run here with CHN_RECORD=1, at the
# length of the figures of record, outside CI under make capacity. rpf2's
# repeats of lpm4 runs are named there too and run only here.
COCOTB_RECORD_DIR     := $(BUILD)/cocotb_record
COCOTB_RECORD_RESULTS := $(foreach build,$(COCOTB_BUILDS),$(if $(COCOTB_RECORD_$(build)),$(COCOTB_RECORD_DIR)/$(build)/results.xml))

.PHONY: cocotb-record

cocotb-record: $(COCOTB_RECORD_RESULTS)
	@cat $(COCOTB_RECORD_RESULTS:%.xml=%.txt)
	@! grep -q '^FAIL' $(COCOTB_RECORD_RESULTS:%.xml=%.txt)

# $(1) build
define cocotb_record
$(COCOTB_RECORD_DIR)/$(1)/results.xml: FORCE
	@rm -rf $(COCOTB_RECORD_DIR)/$(1)
	@mkdir -p $(COCOTB_RECORD_DIR)/$(1)
	@$$(MAKE) --no-print-directory -k $$(SUBMAKE_JOBS) \
	  $(foreach test,$(COCOTB_RECORD_$(1)),$(COCOTB_RECORD_DIR)/$(1)/$(test)/results.xml) || true
	@$(PYTHON) dv/cocotb/merge_results.py --build $(1) --out $$@ \
	  $(foreach test,$(COCOTB_RECORD_$(1)),$(test)=$(COCOTB_RECORD_DIR)/$(1)/$(test)/results.xml) > $$(@:.xml=.txt)

$(COCOTB_RECORD_DIR)/$(1)/%/results.xml: FORCE
	@mkdir -p $$(@D)
	@echo "cocotb: $(1) $$* at the length of record"
	@TIMEFORMAT='%U %S %R'; { time CHN_RECORD=1 $(call COCOTB_ENV,$(1),$$*,$$(abspath $$@)) timeout $(COCOTB_TIMEOUT) \
	  $(SIMULATOR) sim $(COCOTB_FILES_$(1)) --top chn_$(1)_top $(addprefix -G ,$(COCOTB_PARAMS_$(1))) \
	  --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(COCOTB_SEED) \
	  > $$(@D)/sim.log 2>&1; } 2> $$(@D)/cpu.txt; echo $$$$? > $$(@D)/sim.rc
endef

$(foreach build,$(COCOTB_BUILDS),$(eval $(call cocotb_record,$(build))))

# -----------------------------------------------------------------------------
# Verilator runs for line and branch coverage
# -----------------------------------------------------------------------------

# The testbench reaches the top's ports alone, so only they are public. Every
# signal public made the coverage runs about a third slower.
COCOTB_VERILATOR_ARGS := --vpi --public-flat-rw --public-depth 1 --prefix Vtop -o Vtop --timescale 1ns/1ps \
                         --coverage-line --coverage-user --assert -Wno-fatal -Wno-lint -Wno-style \
                         -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator"

# $(1) build
define cocotb_verilator
$(COCOTB_DIR)/verilator_$(1)/model/Vtop: $(wildcard rtl/*/*.sv) $(wildcard rtl/*.f) $(wildcard rtl/*/*.f)
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	$(VERILATOR) -cc --exe -Mdir $$(@D) --top-module chn_$(1)_top $(COCOTB_VERILATOR_ARGS) \
	  $(addprefix -G,$(COCOTB_PARAMS_$(1))) $(COCOTB_FILES_$(1)) $(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	  > $$(@D)/verilate.log 2>&1 || { tail -30 $$(@D)/verilate.log; exit 1; }
	$(MAKE) --no-print-directory $$(SUBMAKE_JOBS) -C $$(@D) -f Vtop.mk > $$(@D)/compile.log 2>&1 \
	  || { tail -30 $$(@D)/compile.log; exit 1; }

$(COCOTB_DIR)/verilator_$(1)/%/coverage.dat: $(COCOTB_DIR)/verilator_$(1)/model/Vtop FORCE
	@mkdir -p $$(@D)
	@echo "cocotb: $(1) $$* on Verilator"
	@$(call COCOTB_ENV,$(1),$$*,$$(abspath $$(@D))/results.xml) timeout $(COCOTB_TIMEOUT) \
	  $$< +verilator+coverage+file+$$@ > $$(@D)/sim.log 2>&1; echo $$$$? > $$(@D)/sim.rc
	@test -f $$@ || { echo "cocotb: $(1) $$* on Verilator wrote no coverage"; exit 1; }

cocotb-verilator-$(1): $(foreach test,$(COCOTB_TESTS_$(1)),$(COCOTB_DIR)/verilator_$(1)/$(test)/coverage.dat)
	@$(PYTHON) dv/cocotb/merge_results.py --build $(1) --out $(COCOTB_DIR)/verilator_$(1)/results.xml \
	  $(foreach test,$(COCOTB_TESTS_$(1)),$(test)=$(COCOTB_DIR)/verilator_$(1)/$(test)/results.xml)
endef

$(foreach build,$(COCOTB_BUILDS),$(eval $(call cocotb_verilator,$(build))))
