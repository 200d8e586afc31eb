# =============================================================================
# capacity.mk : full-table capacity run of the lpm4 build
# =============================================================================

# Outside CI. Included by the main Makefile, or run on its own with
# `make -f tools/capacity.mk capacity`.

BUILD     ?= build
NPROC     ?= $(shell nproc)
PYTHON    ?= python3
SIMULATOR ?= poppy

CAPACITY_DIR       := $(BUILD)/capacity
CAPACITY_MODEL     := $(CAPACITY_DIR)/model
CAPACITY_RUN       := $(CAPACITY_DIR)/run
CAPACITY_ROUTES    ?= 65536
CAPACITY_LOOKUPS   ?= 8192
CAPACITY_OCCUPANCY ?= 32
CAPACITY_TIMEOUT   ?= 10800
CAPACITY_CHECKERS  ?= 0
CAPACITY_CHURN     ?= 300
CAPACITY_PERIOD    ?= 4000
CAPACITY_BURST     ?= 16

# The compiled model stops at its first failed assertion unless its error
# limit is raised, so the checkers' failures are counted over the whole run.
CAPACITY_FILES := $(if $(filter 1,$(CAPACITY_CHECKERS)),dv/capacity/tb_chk.f,dv/capacity/tb.f)
CAPACITY_FLAGS := --binary --timing -O3 --top-module tb -Wno-fatal -Wno-lint -Wno-style \
                  $(if $(filter 1,$(CAPACITY_CHECKERS)),--assert)

# A failed assertion as either form of the simulator reports it
CAPACITY_ASSERTION := ^(?:ERROR: |\[\d+\] %Error: )(\S*chk\S*:\d+: .*)$$

CAPACITY_ARGS = +routes=$(CAPACITY_RUN)/routes.hex +lookups=$(CAPACITY_RUN)/lookups.hex \
                +results=$(CAPACITY_RUN)/results.txt +count=$(CAPACITY_ROUTES) \
                +lookup_count=$(CAPACITY_LOOKUPS) +occupancy=$(CAPACITY_OCCUPANCY) \
                $(if $(filter-out 0,$(CAPACITY_CHURN)),+churn=$(CAPACITY_RUN)/churn.hex +churn_count=$(CAPACITY_CHURN)) \
                +period=$(CAPACITY_PERIOD) \
                $(if $(filter-out 0,$(CAPACITY_BURST)),+burst=$(CAPACITY_RUN)/burst.hex +burst_count=$(CAPACITY_BURST)) \
                $(if $(filter 1,$(CAPACITY_CHECKERS)),+verilator+error+limit+1000000)

.PHONY: capacity capacity-model

# -----------------------------------------------------------------------------
# Compiled model
# -----------------------------------------------------------------------------

# Four-state simulation of the same bench ran at less than half this speed.
capacity-model:
	@rm -rf $(CAPACITY_MODEL)
	@mkdir -p $(CAPACITY_MODEL)
	@echo "capacity: compiling $(CAPACITY_FILES)"
	@$(SIMULATOR) verilate $(CAPACITY_FLAGS) -Mdir $(CAPACITY_MODEL) -f $(CAPACITY_FILES) \
	  --build-jobs $(NPROC) > $(CAPACITY_DIR)/compile.log 2>&1 \
	  || { tail -30 $(CAPACITY_DIR)/compile.log; echo "capacity: the model does not compile"; exit 1; }

# -----------------------------------------------------------------------------
# Run and report
# -----------------------------------------------------------------------------

# The cocotb runs of record come with it where tools/cocotb.mk is included.
# The report step reads whatever the run left, and its exit code decides.
capacity: capacity-model $(if $(COCOTB_RECORD_RESULTS),cocotb-record)
	@rm -rf $(CAPACITY_RUN) $(CAPACITY_DIR)/report.txt
	@mkdir -p $(CAPACITY_RUN)
	$(PYTHON) dv/capacity/gen_mix.py --out $(CAPACITY_RUN) --loaded $(CAPACITY_ROUTES) --lookups $(CAPACITY_LOOKUPS) \
	  --churn $(CAPACITY_CHURN) $(if $(filter-out 0,$(CAPACITY_BURST)),--burst)
	@echo "capacity: $(CAPACITY_ROUTES) routes, log in $(CAPACITY_RUN)/sim.log"
	@start=$$(date +%s); \
	timeout $(CAPACITY_TIMEOUT) $(CAPACITY_MODEL)/Vtb $(CAPACITY_ARGS) > $(CAPACITY_RUN)/sim.log 2>&1; \
	echo $$? > $(CAPACITY_RUN)/sim.rc; \
	echo $$(( $$(date +%s) - start )) > $(CAPACITY_RUN)/seconds
	$(PYTHON) dv/capacity/report.py --routes $(CAPACITY_RUN)/routes.hex --results $(CAPACITY_RUN)/results.txt \
	  --log $(CAPACITY_RUN)/sim.log --rc $(CAPACITY_RUN)/sim.rc --seconds $(CAPACITY_RUN)/seconds \
	  --mix $(CAPACITY_RUN)/mix.txt --checkers $(CAPACITY_CHECKERS) --churn $(CAPACITY_CHURN) \
	  --burst $(CAPACITY_BURST) --assertion-pattern '$(CAPACITY_ASSERTION)' --out $(CAPACITY_DIR)/report.txt

# =============================================================================
# Full-table capacity run of the lpm6 build
# =============================================================================

CAPACITY6_DIR       := $(BUILD)/capacity-lpm6
CAPACITY6_MODEL     := $(CAPACITY6_DIR)/model
CAPACITY6_RUN       := $(CAPACITY6_DIR)/run
CAPACITY6_ROUTES    ?= 16384
CAPACITY6_LOOKUPS   ?= 8192
CAPACITY6_OCCUPANCY ?= 32
CAPACITY6_TIMEOUT   ?= 2400
CAPACITY6_CHECKERS  ?= 0
CAPACITY6_CHURN     ?= 300
CAPACITY6_PERIOD    ?= 4000

CAPACITY6_FILES := $(if $(filter 1,$(CAPACITY6_CHECKERS)),dv/capacity/lpm6_tb_chk.f,dv/capacity/lpm6_tb.f)

# An error line of the RAM model's read check or of a checker, with its place as group 1
CAPACITY6_ERROR  := ^(?:ERROR: |\[\d+\] %Error: )(\S+:\d+: (?:Assertion failed in )?[^:\s]+)
CAPACITY6_IGNORE := ^-Info: .*error\+limit

# The error limit is raised so that the pool fill is still read after a failed check
CAPACITY6_ARGS = +routes=$(CAPACITY6_RUN)/routes.hex +lookups=$(CAPACITY6_RUN)/lookups.hex \
                 +results=$(CAPACITY6_RUN)/results.txt +count=$(CAPACITY6_ROUTES) \
                 +lookup_count=$(CAPACITY6_LOOKUPS) +occupancy=$(CAPACITY6_OCCUPANCY) \
                 $(if $(filter-out 0,$(CAPACITY6_CHURN)),+churn=$(CAPACITY6_RUN)/churn.hex +churn_count=$(CAPACITY6_CHURN)) \
                 +period=$(CAPACITY6_PERIOD) +verilator+error+limit+100000000

.PHONY: capacity-lpm6 capacity-lpm6-model

capacity-lpm6-model:
	@rm -rf $(CAPACITY6_MODEL)
	@mkdir -p $(CAPACITY6_MODEL)
	@echo "capacity-lpm6: compiling $(CAPACITY6_FILES)"
	@$(SIMULATOR) verilate $(CAPACITY_FLAGS) -Mdir $(CAPACITY6_MODEL) -f $(CAPACITY6_FILES) \
	  --build-jobs 3 > $(CAPACITY6_DIR)/compile.log 2>&1 \
	  || { tail -30 $(CAPACITY6_DIR)/compile.log; echo "capacity-lpm6: the model does not compile"; exit 1; }

capacity-lpm6: capacity-lpm6-model
	@rm -rf $(CAPACITY6_RUN) $(CAPACITY6_DIR)/report.txt
	@mkdir -p $(CAPACITY6_RUN)
	$(PYTHON) dv/capacity/lpm6_gen.py --out $(CAPACITY6_RUN) --loaded $(CAPACITY6_ROUTES) --lookups $(CAPACITY6_LOOKUPS) \
	  --churn $(CAPACITY6_CHURN)
	@echo "capacity-lpm6: $(CAPACITY6_ROUTES) prefixes, log in $(CAPACITY6_RUN)/sim.log"
	@start=$$(date +%s); \
	timeout $(CAPACITY6_TIMEOUT) $(CAPACITY6_MODEL)/Vtb $(CAPACITY6_ARGS) 2>&1 \
	  | $(PYTHON) dv/capacity/lpm6_log.py --out $(CAPACITY6_RUN)/sim.log \
	    --error-pattern '$(CAPACITY6_ERROR)' --ignore-pattern '$(CAPACITY6_IGNORE)'; \
	echo $${PIPESTATUS[0]} > $(CAPACITY6_RUN)/sim.rc; \
	echo $$(( $$(date +%s) - start )) > $(CAPACITY6_RUN)/seconds
	$(PYTHON) dv/capacity/lpm6_report.py --routes $(CAPACITY6_RUN)/routes.hex \
	  --expected $(CAPACITY6_RUN)/expected.txt --results $(CAPACITY6_RUN)/results.txt \
	  --log $(CAPACITY6_RUN)/sim.log --rc $(CAPACITY6_RUN)/sim.rc --seconds $(CAPACITY6_RUN)/seconds \
	  --mix $(CAPACITY6_RUN)/mix.txt --checkers $(CAPACITY6_CHECKERS) --churn $(CAPACITY6_CHURN) \
	  --period $(CAPACITY6_PERIOD) --error-pattern '$(CAPACITY6_ERROR)' --out $(CAPACITY6_DIR)/report.txt
