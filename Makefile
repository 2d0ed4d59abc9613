# Checks, tests and synthesis of elb_tiadc. The commands of the simulator and of synthesis are in
# tools/tools.mk, and every target writes into build/<target>/.

SHELL := bash
.SHELLFLAGS := -o pipefail -ec
.DEFAULT_GOAL := ci

VARIANTS := gos go
BUILD := build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 300
VERILATOR_JOBS ?= 4
EQUIV_JOBS ?= 4

MACROS := RM_IHPSG13_2P_64x32_c2
MACRO_MODELS := $(MACROS:%=dv/sim_models/%.sv)

TB_FILES ?= dv/tb/tb.f
TB_TOP := tb_elb_tiadc
TESTS ?= dv/tests
TOP_LISTS := $(filter-out %/known_issues.list,$(sort $(wildcard $(TESTS)/*.list)))

# The channelizer's bench and lists; its list lines carry the variant word chan
CHAN_TB_FILES ?= dv/chan/tb/tb.f
CHAN_TB_TOP := tb_elb_chan
CHAN_TESTS ?= dv/chan/tests
CHAN_LISTS := $(filter-out %/known_issues.list,$(sort $(wildcard $(CHAN_TESTS)/*.list)))

# The chained bench, Elbeuf-TIADC's stream feeding the channelizer. Its list lines carry the
# variant word gos, the only variant it is built with.
CHAIN_TB_FILES ?= dv/chan/chain/tb.f
CHAIN_TB_TOP := tb_elb_chain
CHAIN_TESTS ?= dv/chan/chain
CHAIN_LISTS := $(filter-out %/known_issues.list,$(sort $(wildcard $(CHAIN_TESTS)/*.list)))

empty :=
space := $(empty) $(empty)
comma := ,

include tools/tools.mk
include syn/synth.mk
include syn/chan/synth.mk
include dv/perf.mk
include dv/chan/float.mk
include dv/chan/unit/unit.mk

RUN_TESTS := python3 dv/run_tests.py

.PHONY: ci lint elab test coverage synth synth-chan pnr drc gls equiv mutant mutant-equiv mutants mutant-proofs tools-check clean

# Lint: Verilator and slang on each shipped top, waivers in rtl/lint/, then the testbench for errors
LINT_LOGS := $(foreach v,$(VARIANTS),$(BUILD)/lint/verilator-$(v).log $(BUILD)/lint/slang-$(v).log) \
             $(BUILD)/lint/slang-tb.log
LINT_LOGS += $(BUILD)/lint/verilator-chan.log $(BUILD)/lint/slang-chan.log
LINT_LOGS += $(BUILD)/lint/slang-chain-tb.log

lint: $(LINT_LOGS)
	python3 sw/check_header.py
	python3 sw/chan/check_header.py
	python3 dv/chan/model/chan_tables.py
	@echo "lint passed: $(notdir $^)"

$(BUILD)/lint/verilator-%.log: FORCE
	@mkdir -p $(@D)
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f rtl/elb_tiadc_$*.f $(MACRO_MODELS) \
	  --top-module elb_tiadc_$* > $@ 2>&1 || { cat $@; exit 1; }

$(BUILD)/lint/slang-%.log: FORCE
	@mkdir -p $(@D)
	slang -f rtl/lint/slang.f -Werror -f rtl/elb_tiadc_$*.f $(MACRO_MODELS) \
	  --top elb_tiadc_$* > $@ 2>&1 || { cat $@; exit 1; }

# The channelizer has its own file list and waivers (rtl/chan/lint/)
$(BUILD)/lint/verilator-chan.log: FORCE
	@mkdir -p $(@D)
	verilator --lint-only -Wall rtl/chan/lint/verilator.vlt -f $(CHAN_FILELIST) $(MACRO_MODELS) \
	  --top-module $(CHAN_TOP) > $@ 2>&1 || { cat $@; exit 1; }

$(BUILD)/lint/slang-chan.log: FORCE
	@mkdir -p $(@D)
	slang -f rtl/chan/lint/slang.f -Werror -f $(CHAN_FILELIST) $(MACRO_MODELS) \
	  --top $(CHAN_TOP) > $@ 2>&1 || { cat $@; exit 1; }

$(BUILD)/lint/slang-tb.log: FORCE
	@mkdir -p $(@D)
	slang --timescale 1ns/1ps -f $(TB_FILES) --top $(TB_TOP) > $@ 2>&1 || { cat $@; exit 1; }

$(BUILD)/lint/slang-chain-tb.log: FORCE
	@mkdir -p $(@D)
	slang --timescale 1ns/1ps -f $(CHAIN_TB_FILES) --top $(CHAIN_TB_TOP) > $@ 2>&1 || { cat $@; exit 1; }

# Elaboration by synthesis with the chip rules
ELAB_LOGS := $(VARIANTS:%=$(BUILD)/elab/%.log)
ELAB_LOGS += $(BUILD)/elab/chan.log

elab: $(ELAB_LOGS)
	@echo "elab passed: $(notdir $^)"

$(BUILD)/elab/%.log: FORCE
	@mkdir -p $(@D)
	$(ELAB_RUN) --top elb_tiadc_$* -f rtl/elb_tiadc_$*.f > $@ 2>&1 || { cat $@; exit 1; }
	@if grep -E '$(ELAB_FAIL_RE)' $@; then exit 1; fi

$(BUILD)/elab/chan.log: FORCE
	@mkdir -p $(@D)
	$(ELAB_RUN) --top $(CHAN_TOP) -f $(CHAN_FILELIST) > $@ 2>&1 || { cat $@; exit 1; }
	@if grep -E '$(ELAB_FAIL_RE)' $@; then exit 1; fi

# Tests: the simulator runs the top-level lists, and Verilator runs them
# again from a random initial state. The Verilator build counts lines, branches and cover points
# (dv/coverage.vlt leaves out the testbench, the macro model and the checkers' lines), and every
# run writes its own data file, which make coverage reads. The testbench is thus built once per
# variant. The plain build serves the long runs of dv/perf.mk. Every C++ file is compiled on its
# own (--output-groups 0), so the make jobs share them out, and dv/verilator.mk takes the
# testbench's initial block down to -O0. The coverage build compiles at -O1, which takes far less
# time than the default -Os, and the tests took no more CPU time on it.
VERILATOR_BUILD = verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -j $(VERILATOR_JOBS) \
  --output-groups 0 -MAKEFLAGS "-f $(abspath dv/verilator.mk)" -GVARIANT={variant} -f {files} --top-module {top} -Mdir {build}/obj -o sim
VERILATOR_RUN = {build}/obj/sim +verilator+seed+{seed} +verilator+rand+reset+2 +verilator+error+limit+1000 {plusargs}
VERILATOR_FAIL_RE = %(Error|Fatal)
VERILATOR_TEST_BUILD = $(VERILATOR_BUILD) --coverage-line --coverage-user dv/coverage.vlt -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
VERILATOR_TEST_RUN = $(VERILATOR_RUN) +verilator+coverage+file+{build}/{tag}.dat
TEST_OPTIONS = --jobs $(JOBS) --timeout $(TEST_TIMEOUT)
# Each known-issue list is passed only when its own lists run, because the runner stops on a line
# that names no run it was given. The channelizer's also covers the chained bench, which runs in the
# simulator half only. $(1) holds the lists that the channelizer's known-issue list covers.
KNOWN_OPTIONS = $(if $(TOP_LISTS),--known $(TESTS)/known_issues.list) \
  $(if $(strip $(1)),--known $(CHAN_TESTS)/known_issues.list)
VERILATOR_BUILD_TIMEOUT ?= 3600
# The long robust runs take several times longer in Verilator than in the simulator
VERILATOR_TEST_TIMEOUT ?= 900
TOP_BENCH = top,$(TB_TOP),$(TB_FILES),$(subst $(space),$(comma),$(strip $(TOP_LISTS)))
CHAN_BENCH = chan,$(CHAN_TB_TOP),$(CHAN_TB_FILES),$(subst $(space),$(comma),$(strip $(CHAN_LISTS)))
BENCHES = $(if $(TOP_LISTS),--bench $(TOP_BENCH)) $(if $(CHAN_LISTS),--bench $(CHAN_BENCH))
# The chained bench runs in the simulator half only. Its Verilator build would hold Elbeuf-TIADC's
# whole bench and the channelizer's as well, a third build larger than either, and make coverage
# reads only the data of Elbeuf-TIADC's own bench.
CHAIN_BENCH = chain,$(CHAIN_TB_TOP),$(CHAIN_TB_FILES),$(subst $(space),$(comma),$(strip $(CHAIN_LISTS)))
SIM_BENCHES = $(BENCHES) $(if $(CHAIN_LISTS),--bench $(CHAIN_BENCH))
TEST_SIM_DIR := $(BUILD)/test/sim
TEST_VERILATOR_DIR := $(BUILD)/test/verilator

.PHONY: test-sim test-verilator

test: test-sim test-verilator
	@$(RUN_TESTS) summary $(TEST_SIM_DIR) $(TEST_VERILATOR_DIR)

test-sim:
	@$(RUN_TESTS) run --out $(TEST_SIM_DIR) --simulator sim $(TEST_OPTIONS) \
	  $(call KNOWN_OPTIONS,$(CHAN_LISTS) $(CHAIN_LISTS)) $(SIM_TEST_OPTIONS) $(SIM_BENCHES) \
	  --run-cmd '$(SIM_TEST_RUN)' --fail-re '$(SIM_FAIL_RE)' || true

test-verilator:
	@$(RUN_TESTS) run --out $(TEST_VERILATOR_DIR) --simulator verilator $(TEST_OPTIONS) \
	  $(call KNOWN_OPTIONS,$(CHAN_LISTS)) --timeout $(VERILATOR_TEST_TIMEOUT) \
	  $(BENCHES) --build-timeout $(VERILATOR_BUILD_TIMEOUT) --build-cmd '$(VERILATOR_TEST_BUILD)' --run-cmd '$(VERILATOR_TEST_RUN)' \
	  --fail-re '$(VERILATOR_FAIL_RE)' || true

# Line and branch coverage of the RTL and the cover points of rtl/checkers/elb_cover_chk.sv,
# from the data of the last Verilator half of make test (run here first if there is none). The
# data files of Elbeuf-TIADC's bench (top-*) are merged and annotated, and dv/coverage_summary.py checks the figures against the
# tool's own summary and fails under COVERAGE_MIN percent or on a cover point never hit.
COV_DIR := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVER_CHECKER := rtl/checkers/elb_cover_chk.sv

coverage:
	@test -f $(TEST_VERILATOR_DIR)/results.tsv || $(MAKE) --no-print-directory test-verilator
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	verilator_coverage --write $(COV_DIR)/merged.dat $(TEST_VERILATOR_DIR)/top-*/*.dat
	verilator_coverage --annotate $(COV_DIR)/annotate $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log
	verilator_coverage --report summary $(COV_DIR)/merged.dat > $(COV_DIR)/report.txt
	python3 dv/coverage_summary.py $(COV_DIR)/merged.dat --rtl rtl/elb_tiadc_gos.f,rtl/elb_tiadc_go.f \
	  --report $(COV_DIR)/report.txt --run $(TEST_VERILATOR_DIR) \
	  --min $(COVERAGE_MIN) --cover $(COVER_CHECKER) | tee $(COV_DIR)/summary.txt

# Synthesis of each variant with area, cells, slack per clock and the TMR flop count. The netlist
# is made again only when the RTL, the constraints or the synthesis settings are newer, so the
# layout, gate-level and equivalence targets reuse it.
SYN_INPUTS := $(wildcard rtl/*.sv rtl/*.f) $(SYN_SDC) syn/synth.mk syn/tmr_count.py tools/synth.tcl tools/tools.mk

synth: $(VARIANTS:%=synth-%)

synth-%: $(BUILD)/synth/%/tmr.txt $(BUILD)/synth/%/corners.txt
	@cat $(BUILD)/synth/$*/tmr.txt $(BUILD)/synth/$*/report.txt $(BUILD)/synth/$*/corners.txt

# Synthesis of variant $(1) into folder $(2), with the inner stages in folder $(3) and the nets of
# $(4) kept by name, if given
SYN_VARIANT = SYN_TOP=elb_tiadc_$(1) SYN_FILELIST=rtl/elb_tiadc_$(1).f SYN_OUT=$(2) \
  SYN_LIBS="$(SYN_STDCELL_LIB) $(SYN_MACRO_LIBS)" SYN_TECH_LEF=$(SYN_TECH_LEF) SYN_LEFS="$(SYN_LEFS)" \
  SYN_SDC=$(SYN_SDC) SYN_CLOCKS="$(SYN_CLOCKS)" SYN_RESETS="$(SYN_RESETS)" SYN_THREADS=$(SYN_THREADS) \
  SYN_KEEP_NETS="$(4)" SYN_STAGES=$(3) $(SYN_RUN) > $(2)/synth.log 2>&1 || { tail -20 $(2)/synth.log; exit 1; }

.PRECIOUS: $(BUILD)/synth/%/tmr.txt $(BUILD)/synth/%/corners.txt

# A netlist equal to the one before keeps its time stamp, so the layout is not run again for it
$(BUILD)/synth/%/tmr.txt: $(SYN_INPUTS)
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@rm -f $@ && mkdir -p $(@D)
	@if [ -f $(@D)/elb_tiadc_$*.v ]; then cp -p $(@D)/elb_tiadc_$*.v $(@D)/previous.v; fi
	$(call SYN_VARIANT,$*,$(@D))
	@if grep -E '$(SYN_SDC_FAIL_RE)' $(@D)/synth.log; then echo "synth-$*: an SDC line was not applied"; exit 1; fi
	@if cmp -s $(@D)/previous.v $(@D)/elb_tiadc_$*.v; then touch -r $(@D)/previous.v $(@D)/elb_tiadc_$*.v; \
	  echo "synth-$*: netlist unchanged"; fi; rm -f $(@D)/previous.v
	python3 syn/tmr_count.py $(@D)/elb_tiadc_$*.v --top elb_tiadc_$* > $@.tmp
	mv $@.tmp $@

# Worst setup and hold slack at both corners before layout, with ideal clocks. Setup uses the wire
# estimate of synthesis, hold no wires at all, so both are only indicative and the layout decides.
TIMING_VARIANT = TIMING_TOP=elb_tiadc_$* TIMING_NETLIST=$(@D)/elb_tiadc_$*.v TIMING_SDC=$(SYN_SDC) \
  SYN_TECH_LEF=$(SYN_TECH_LEF) SYN_LEFS="$(SYN_LEFS)" SYN_CLOCKS="$(SYN_CLOCKS)" TIMING_REPORT=$@.tmp

$(BUILD)/synth/%/corners.txt: $(BUILD)/synth/%/tmr.txt syn/hold_corners.tcl tools/setup_corner.tcl
	@rm -f $@ $@.tmp
	$(TIMING_VARIANT) TIMING_CORNER=slow TIMING_LIBS="$(TIMING_SLOW_LIBS)" $(SETUP_CORNER_RUN) \
	  > $(@D)/setup_slow.log 2>&1 || { tail -20 $(@D)/setup_slow.log; exit 1; }
	$(TIMING_VARIANT) TIMING_CORNER=fast TIMING_LIBS="$(TIMING_FAST_LIBS)" $(SETUP_CORNER_RUN) \
	  > $(@D)/setup_fast.log 2>&1 || { tail -20 $(@D)/setup_fast.log; exit 1; }
	$(TIMING_VARIANT) TIMING_SLOW_LIBS="$(TIMING_SLOW_LIBS)" TIMING_FAST_LIBS="$(TIMING_FAST_LIBS)" \
	  $(HOLD_CORNERS_RUN) > $(@D)/hold.log 2>&1 || { tail -20 $(@D)/hold.log; exit 1; }
	@if grep -E '$(SYN_SDC_FAIL_RE)' $(@D)/setup_slow.log $(@D)/setup_fast.log; then \
	  echo "synth-$*: an SDC line was not applied in the corner timing"; exit 1; fi
	@test $$(grep -c ' worst slack ' $@.tmp) = 12 || { echo "$@: expected 12 slack lines"; cat $@.tmp; exit 1; }
	mv $@.tmp $@

# Synthesis of the channelizer (make synth-chan), with the settings of make synth and its own top,
# file list, constraints and clock, then the same TMR count and timing at both corners
CHAN_SYN_INPUTS := $(wildcard rtl/*.sv rtl/chan/*.sv rtl/chan/*.f) $(CHAN_SDC) syn/synth.mk syn/chan/synth.mk \
  syn/tmr_count.py tools/synth.tcl tools/tools.mk
CHAN_SYN_DIR := $(BUILD)/synth/chan

synth-chan: $(CHAN_SYN_DIR)/tmr.txt $(CHAN_SYN_DIR)/corners.txt
	@cat $(CHAN_SYN_DIR)/tmr.txt $(CHAN_SYN_DIR)/report.txt $(CHAN_SYN_DIR)/corners.txt

$(CHAN_SYN_DIR)/tmr.txt: $(CHAN_SYN_INPUTS)
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@rm -f $@ && mkdir -p $(@D)
	SYN_TOP=$(CHAN_TOP) SYN_FILELIST=$(CHAN_FILELIST) SYN_OUT=$(@D) \
	  SYN_LIBS="$(SYN_STDCELL_LIB) $(SYN_MACRO_LIBS)" SYN_TECH_LEF=$(SYN_TECH_LEF) SYN_LEFS="$(SYN_LEFS)" \
	  SYN_SDC=$(CHAN_SDC) SYN_CLOCKS="$(CHAN_CLOCKS)" SYN_RESETS="$(CHAN_RESETS)" SYN_THREADS=$(SYN_THREADS) \
	  SYN_KEEP_NETS= SYN_STAGES= $(SYN_RUN) > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }
	python3 syn/tmr_count.py $(@D)/$(CHAN_TOP).v --top $(CHAN_TOP) > $@.tmp
	mv $@.tmp $@

CHAN_TIMING = TIMING_TOP=$(CHAN_TOP) TIMING_NETLIST=$(@D)/$(CHAN_TOP).v TIMING_SDC=$(CHAN_SDC) \
  SYN_TECH_LEF=$(SYN_TECH_LEF) SYN_LEFS="$(SYN_LEFS)" SYN_CLOCKS="$(CHAN_CLOCKS)" TIMING_REPORT=$@.tmp

$(CHAN_SYN_DIR)/corners.txt: $(CHAN_SYN_DIR)/tmr.txt syn/hold_corners.tcl tools/setup_corner.tcl
	@rm -f $@ $@.tmp
	$(CHAN_TIMING) TIMING_CORNER=slow TIMING_LIBS="$(TIMING_SLOW_LIBS)" $(SETUP_CORNER_RUN) \
	  > $(@D)/setup_slow.log 2>&1 || { tail -20 $(@D)/setup_slow.log; exit 1; }
	$(CHAN_TIMING) TIMING_CORNER=fast TIMING_LIBS="$(TIMING_FAST_LIBS)" $(SETUP_CORNER_RUN) \
	  > $(@D)/setup_fast.log 2>&1 || { tail -20 $(@D)/setup_fast.log; exit 1; }
	$(CHAN_TIMING) TIMING_SLOW_LIBS="$(TIMING_SLOW_LIBS)" TIMING_FAST_LIBS="$(TIMING_FAST_LIBS)" \
	  $(HOLD_CORNERS_RUN) > $(@D)/hold.log 2>&1 || { tail -20 $(@D)/hold.log; exit 1; }
	@test $$(grep -c ' worst slack ' $@.tmp) = 4 || { echo "$@: expected 4 slack lines"; cat $@.tmp; exit 1; }
	mv $@.tmp $@

# Layout of each variant by the router under the OpenROAD flow (syn/pnr/), then its checks: every
# net routed, no router DRC violation, no negative setup or hold slack at either corner. Not in CI.
pnr: $(VARIANTS:%=pnr-%)

# The flow copies the netlist and the SDC again on every call, which would start the layout over,
# so while both equal the copies in its results folder their copies are marked old (-o).
PNR_RESULTS = $(BUILD)/pnr/$*/results/ihp-sg13g2/elb_tiadc_$*/base

pnr-%: $(BUILD)/synth/%/tmr.txt
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/pnr/$*
	keep=""; if cmp -s $(BUILD)/synth/$*/elb_tiadc_$*.v $(PNR_RESULTS)/1_2_yosys.v \
	  && cmp -s $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc; then \
	  keep="-o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc"; fi; \
	$(PNR_RUN) $$keep WORK_HOME=$(abspath $(BUILD)/pnr/$*) PNR_VARIANT=$* \
	  PNR_NETLIST=$(abspath $(BUILD)/synth/$*/elb_tiadc_$*.v) finish > $(BUILD)/pnr/$*/flow.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/$*/flow.log; exit 1; }
	rm -f $(BUILD)/pnr/$*/reports/ihp-sg13g2/elb_tiadc_$*/base/pnr_check.txt
	$(PNR_RUN) -o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc \
	  WORK_HOME=$(abspath $(BUILD)/pnr/$*) PNR_VARIANT=$* \
	  PNR_NETLIST=$(abspath $(BUILD)/synth/$*/elb_tiadc_$*.v) run RUN_SCRIPT=$(abspath syn/pnr/check.tcl) \
	  RUN_LOG_NAME_STEM=pnr_check > $(BUILD)/pnr/$*/check.log 2>&1 || true
	@cat $(BUILD)/pnr/$*/reports/ihp-sg13g2/elb_tiadc_$*/base/pnr_check.txt
	@tail -1 $(BUILD)/pnr/$*/reports/ihp-sg13g2/elb_tiadc_$*/base/pnr_check.txt | grep -qx 'pnr check: pass'

# Sign-off DRC of each variant's routed layout with the kit's KLayout deck, not in CI. The density
# rules are left out because the flow adds no metal fill. Only a run that ends clean passes. We run
# one job, because with more each rule table reads and derives the whole layout again.
DRC_JOBS ?= 1
DRC_OPTIONS ?= --no_density
DRC_DECK = $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech/drc/run_drc.py

drc: $(VARIANTS:%=drc-%)

drc-%:
	@test -f $(PNR_RESULTS)/6_final.gds || { echo "drc-$*: no routed layout, run make pnr-$* first"; exit 1; }
	@rm -rf $(BUILD)/drc/$* && mkdir -p $(BUILD)/drc/$*
	python3 $(DRC_DECK) --path=$(abspath $(PNR_RESULTS))/6_final.gds --topcell=elb_tiadc_$* \
	  --run_dir=$(abspath $(BUILD)/drc/$*) --mp=$(DRC_JOBS) $(DRC_OPTIONS) > $(BUILD)/drc/$*/drc.log 2>&1 \
	  || { grep -E 'ERROR|Violated' $(BUILD)/drc/$*/drc.log; echo "drc-$*: not clean"; exit 1; }
	@grep -q 'No DRC violations detected' $(BUILD)/drc/$*/drc.log || { echo "drc-$*: no verdict in drc.log"; exit 1; }
	@echo "drc-$*: clean"

# Gate-level simulation of each variant's synthesized netlist, not in CI: one top-level test
# (GLS_TEST, GLS_SEED) with the kit's cell models and no timing, from unknown values. Synthesis
# runs with the settings of make synth and the bench's probe nets kept by name (GLS_KEEP_NETS).
# The shell in dv/gls/ takes the shipped top's name and checks that every control output is known
# from the resets' assertion to the end of the run. The RTL units and the bound checkers are left
# out.
GLS_TEST ?= stream_random_ready
GLS_SEED ?= 201
GLS_VARIANT_go := 0
GLS_VARIANT_gos := 1

gls: $(VARIANTS:%=gls-%)

gls-%:
	@rm -rf $(BUILD)/gls/$* && mkdir -p $(BUILD)/gls/$*/syn
	$(call SYN_VARIANT,$*,$(BUILD)/gls/$*/syn,,$(GLS_KEEP_NETS))
	sed -E 's/^module[[:space:]]+elb_tiadc_$*[[:space:]]*\(/module elb_gls_gates(/' $(BUILD)/gls/$*/syn/elb_tiadc_$*.v \
	  > $(BUILD)/gls/$*/gates.v
	@grep -q '^module elb_gls_gates(' $(BUILD)/gls/$*/gates.v || { echo "gls: no top elb_tiadc_$* in the netlist"; exit 1; }
	$(call GLS_RUN,$(BUILD)/gls/$*/gates.v,elb_tiadc_$*,$(GLS_VARIANT_$*),$(GLS_TEST),$(GLS_SEED)) \
	  > $(BUILD)/gls/$*/sim.log 2>&1 || { tail -30 $(BUILD)/gls/$*/sim.log; exit 1; }
	@! grep -E '$(SIM_FAIL_RE)' $(BUILD)/gls/$*/sim.log
	@grep -E '^gls x-check: ' $(BUILD)/gls/$*/sim.log
	@grep -qx 'TEST PASSED' $(BUILD)/gls/$*/sim.log && grep -qx 'gls x-check: passed' $(BUILD)/gls/$*/sim.log
	@echo "gls-$*: $(GLS_TEST) seed $(GLS_SEED) passed on the netlist, control outputs known from reset on"

# Equivalence of each variant's netlist and its RTL, not in CI. Synthesis runs again in the proof's
# own folder with its inner stages kept as hints, and its netlist must be the one of make synth;
# EQ_NETLIST=routed takes the routed netlist of make pnr (from the same BUILD) in place of the
# synthesized one. Only a proof passes.
EQ_NETLIST ?= synth
EQ_BUDGET_S ?= 3600
EQ_DIR = $(BUILD)/equiv/$*-$(EQ_NETLIST)
EQ_NETLIST_synth = $(BUILD)/synth/$*/elb_tiadc_$*.v
EQ_NETLIST_routed = $(BUILD)/pnr/$*/results/ihp-sg13g2/elb_tiadc_$*/base/6_final.v

equiv: $(VARIANTS:%=equiv-%)

equiv-%: $(BUILD)/synth/%/tmr.txt
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in $(EQ_DIR)/syn
	$(call SYN_VARIANT,$*,$(EQ_DIR)/syn,$(EQ_DIR)/in/st)
	cmp $(EQ_DIR)/syn/elb_tiadc_$*.v $(EQ_NETLIST_synth) \
	  || { echo "equiv: synthesis with stages gave another netlist than make synth"; exit 1; }
	@test -f $(EQ_NETLIST_$(EQ_NETLIST)) || { echo "equiv: no netlist $(EQ_NETLIST_$(EQ_NETLIST))"; exit 1; }
	cp $(EQ_NETLIST_$(EQ_NETLIST)) $(EQ_DIR)/in/net.v
	$(call EQ_REF,elb_tiadc_$*,rtl/elb_tiadc_$*.f,$(EQ_DIR)/in/ref.v) > $(EQ_DIR)/ref.log 2>&1 \
	  || { tail -20 $(EQ_DIR)/ref.log; exit 1; }
	@! grep -E '$(EQ_REF_FAIL_RE)' $(EQ_DIR)/in/ref.v.findings
	sed -e "s|@TOP@|elb_tiadc_$*|" \
	  -e "s|@LIBS@|$(subst $(space),$(comma) ,$(patsubst %,'%',$(SYN_STDCELL_LIB) $(SYN_MACRO_LIBS)))|" \
	  -e "s|@CLOCKS@|$(subst $(space),$(comma) ,$(patsubst %,'%',$(SYN_CLOCKS)))|" \
	  -e "s|@HINTS@|'in/st'|" -e "s|@BUDGET@|$(EQ_BUDGET_S)|" $(EQ_JOB_TEMPLATE) > $(EQ_DIR)/job.yaml
	cd "$$(realpath $(EQ_DIR))" && status=0 && { time $(EQ_RUN) > run.log 2>&1; } 2> time.txt || status=$$?; \
	  tail -3 run.log; cat time.txt; \
	  if [ $$status = 0 ]; then echo "equiv-$*: $(EQ_NETLIST) netlist equal to the RTL"; \
	  else echo "equiv-$*: $(EQ_NETLIST) netlist not proved (exit $$status)"; exit 1; fi

# One mutant of dv/mutants/mutants.tsv, applied to a copy of rtl/ and dv/ and run against its test.
# The copy must build as every shipped top, Elbeuf-TIADC's variants and the channelizer.
mutant:
	@test -n "$(ID)" || { echo "usage: make mutant ID=<id>"; exit 2; }
	@python3 dv/mutants/mutants.py apply $(ID) $(BUILD)/mutants/$(ID)
	@cd $(BUILD)/mutants/$(ID) && for v in $(VARIANTS); do \
	  slang -q -f rtl/elb_tiadc_$$v.f $(MACRO_MODELS) --top elb_tiadc_$$v || { echo "$(ID) does not build"; exit 3; }; done; \
	  slang -q -f $(CHAN_FILELIST) $(MACRO_MODELS) --top $(CHAN_TOP) || { echo "$(ID) does not build"; exit 3; }
	@if [ -f $(BUILD)/mutants/$(ID)/equiv.txt ]; then $(MAKE) --no-print-directory mutant-equiv ID=$(ID); exit $$?; fi; \
	cd $(BUILD)/mutants/$(ID) && status=0 && python3 $(CURDIR)/dv/run_tests.py run --out result --jobs 1 \
	  --timeout $(TEST_TIMEOUT) $(SIM_TEST_OPTIONS) --bench "$$(cat bench.txt)" \
	  --run-cmd '$(SIM_TEST_RUN)' --fail-re '$(SIM_FAIL_RE)' || status=$$?; \
	  if [ $$status = 1 ]; then echo "$(ID) killed"; \
	  elif [ $$status = 0 ]; then echo "$(ID) survived"; exit 1; else exit $$status; fi

# A row that no test can kill: eqy proves the unit equal with and without the fault. A row whose
# test reads 'equiv <unit> whole <variant>...' is proved in one piece by Yosys's equiv passes
# instead, once per variant named, because eqy's partitioning of that unit does not finish.
EQUIV_FILES = $(shell grep -v '^//' rtl/elb_tiadc_gos.f) $(MACRO_MODELS)
EQUIV_SOURCES = sed -e "s|@TOP@|$$unit|g" -e "s|@GOLD@|$(addprefix $(CURDIR)/,$(EQUIV_FILES))|" \
  -e "s|@GATE@|$(addprefix $(abspath $(BUILD)/mutants/$(ID))/,$(EQUIV_FILES))|"

mutant-equiv:
	@rm -rf $(BUILD)/mutants/$(ID)/eqy && mkdir -p $(BUILD)/mutants/$(ID)/eqy
	@read -r unit method variants < $(BUILD)/mutants/$(ID)/equiv.txt; cd $(BUILD)/mutants/$(ID)/eqy; \
	if [ "$$method" = whole ]; then \
	  [ -n "$$variants" ] || { echo "$(ID): no variant named for the whole-unit proof"; exit 1; }; \
	  for variant in $$variants; do \
	    $(EQUIV_SOURCES) -e "s|@PARAMS@|-G VARIANT=elb_pkg::VARIANT_$${variant^^}|" \
	      $(CURDIR)/dv/mutants/equiv_whole.ys.in > whole-$$variant.ys; \
	    status=0; yosys -q -l whole-$$variant.log whole-$$variant.ys > /dev/null 2>&1 || status=$$?; \
	    if [ $$status = 0 ] && grep -Eq 'Of those cells [0-9]+ are proven and 0 are unproven' whole-$$variant.log; then \
	      echo "$(ID) $$variant: $$(grep -E 'Of those cells' whole-$$variant.log | tail -1 | sed 's/^ *//')"; \
	    else echo "$(ID) not proved equivalent in $$variant (exit $$status)"; tail -5 whole-$$variant.log; exit 1; fi; \
	  done; echo "$(ID) proved equivalent"; \
	else \
	  [ -z "$$method" ] || { echo "$(ID): unknown proof method '$$method'"; exit 1; }; \
	  $(EQUIV_SOURCES) $(CURDIR)/dv/mutants/equiv.eqy.in > job.eqy; \
	  status=0; eqy -j $(EQUIV_JOBS) -f job.eqy > eqy.log 2>&1 || status=$$?; \
	  if [ $$status = 0 ] && grep -q 'DONE (PASS' eqy.log; then echo "$(ID) proved equivalent"; \
	  else echo "$(ID) not proved equivalent (exit $$status)"; tail -5 eqy.log; exit 1; fi; \
	fi

# Every row of the mutant table that is not waived must be killed by its test (make mutants, in
# CI) or proved equivalent (make mutant-proofs, outside CI, because the proofs take minutes each)
mutants mutant-proofs:
	@mkdir -p $(BUILD)/mutants
	@python3 dv/mutants/mutants.py list $(if $(filter mutant-proofs,$@),--proofs) | xargs -P $(JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory mutant ID={} > $(BUILD)/mutants/{}.log 2>&1; \
	   echo "{} $$? $$(grep -c "proved equivalent" $(BUILD)/mutants/{}.log)"' \
	  | sort > $(BUILD)/mutants/summary-$@.txt
	@awk '$$2 == 0 && $$3 == 0 { killed++ } $$2 == 0 && $$3 > 0 { proved++ } \
	  $$2 != 0 { print "mutant " $$1 " not killed, see $(BUILD)/mutants/" $$1 ".log"; bad++ } \
	  END { print killed + 0 " mutants killed, " proved + 0 " proved equivalent, " bad + 0 " not killed"; \
	  exit bad > 0 || killed + proved == 0 }' $(BUILD)/mutants/summary-$@.txt

# CI: lint, elab, both halves of the tests, the channelizer's unit bench and floating-point
# measurements, coverage, mutants and formal. Two chains run side by
# side: the Verilator builds and runs, then coverage, on one, and the simulator's steps on the
# other. Each step's log goes to build/ci/, and the logs and the wall time of every step are
# printed at the end. Any failed step fails CI.
CI_DIR := $(BUILD)/ci
CI_STEPS := lint elab test-sim chan-unit chan-float test-verilator test coverage mutants formal

define ci_step
start=$$(date +%s); status=0; \
$(MAKE) --no-print-directory $(1) > $(CI_DIR)/$(1).log 2>&1 || status=$$?; \
echo "$(1) $$status $$start $$(date +%s)" > $(CI_DIR)/$(1).time
endef

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	@begin=$$(date +%s); \
	{ $(call ci_step,test-verilator); $(call ci_step,coverage); } & \
	{ $(call ci_step,lint); $(call ci_step,elab); $(call ci_step,test-sim); \
	  $(call ci_step,chan-unit); $(call ci_step,chan-float); $(call ci_step,mutants); $(call ci_step,formal); } & \
	wait; \
	start=$$(date +%s); status=0; \
	$(RUN_TESTS) summary $(TEST_SIM_DIR) $(TEST_VERILATOR_DIR) > $(CI_DIR)/test.log 2>&1 || status=$$?; \
	echo "test $$status $$start $$(date +%s)" > $(CI_DIR)/test.time; \
	for half in test-sim test-verilator; do \
	  dir=$(BUILD)/test/$${half#test-}; status=0; \
	  $(RUN_TESTS) summary $$dir > /dev/null 2>&1 || status=$$?; \
	  read -r name old first last < $(CI_DIR)/$$half.time; echo "$$name $$status $$first $$last" > $(CI_DIR)/$$half.time; \
	done; \
	for step in $(CI_STEPS); do \
	  [ -f $(CI_DIR)/$$step.time ] || echo "$$step 1 0 0" > $(CI_DIR)/$$step.time; \
	  echo "==== $$step"; cat $(CI_DIR)/$$step.log 2> /dev/null || echo "no log"; \
	done; \
	echo; printf '%-16s %-8s %8s\n' step result wall; \
	for step in $(CI_STEPS); do \
	  read -r name status first last < $(CI_DIR)/$$step.time; seconds=$$((last - first)); \
	  if [ "$$status" = 0 ]; then result=passed; else result=FAILED; fi; \
	  printf '%-16s %-8s %5d:%02d\n' $$step $$result $$((seconds / 60)) $$((seconds % 60)); \
	done | tee $(CI_DIR)/times.txt; \
	total=$$(( $$(date +%s) - begin )); \
	printf '%-16s %-8s %5d:%02d\n' total "" $$((total / 60)) $$((total % 60)) | tee -a $(CI_DIR)/times.txt; \
	grep -q FAILED $(CI_DIR)/times.txt && exit 1 || exit 0

# The formal target comes from formal/formal.mk. Without that file CI must fail, not pass.
-include formal/formal.mk

ifeq ($(wildcard formal/formal.mk),)
formal:
	@echo "formal: formal/formal.mk is missing, so no proof ran"; exit 1
endif

tools-check:
	@for tool in $(SIMULATOR) $(SYNTHESIS) $(LAYOUT) $(EQUIVALENCE) verilator verilator_coverage slang python3; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@$(TOOL_VERSIONS); verilator --version; slang --version

FORCE:

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/coverage $(BUILD)/synth $(BUILD)/pnr $(BUILD)/gls $(BUILD)/equiv
