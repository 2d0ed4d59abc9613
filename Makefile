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
UNITS ?= dv/unit
TOP_LISTS := $(filter-out %/known_issues.list,$(sort $(wildcard $(TESTS)/*.list)))

empty :=
space := $(empty) $(empty)
comma := ,

include tools/tools.mk
include syn/synth.mk
include dv/perf.mk

RUN_TESTS := python3 dv/run_tests.py

.PHONY: ci lint elab test coverage synth pnr gls equiv mutant mutant-equiv mutants mutant-proofs tools-check clean

# Lint: Verilator and slang on each shipped top, waivers in rtl/lint/, then the testbench for errors
LINT_LOGS := $(foreach v,$(VARIANTS),$(BUILD)/lint/verilator-$(v).log $(BUILD)/lint/slang-$(v).log) \
             $(BUILD)/lint/slang-tb.log

lint: $(LINT_LOGS)
	@echo "lint passed: $(notdir $^)"

$(BUILD)/lint/verilator-%.log: FORCE
	@mkdir -p $(@D)
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f rtl/elb_tiadc_$*.f $(MACRO_MODELS) \
	  --top-module elb_tiadc_$* > $@ 2>&1 || { cat $@; exit 1; }

$(BUILD)/lint/slang-%.log: FORCE
	@mkdir -p $(@D)
	slang -f rtl/lint/slang.f -Werror -f rtl/elb_tiadc_$*.f $(MACRO_MODELS) \
	  --top elb_tiadc_$* > $@ 2>&1 || { cat $@; exit 1; }

$(BUILD)/lint/slang-tb.log: FORCE
	@mkdir -p $(@D)
	slang --timescale 1ns/1ps -f $(TB_FILES) --top $(TB_TOP) > $@ 2>&1 || { cat $@; exit 1; }

# Elaboration by synthesis with the chip rules
ELAB_LOGS := $(VARIANTS:%=$(BUILD)/elab/%.log)

elab: $(ELAB_LOGS)
	@echo "elab passed: $(notdir $^)"

$(BUILD)/elab/%.log: FORCE
	@mkdir -p $(@D)
	$(ELAB_RUN) --top elb_tiadc_$* -f rtl/elb_tiadc_$*.f > $@ 2>&1 || { cat $@; exit 1; }
	@if grep -E '$(ELAB_FAIL_RE)' $@; then exit 1; fi

# Tests: the simulator runs the top-level and unit lists, Verilator runs the top-level lists again
# from a random initial state
VERILATOR_BUILD = verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -j $(VERILATOR_JOBS) \
  -GVARIANT={variant} -f {files} --top-module {top} -Mdir {build}/obj -o sim
VERILATOR_RUN = {build}/obj/sim +verilator+seed+{seed} +verilator+rand+reset+2 +verilator+error+limit+1000 {plusargs}
VERILATOR_FAIL_RE = %(Error|Fatal)
TEST_OPTIONS = --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --known $(TESTS)/known_issues.list

test:
	@$(RUN_TESTS) run --out $(BUILD)/test/sim $(TEST_OPTIONS) $(SIM_TEST_OPTIONS) \
	  --bench top,$(TB_TOP),$(TB_FILES),$(subst $(space),$(comma),$(strip $(TOP_LISTS))) \
	  --units $(UNITS) --run-cmd '$(SIM_TEST_RUN)' --fail-re '$(SIM_FAIL_RE)' || true
	@$(RUN_TESTS) run --out $(BUILD)/test/verilator $(TEST_OPTIONS) \
	  --bench top,$(TB_TOP),$(TB_FILES),$(subst $(space),$(comma),$(strip $(TOP_LISTS))) \
	  --build-cmd '$(VERILATOR_BUILD)' --run-cmd '$(VERILATOR_RUN)' --fail-re '$(VERILATOR_FAIL_RE)' || true
	@$(RUN_TESTS) summary $(BUILD)/test/sim $(BUILD)/test/verilator

# Line and branch coverage of the RTL under Verilator, not in CI yet: every top-level test runs with
# coverage on (dv/coverage.vlt leaves out the testbench, the macro model and the checkers), the data
# files are merged and annotated, and dv/coverage_summary.py writes the figures per RTL file.
COV_DIR := $(BUILD)/coverage
COVERAGE_BUILD = $(VERILATOR_BUILD) --coverage-line dv/coverage.vlt
COVERAGE_RUN = $(VERILATOR_RUN) +verilator+coverage+file+{build}/cov-{seed}-$$$$.dat

coverage:
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@$(RUN_TESTS) run --out $(COV_DIR)/run $(TEST_OPTIONS) \
	  --bench top,$(TB_TOP),$(TB_FILES),$(subst $(space),$(comma),$(strip $(TOP_LISTS))) \
	  --build-cmd '$(COVERAGE_BUILD)' --run-cmd '$(COVERAGE_RUN)' --fail-re '$(VERILATOR_FAIL_RE)' || true
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/run/*/cov-*.dat
	verilator_coverage --annotate $(COV_DIR)/annotate $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log
	verilator_coverage --report summary $(COV_DIR)/merged.dat > $(COV_DIR)/report.txt
	python3 dv/coverage_summary.py $(COV_DIR)/merged.dat --rtl rtl/elb_tiadc_gos.f,rtl/elb_tiadc_go.f \
	  --report $(COV_DIR)/report.txt --run $(COV_DIR)/run --vlt dv/coverage.vlt | tee $(COV_DIR)/summary.txt
	@$(RUN_TESTS) summary $(COV_DIR)/run

# Synthesis of each variant with area, cells, slack per clock and the TMR flop count. The netlist
# is made again only when the RTL, the constraints or the synthesis settings are newer, so the
# layout, gate-level and equivalence targets reuse it.
SYN_INPUTS := $(wildcard rtl/*.sv rtl/*.f) $(SYN_SDC) syn/synth.mk syn/tmr_count.py tools/synth.tcl tools/tools.mk

synth: $(VARIANTS:%=synth-%)

synth-%: $(BUILD)/synth/%/tmr.txt
	@cat $(BUILD)/synth/$*/tmr.txt $(BUILD)/synth/$*/report.txt

# Synthesis of variant $(1) into folder $(2), with the inner stages in folder $(3) and the nets of
# $(4) kept by name, if given
SYN_VARIANT = SYN_TOP=elb_tiadc_$(1) SYN_FILELIST=rtl/elb_tiadc_$(1).f SYN_OUT=$(2) \
  SYN_LIBS="$(SYN_STDCELL_LIB) $(SYN_MACRO_LIBS)" SYN_TECH_LEF=$(SYN_TECH_LEF) SYN_LEFS="$(SYN_LEFS)" \
  SYN_SDC=$(SYN_SDC) SYN_CLOCKS="$(SYN_CLOCKS)" SYN_RESETS="$(SYN_RESETS)" SYN_THREADS=$(SYN_THREADS) \
  SYN_KEEP_NETS="$(4)" SYN_STAGES=$(3) $(SYN_RUN) > $(2)/synth.log 2>&1 || { tail -20 $(2)/synth.log; exit 1; }

.PRECIOUS: $(BUILD)/synth/%/tmr.txt

# A netlist equal to the one before keeps its time stamp, so the layout is not run again for it
$(BUILD)/synth/%/tmr.txt: $(SYN_INPUTS)
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@rm -f $@ && mkdir -p $(@D)
	@if [ -f $(@D)/elb_tiadc_$*.v ]; then cp -p $(@D)/elb_tiadc_$*.v $(@D)/previous.v; fi
	$(call SYN_VARIANT,$*,$(@D))
	@if cmp -s $(@D)/previous.v $(@D)/elb_tiadc_$*.v; then touch -r $(@D)/previous.v $(@D)/elb_tiadc_$*.v; \
	  echo "synth-$*: netlist unchanged"; fi; rm -f $(@D)/previous.v
	python3 syn/tmr_count.py $(@D)/elb_tiadc_$*.v --top elb_tiadc_$* > $@.tmp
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

# One mutant of dv/mutants/mutants.tsv, applied to a copy of rtl/ and dv/ and run against its test
mutant:
	@test -n "$(ID)" || { echo "usage: make mutant ID=<id>"; exit 2; }
	@python3 dv/mutants/mutants.py apply $(ID) $(BUILD)/mutants/$(ID)
	@cd $(BUILD)/mutants/$(ID) && for v in $(VARIANTS); do \
	  slang -q -f rtl/elb_tiadc_$$v.f $(MACRO_MODELS) --top elb_tiadc_$$v || { echo "$(ID) does not build"; exit 3; }; done
	@if [ -f $(BUILD)/mutants/$(ID)/equiv.txt ]; then $(MAKE) --no-print-directory mutant-equiv ID=$(ID); exit $$?; fi; \
	cd $(BUILD)/mutants/$(ID) && status=0 && python3 $(CURDIR)/dv/run_tests.py run --out result --jobs 1 \
	  --timeout $(TEST_TIMEOUT) $(SIM_TEST_OPTIONS) --bench "$$(cat bench.txt)" \
	  --run-cmd '$(SIM_TEST_RUN)' --fail-re '$(SIM_FAIL_RE)' || status=$$?; \
	  if [ $$status = 1 ]; then echo "$(ID) killed"; \
	  elif [ $$status = 0 ]; then echo "$(ID) survived"; exit 1; else exit $$status; fi

# A row that no test can kill: eqy proves the unit equal with and without the fault
EQUIV_FILES = $(shell grep -v '^//' rtl/elb_tiadc_gos.f) $(MACRO_MODELS)

mutant-equiv:
	@rm -rf $(BUILD)/mutants/$(ID)/eqy && mkdir -p $(BUILD)/mutants/$(ID)/eqy
	@sed -e "s|@TOP@|$$(cat $(BUILD)/mutants/$(ID)/equiv.txt)|g" \
	  -e "s|@GOLD@|$(addprefix $(CURDIR)/,$(EQUIV_FILES))|" \
	  -e "s|@GATE@|$(addprefix $(abspath $(BUILD)/mutants/$(ID))/,$(EQUIV_FILES))|" \
	  dv/mutants/equiv.eqy.in > $(BUILD)/mutants/$(ID)/eqy/job.eqy
	@cd $(BUILD)/mutants/$(ID)/eqy && status=0 && eqy -j $(EQUIV_JOBS) -f job.eqy > eqy.log 2>&1 || status=$$?; \
	  if [ $$status = 0 ] && grep -q 'DONE (PASS' eqy.log; then echo "$(ID) proved equivalent"; \
	  else echo "$(ID) not proved equivalent (exit $$status)"; tail -5 eqy.log; exit 1; fi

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

# CI runs the checks and fails if any failed
ci:
	@status=0; for target in lint elab mutants test; do $(MAKE) -k --no-print-directory $$target || status=1; done; \
	  exit $$status

tools-check:
	@for tool in $(SIMULATOR) $(SYNTHESIS) $(LAYOUT) $(EQUIVALENCE) verilator slang python3; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@$(TOOL_VERSIONS); verilator --version; slang --version

FORCE:

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/coverage $(BUILD)/synth $(BUILD)/pnr $(BUILD)/gls $(BUILD)/equiv
