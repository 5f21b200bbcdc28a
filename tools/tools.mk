comma := ,
PYTHON ?= python3
SYNTH_THREADS ?= 2

# cocotb tests on the simulator of record, and on Verilator for coverage
SIM_TEST = $(PYTHON) tools/run_cocotb.py --simulator poppy
COVERAGE_TEST = $(PYTHON) tools/run_cocotb.py --simulator verilator --coverage

# elaboration check: $(call ELAB,top,parameters,defines,file lists)
ELAB = gatesyn lint --top $(1) --rules chip --no-latches --portable \
	$(addprefix -G,$(2)) $(addprefix -D,$(3)) $(addprefix -f ,$(4)) \
	$(foreach file,$(shell cat $(MACRO_MODELS)),--ours $(file)) \
	$(addprefix --blackbox ,$(MACRO_CELLS))

# synthesis: $(call SYNTH,top,parameters,defines,file lists,constraints,output folder[,stages folder])
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS = $(foreach cell,$(MACRO_CELLS),$(ASAP7_LIB_DIR)/$(cell).lib)
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The cell libraries must come first: the first Liberty file sets the time unit
# (picoseconds), and the macro libraries are in nanoseconds.
SYNTH = SYNTH_TOP='$(1)' SYNTH_PARAMETERS='$(2)' SYNTH_FILE_LISTS='$(4)' SYNTH_SDC='$(5)' \
	SYNTH_OUT='$(6)' SYNTH_DEFINES='$(3)' SYNTH_RESET='$(RESET_PORT)' SYNTH_STAGES='$(7)' \
	SYNTH_LIBERTY='$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' SYNTH_DONT_USE='$(ASAP7_DONT_USE)' \
	SYNTH_THREADS='$(SYNTH_THREADS)' gatesyn tools/synth.tcl

# place and route under the stock flow, from a synthesized netlist:
# $(call PNR_FLOW,top,netlist,layout config,work folder)
PNR_THREADS ?= 4
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(3)) WORK_HOME=$(abspath $(4)) DESIGN_NAME=$(1) \
	SYNTH_NETLIST_FILES=$(abspath $(2)) NUM_CORES=$(PNR_THREADS) \
	OPENROAD_EXE=$(shell command -v laypnr)

# opens and other wiring faults of the flow's final layout (6_final.odb), counted by laypnr's check_wiring
# into 6_wiring.rpt among the flow's reports: $(call PNR_WIRING,top,netlist,layout config,work folder)
PNR_WIRING = $(call PNR_FLOW,$(1),$(2),$(3),$(4)) RUN_SCRIPT=$(abspath tools/wiring.tcl) RUN_LOG_NAME_STEM=6_wiring run

# equivalence of a netlist with the RTL, macros compared at their pins:
# $(call EQUIV,top,parameters,defines,file lists,netlist,stages folder,work folder)
# The checker refuses inputs in its working folder, so they lie one folder below it.
EQUIV_BUDGET ?= 1800
EQUIV_THREADS ?= 4
EQUIV_LIBS = $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)
EQUIV = rm -rf $(7) && mkdir -p $(7)/in && cp $(5) $(7)/in/net.v && cp -r $(6) $(7)/in/stages && \
	gatesyn ref --top $(1) $(addprefix -G,$(2)) $(addprefix -D,$(3)) $(addprefix -f ,$(4)) \
	  $(addprefix --lib ,$(EQUIV_LIBS)) $(addprefix --blackbox ,$(MACRO_CELLS)) \
	  --findings $(7)/in/ref.findings -o $(7)/in/ref.v && \
	sed -e 's|@TOP@|$(1)|g' -e "s|@LIBERTY@|$(subst $(eval) ,$(comma) ,$(foreach lib,$(EQUIV_LIBS),'$(lib)'))|" \
	  -e 's|@BUDGET@|$(EQUIV_BUDGET)|' -e 's|@THREADS@|$(EQUIV_THREADS)|' tools/equivalence.yaml > $(7)/job.yaml && \
	cd $(7) && eqcheck --config job.yaml

# gate-level simulation of a netlist from unknown values, with the kit's cell models and no timing:
# $(call GATE_SIM,testbench top,files)
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM = poppy sim -nospecify --timescale 1ns/1ps --seed 1 --top $(1) $(ASAP7_CELL_MODELS) $(2)

# cocotb tests on a netlist: Poppy's two-state compiled model (poppy verilate), built with the same cell models by
# run_cocotb.py with at most GATE_BUILD_JOBS jobs; $(call GATE_FILE_LIST,netlist,list) writes its sources
GATE_BUILD_JOBS ?= 3
GATE_FILE_LIST = printf '%s\n' $(ASAP7_CELL_MODELS) -f $(MACRO_MODELS) $(1) > $(2)
GATE_TEST = MODEL_BUILD_JOBS=$(GATE_BUILD_JOBS) $(PYTHON) tools/run_cocotb.py --simulator poppy-verilate

TOOL_VERSIONS = poppy --version; poppy verilate --version; gatesyn --version; laypnr --version; eqcheck --version
