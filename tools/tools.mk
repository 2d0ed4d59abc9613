# Command lines of the simulator, synthesis, layout and equivalence tools, included by the Makefile.
# Changing one of these tools means changing this folder only.

SIMULATOR := poppy
SYNTHESIS := gatesyn
LAYOUT := laypnr
EQUIVALENCE := eqcheck

# Simulator, one test. The image of each bench and variant is kept in {build}/cache, so only the
# first test of each compiles, and the runner starts that one alone (--warm).
SIM_TEST_RUN = $(SIMULATOR) sim --threads 1 --cache {build}/cache -f {files} --top {top} -GVARIANT={variant} --seed {seed} {plusargs}
SIM_TEST_OPTIONS = --warm

# Simulator, one run of a unit bench: $(1) the file list, $(2) the top, $(3) the seed, $(4) plusargs
SIM_UNIT_RUN = $(SIMULATOR) sim --threads 1 -f $(1) --top $(2) --seed $(3) $(4)
SIM_FAIL_RE = ^(ERROR|FATAL):|^$(SIMULATOR): error

# Simulator's Verilator-compatible front end, which takes Verilator's options and a C++ harness
# (make spurs). Verilator itself can stand in: SIM_VERILATE=verilator.
SIM_VERILATE = $(SIMULATOR) verilate

# Synthesis tool's elaboration with the chip rules: no latch, loop, undriven or multiply driven net.
# The macro's simulation model only declares its ports here, so it is read as a trusted black box.
ELAB_RUN = $(SYNTHESIS) lint --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACROS))
ELAB_FAIL_RE = ^ERROR:

# Synthesis, settings passed to the script through the environment (see tools/synth.tcl). An SDC
# line that synthesis cannot run is only a warning in its log, which the Makefile turns into a
# failure. The router's timer stops with an error on such a line.
SYN_RUN = $(SYNTHESIS) tools/synth.tcl
SYN_SDC_FAIL_RE = \[SDC-002\]

# Timing of a synthesized netlist before layout, settings passed through the environment: setup at
# one corner by synthesis with its own wire estimate, and hold at both corners by the router's
# timer (syn/hold_corners.tcl), since synthesis times no hold.
SETUP_CORNER_RUN = $(SYNTHESIS) tools/setup_corner.tcl
HOLD_CORNERS_RUN = $(LAYOUT) -no_init -no_splash -exit syn/hold_corners.tcl

TOOL_VERSIONS = $(SIMULATOR) --version; $(SYNTHESIS) --version | head -1; $(LAYOUT) --version; $(EQUIVALENCE) --version

# Layout: the OpenROAD flow's own Makefile in $(FLOW_HOME), with the router as its OpenROAD. The
# caller adds the flow's variables (WORK_HOME, PNR_VARIANT, PNR_NETLIST) and its targets.
PNR_RUN = env MAKEFLAGS= MAKELEVEL= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$(shell command -v $(LAYOUT)) DESIGN_CONFIG=$(abspath syn/pnr/config.mk)

# Gate-level simulation of a netlist: the kit's cell models as libraries, no timing (no specify
# paths or checks), the bench of dv/gls/gls.f and the shell's top name. Arguments: $(1) the netlist
# with its top renamed elb_gls_gates, $(2) the shipped top, $(3) the bench's VARIANT, $(4) the
# test, $(5) the seed.
GLS_RUN = $(SIMULATOR) sim --threads 1 -nospecify $(addprefix -v ,$(GLS_CELL_MODELS)) -f dv/gls/gls.f $(1) \
  +define+ELB_GLS_TOP=$(2) --top $(TB_TOP) -GVARIANT=$(3) --seed $(5) +TEST=$(4)

# Equivalence of a netlist and its RTL. The reference is the RTL written flat by synthesis, with the
# macros as boxes; its findings must name no x, z, undriven net or case pragma, since the job lets
# the netlist fill an x of the reference however it likes only where none is written by hand.
# Arguments: $(1) the top, $(2) the RTL file list, $(3) the reference to write.
EQ_REF = $(SYNTHESIS) ref --top $(1) $(addprefix --lib ,$(SYN_STDCELL_LIB) $(SYN_MACRO_LIBS)) \
  -o $(3) --findings $(3).findings -f $(2)
EQ_REF_FAIL_RE = ^(x|z|undriven|full_case|parallel_case|stop)[[:space:]]
# The job file, filled from tools/eqcheck_job.yaml.in: RTL against the netlist, registers free
# (mode replace), both clocks listed and the pulse rule off (two clocks: glitches and crossings
# are not checked). The check runs in its folder, its inputs in in/; only exit 0 passes.
EQ_JOB_TEMPLATE = tools/eqcheck_job.yaml.in
EQ_RUN = $(EQUIVALENCE) --config job.yaml

# Simulator, one top with plusargs, for the measurement harnesses. Arguments: $(1) the file list,
# $(2) the top, $(3) the plusargs.
SIM_TOP_RUN = $(SIMULATOR) sim --threads 1 -f $(1) --top $(2) $(3)
