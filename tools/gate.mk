# =============================================================================
# gate.mk : netlist simulations of the reduced lpm4
# =============================================================================

# Included by the main Makefile after tools/cocotb.mk, whose environment and
# cocotb library paths the top-level test takes. The netlist runs on the
# platform's cell models in zero delay (-nospecify), from unknown state: poppy
# starts every flop at x and the testbench X checker is bound into the top.

GATE_TIMEOUT ?= 14400

# $(1) netlist, $(2) cell models, $(3) file lists, $(4) testbench top
gate_sim = $(SIMULATOR) sim $(addprefix -f ,$(3)) $(1) $(2) --top $(4) -nospecify \
           --timescale 1ns/1ps --seed $(SEED)

# $(1) netlist, $(2) cell models, $(3) file lists, $(4) test name,
# $(5) results file
gate_cocotb = $(call COCOTB_ENV,lpm4,$(4),$(5)) timeout $(GATE_TIMEOUT) \
              $(SIMULATOR) sim $(addprefix -f ,$(3)) $(1) $(2) --top chn_lpm4_top -nospecify \
              --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(COCOTB_SEED)
