# =============================================================================
# tools.mk : command lines of the flow's tools
# =============================================================================

# Each command is a make function. The main Makefile names the steps and the
# files, and this include decides which program runs them and how.

# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG              ?= slang
VERIBLE_FORMAT     ?= verible-verilog-format
SBY                ?= sby
SIMULATOR          ?= poppy
SYNTHESIS          ?= gatesyn
ROUTER             ?= laypnr
EQUIVALENCE        ?= eqcheck

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# $(1) top, $(2) file lists, $(3) parameters as NAME=VALUE, $(4) waiver file
lint_verilator = $(VERILATOR) --lint-only -Wall --top-module $(1) $(4) \
                 $(addprefix -f ,$(2)) $(addprefix -G,$(3))

# $(1) top, $(2) file lists, $(3) parameters, $(4) waiver command file
lint_slang = $(SLANG) -q --top $(1) -Wextra -Werror -f $(4) \
             $(addprefix -f ,$(2)) $(addprefix -G ,$(3))

# $(1) source files; the formatter checks one file a call
format_check = failed=0; for file in $(1); do \
                 $(VERIBLE_FORMAT) --verify --indentation_spaces 2 --column_limit 120 $$file \
                   > /dev/null 2>&1 || { echo "format: $$file differs"; failed=1; }; \
               done; exit $$failed

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------

# $(1) top, $(2) file lists, $(3) macro model, $(4) macro module,
# $(5) prefix of the register and latch lists
elab_check = $(SYNTHESIS) lint --top $(1) --rules chip --no-latches \
             --ours $(3) --blackbox $(4) --lists $(5) $(addprefix -f ,$(2))

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

# The seed also goes to the bench as +seed=N, for benches that draw their
# numbers from generators of their own. With UNIT_FIRST_ERROR_ENDS set, the
# first $error or failed assertion ends the run.
# $(1) file lists, $(2) seed
sim_unit = $(SIMULATOR) sim $(addprefix -f ,$(1)) --top tb --seed $(2) +seed=$(2) \
           $(if $(UNIT_FIRST_ERROR_ENDS),--stop-after-errors 1)

# The same run with every instance of module $(3) simulated in two states,
# from a random start state drawn from the seed
# $(1) file lists, $(2) seed, $(3) module
sim_unit_random_start = $(call sim_unit,$(1),$(2)) --two-state=random:$(2) --two-state-module $(3)

# $(1) file lists; compiles and elaborates without running
sim_unit_build = $(SIMULATOR) sim --lint-only $(addprefix -f ,$(1)) --top tb

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# $(1) top, $(2) output folder, $(3) SDC, $(4) file lists, $(5) Liberty files,
# $(6) parameters, $(7) cells not to use, $(8) stage folder for the
# equivalence check, $(9) modules kept with the ports of their text,
# $(10) clocks after reset that an unreset first value may outlast (the last
# three may be empty)
synth_run = $(SYNTHESIS) tools/synth.tcl top=$(1) out=$(2) sdc=$(3) \
            'files=$(4)' 'libs=$(5)' 'params=$(6)' 'dont_use=$(7)' \
            'stages=$(8)' 'keep=$(9)' 'power_up=$(10)' threads=$(NPROC)

# The estimate after buffering and wires stands only in the log (FLOW-040)
# $(1) log, $(2) summary
synth_log_excerpt = grep -h '^Note: \[FLOW-040\]' $(1) | sed 's/^Note: //' >> $(2)

# The macros come from their Liberty files, so the reference and the netlist
# hold the same cells.
# Modules named as boxes are written as ports alone, to $(2).boxes.
# $(1) top, $(2) reference file, $(3) file lists, $(4) parameters,
# $(5) macro Liberty files, $(6) modules kept as boxes
synth_reference = $(SYNTHESIS) ref --top $(1) -o $(2) --findings $(2).found \
                  $(addprefix --lib ,$(5)) $(addprefix --blackbox ,$(6)) $(addprefix -G ,$(4)) \
                  $(addprefix -f ,$(3))

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

# The stock flow runs the router in place of OpenROAD and takes the netlist of
# synth_run, so the flow's own synthesis step only copies it. The flow's rules
# run one at a time and stop at the first error (-j1 -S), whatever the calling
# make was given, because its results are not declared for parallel runs.
# $(1) flow variables, $(2) flow target
# The router repairs timing again on the extracted wires after detailed
# routing (tools/layout_routed.tcl).
layout_flow = $(MAKE) --no-print-directory -j1 -S -f $(FLOW_HOME)/Makefile \
              OPENROAD_EXE=$(shell command -v $(ROUTER)) \
              POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/layout_routed.tcl \
              $(1) $(2)

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------

EQUIVALENCE_THREADS ?= 2

# $(1) folder holding the job file; inputs lie one folder below it
equivalence_run = cd $(1) && $(EQUIVALENCE) --config job.yaml

# The checker finds no partner of their own in the reference for the flops
# of the reset synchronizer, which drive every clear, and stops with a control
# hazard. The control rule is off for that reason, so pulses on clocks and
# clears go unchecked. There is one clock and no clock gate.
# Where the reference holds an x (a read past the end of an array, say), any
# value of the netlist passes there. Both designs start from three cycles of
# reset (mode reset). A unit without a reset of its own is proven after four
# cycles from power-up (mode settled). Registers that no reset sets may power
# up as the proof needs.
# $(1) job file, $(2) top, $(3) reference relative to the job folder,
# $(4) netlist relative to the job folder, $(5) Liberty files, $(6) reset or
# settled, $(7) wall budget in seconds
define equivalence_job
( echo "input_paths:"; \
  echo "  - ['$(3)', '$(3).boxes']"; \
  echo "  - ['$(4)', '$(3).boxes']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(5),'$(lib)'))]"; \
  echo "mode: $(6)"; \
  $(if $(filter reset,$(6)),echo "reset: {rst_n: 0}"; echo "reset_cycles: 3"; \
                             echo "unset_registers: chosen_after_reset";) \
  echo "golden_x: $$(grep -Eq '^(x|undriven|full_case|parallel_case) ' $(dir $(1))$(3).found \
                     && echo dont_care || echo free)"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "control_rule: off"; \
  echo "threads: $(EQUIVALENCE_THREADS)"; \
  echo "budget_wall_s: $(7)" ) > $(1)
endef
comma := ,

# Synthesized against routed netlist. Layout adds buffers, resizes cells and
# pads hold, but moves no register, so registers are paired one to one and
# compared from any state (mode strict), which is stronger than the unit
# jobs' claim from reset. Both sides are gates, so the control rule holds
# here and stays on.
# $(1) job file, $(2) top, $(3) synthesized netlist relative to the job
# folder, $(4) routed netlist relative to it, $(5) Liberty files,
# $(6) wall budget in seconds
define equivalence_netlists_job
( echo "input_paths: ['$(3)', '$(4)']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(5),'$(lib)'))]"; \
  echo "registers: paired"; \
  echo "clock: ['clk']"; \
  echo "control_rule: on"; \
  echo "threads: $(EQUIVALENCE_THREADS)"; \
  echo "budget_wall_s: $(6)" ) > $(1)
endef

# -----------------------------------------------------------------------------
# Coverage and formal
# -----------------------------------------------------------------------------

# $(1) coverage data files, $(2) annotation folder
coverage_report = $(VERILATOR_COVERAGE) --annotate $(2) --annotate-min 1 $(1)

# The [files] of a job are named from the repository root, where sby runs
# $(1) .sby file, $(2) work folder (both may be shell words)
formal_run = $(SBY) -f -d $(2) $(1)

# -----------------------------------------------------------------------------
# Tool check
# -----------------------------------------------------------------------------

.PHONY: tools-check
tools-check:
	@missing=0; \
	for program in $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(VERIBLE_FORMAT) $(SBY) \
	               $(SIMULATOR) $(SYNTHESIS) $(ROUTER) $(EQUIVALENCE); do \
	  command -v $$program > /dev/null || { echo "tools: $$program is not on PATH"; missing=1; }; \
	done; \
	exit $$missing
