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
SIM_FAIL_RE = ^(ERROR|FATAL):|^$(SIMULATOR): error

# Synthesis tool's elaboration with the chip rules: no latch, loop, undriven or multiply driven net.
# The macro's simulation model only declares its ports here, so it is read as a trusted black box.
ELAB_RUN = $(SYNTHESIS) lint --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACROS))
ELAB_FAIL_RE = ^ERROR:

# Synthesis, settings passed to the script through the environment (see tools/synth.tcl)
SYN_RUN = $(SYNTHESIS) tools/synth.tcl

TOOL_VERSIONS = $(SIMULATOR) --version; $(SYNTHESIS) --version | head -1; $(LAYOUT) --version; $(EQUIVALENCE) --version

# Layout: the OpenROAD flow's own Makefile in $(FLOW_HOME), with the router as its OpenROAD. The
# caller adds the flow's variables (WORK_HOME, PNR_VARIANT, PNR_NETLIST) and its targets.
PNR_RUN = env MAKEFLAGS= MAKELEVEL= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$(shell command -v $(LAYOUT)) DESIGN_CONFIG=$(abspath syn/pnr/config.mk)
