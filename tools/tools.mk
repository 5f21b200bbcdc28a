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

# synthesis: $(call SYNTH,top,parameters,defines,file lists,constraints,output folder)
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS = $(foreach cell,$(MACRO_CELLS),$(ASAP7_LIB_DIR)/$(cell).lib)
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The cell libraries must come first: the first Liberty file sets the time unit
# (picoseconds), and the macro libraries are in nanoseconds.
SYNTH = SYNTH_TOP='$(1)' SYNTH_PARAMETERS='$(2)' SYNTH_FILE_LISTS='$(4)' SYNTH_SDC='$(5)' \
	SYNTH_OUT='$(6)' SYNTH_DEFINES='$(3)' SYNTH_RESET='$(RESET_PORT)' \
	SYNTH_LIBERTY='$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' SYNTH_DONT_USE='$(ASAP7_DONT_USE)' \
	SYNTH_THREADS='$(SYNTH_THREADS)' gatesyn tools/synth.tcl

TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version
