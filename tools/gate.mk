# =============================================================================
# gate.mk : netlist simulations of the reduced lpm4 and lpm6
# =============================================================================

# Included by the main Makefile after tools/cocotb.mk, whose environment and
# cocotb library paths the recording run takes. The netlist runs on the
# platform's cell models in zero delay (-nospecify), from unknown state: poppy
# starts every flop at x and the testbench X checker is bound into the top.

GATE_TIMEOUT ?= 14400

# $(1) netlist, $(2) cell models, $(3) file lists, $(4) testbench top,
# $(5) plusargs
gate_sim = $(SIMULATOR) sim $(addprefix -f ,$(3)) $(1) $(2) --top $(4) -nospecify \
           --timescale 1ns/1ps --seed $(SEED) $(5)

# The recording run is the cocotb test on the RTL with the recorder module of
# dv/gate in place of the suite's test module.
# $(1) build (lpm4 or lpm6), $(2) file lists, $(3) parameters, $(4) test name,
# $(5) results file, $(6) folder of the recorded files
gate_record = $(call COCOTB_ENV,$(1),$(4),$(5)) COCOTB_TEST_MODULES=test_gate_record \
              PYTHONPATH=dv/gate:dv/cocotb:dv/model:dv/tests/cases CHN_REPLAY_DIR=$(6) \
              timeout $(GATE_TIMEOUT) $(SIMULATOR) sim $(addprefix -f ,$(2)) --top chn_$(1)_top \
              $(addprefix -G ,$(3)) --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(COCOTB_SEED)

# The ECMP netlist is small enough to run a top-level test under cocotb
# $(1) netlist, $(2) cell models, $(3) file lists, $(4) test name,
# $(5) results file
gate_cocotb_ecmp = $(call COCOTB_ENV,ecmp,$(4),$(5)) timeout $(GATE_TIMEOUT) \
                   $(SIMULATOR) sim $(addprefix -f ,$(3)) $(1) $(2) --top chn_ecmp_top -nospecify \
                   --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(COCOTB_SEED)
