# Long runs of the convergence and spur targets, not in CI, each printing one line per seed with
# the figures and the wall time. Included by the Makefile after TOP_LISTS.

PERF_LIST := $(TESTS)/perf.list
PERF_OUT ?= $(BUILD)/perf
PERF_JOBS ?= 2
PERF_TIMEOUT ?= 21600
PERF_BUILD_TIMEOUT ?= 3600
PERF_ROW := '%-14s %-4s %5s %-8s %9s  %s\n'

# These runs take hours, so they stay out of the CI test lists
TOP_LISTS := $(filter-out $(PERF_LIST),$(TOP_LISTS))

# `make converge` runs the perf_converge tests of dv/tests/perf.list in the class testbench under
# Verilator
.PHONY: converge spurs

converge: PERF_TEST := perf_converge

converge:
	@mkdir -p $(PERF_OUT)/$@
	@grep -E '^$(PERF_TEST)[[:space:]]' $(PERF_LIST) > $(PERF_OUT)/$@/tests.list
	@$(RUN_TESTS) run --out $(PERF_OUT)/$@/run --jobs $(PERF_JOBS) --timeout $(PERF_TIMEOUT) \
	  --build-timeout $(PERF_BUILD_TIMEOUT) \
	  --bench top,$(TB_TOP),$(TB_FILES),$(PERF_OUT)/$@/tests.list \
	  --build-cmd '$(VERILATOR_BUILD)' --run-cmd '$(VERILATOR_RUN)' \
	  --fail-re '$(VERILATOR_FAIL_RE)' || status=$$?; \
	printf $(PERF_ROW) test variant seed result seconds figures; \
	tail -n +2 $(PERF_OUT)/$@/run/results.tsv | \
	tr '\t' '\037' | while IFS=$$'\037' read -r bench name variant seed simulator verdict known seconds reason log; do \
	  figures=$$(grep -h -E '^PERF lock samples:|^worst interleaving spur:' "$$log" 2>/dev/null | \
	    sed -e 's/^PERF lock samples: //' -e 's/^worst interleaving spur: //' | tr '\n' ' ') || true; \
	  printf $(PERF_ROW) "$$name" "$$variant" "$$seed" "$$verdict" "$$seconds" "$${figures:-$$reason}"; \
	done; \
	exit $${status:-0}

# `make spurs` runs the compiled top level of each variant in the C++ harness of dv/spur/, with no
# scoreboard (the other tests check bit-exactness). Each seed runs its loops for SPUR_SAMPLES
# samples with the tones detuned, and on the way, after SPUR_CHECKPOINT samples, and at the end
# holds them, puts the tones on bins and dumps SPUR_RECORDS records of 1,024 stream beats, which
# dv/model/spur.py measures on one record and on their coherent average. GOS is held to SPUR_LIMIT
# on the averaged figure at the end, and GO is only reported. One extra run per variant (seed
# floor) has no mismatch and no loops and gives the floor of both measurements. The harness is
# built once per variant and thread count.
SPUR_OUT ?= $(PERF_OUT)/spurs
SPUR_SAMPLES ?= 2^30
SPUR_CHECKPOINT ?= 2^28
SPUR_RECORDS ?= 16
SPUR_FLOOR_SAMPLES ?= 2^20
SPUR_VARIANTS ?= gos go
SPUR_SEEDS ?=
SPUR_SEEDS_gos = $(or $(SPUR_SEEDS),2)
SPUR_SEEDS_go = $(or $(SPUR_SEEDS),1)
SPUR_THREADS ?= 1
SPUR_JOBS ?= 4
SPUR_LIMIT ?= -66
SPUR_TIMEOUT ?= 21600
# Extra harness options for experiments, for example --write 0x190=0x00C48281 to run with another
# ALPHA_CFG; the figures of the specification are taken at the reset values
SPUR_HARNESS_ARGS ?=
SPUR_ROW := '%-7s %5s %-7s %7s %8s  %6s %6s %6s %6s  %6s %6s %6s %6s  %6s  %s\n'

SPUR_SOURCES := dv/spur/elb_spur_main.cpp dv/spur/elb_spur_conv.h sw/elb_tiadc_regs.h $(MACRO_MODELS) \
  rtl/elb_tiadc_gos.f rtl/elb_tiadc_go.f $(sort $(shell grep -hv '^//' rtl/elb_tiadc_gos.f rtl/elb_tiadc_go.f))
SPUR_HARNESS = $(SPUR_OUT)/$(1)-t$(SPUR_THREADS)/elb_spur
SPUR_RUNS = $(foreach v,$(SPUR_VARIANTS),$(foreach s,$(shell seq 1 $(SPUR_SEEDS_$(v))),$(v):$(s)))
SPUR_FLOORS = $(foreach v,$(SPUR_VARIANTS),$(v):floor)

$(SPUR_OUT)/%/elb_spur: $(SPUR_SOURCES)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(SIM_VERILATE) --cc --exe --build -O3 --threads $(SPUR_THREADS) -j $(VERILATOR_JOBS) \
	  --prefix Vdut --top-module elb_tiadc_$(firstword $(subst -t, ,$*)) \
	  -f rtl/elb_tiadc_$(firstword $(subst -t, ,$*)).f $(MACRO_MODELS) -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS "-O2 -DELB_SPUR_THREADS=$(SPUR_THREADS) -I$(abspath dv/spur) -I$(abspath sw)" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
	  -Mdir $(@D) -o elb_spur $(abspath dv/spur/elb_spur_main.cpp) > $(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

spurs: $(foreach v,$(SPUR_VARIANTS),$(call SPUR_HARNESS,$(v)))
	@rm -f $(SPUR_OUT)/*.row $(SPUR_OUT)/*.log $(SPUR_OUT)/dump-*.txt
	@start=$$(date +%s); \
	printf '%s\n' $(SPUR_FLOORS) $(SPUR_RUNS) | xargs -P $(SPUR_JOBS) -I{} sh -c 'run={}; \
	  variant=$${run%%:*}; seed=$${run#*:}; samples=$(SPUR_SAMPLES); checkpoint=$(SPUR_CHECKPOINT); \
	  if [ $$seed = floor ]; then samples=$(SPUR_FLOOR_SAMPLES); checkpoint=0; fi; \
	  bash dv/spur/spur_seed.sh $(SPUR_OUT)/$$variant-t$(SPUR_THREADS)/elb_spur $$variant $$seed \
	    $$samples $$checkpoint $(SPUR_LIMIT) $(SPUR_OUT) $(SPUR_TIMEOUT) --records $(SPUR_RECORDS) $(SPUR_HARNESS_ARGS) || true'; \
	printf $(SPUR_ROW) "" "" "" "" "" "after" "$(SPUR_CHECKPOINT)" "" "" "after" "$(SPUR_SAMPLES)" "" "" "" ""; \
	printf $(SPUR_ROW) variant seed result seconds cycles/s image1 offs1 image$(SPUR_RECORDS) offs$(SPUR_RECORDS) \
	  image1 offs1 image$(SPUR_RECORDS) offs$(SPUR_RECORDS) figure "first lock (samples); reason"; \
	status=0; \
	for run in $(SPUR_FLOORS) $(SPUR_RUNS); do \
	  row=$(SPUR_OUT)/$${run%%:*}-$${run#*:}.row; \
	  if [ ! -s $$row ]; then \
	    printf $(SPUR_ROW) $${run%%:*} $${run#*:} FAIL - - - - - - - - - - - "no result"; status=1; continue; \
	  fi; \
	  IFS=$$'\t' read -r variant seed verdict seconds speed early_image early_offset early_image16 \
	    early_offset16 image offset image16 offset16 figure locks reason < $$row; \
	  printf $(SPUR_ROW) "$$variant" "$$seed" "$$verdict" "$$seconds" "$$speed" "$$early_image" \
	    "$$early_offset" "$$early_image16" "$$early_offset16" "$$image" "$$offset" "$$image16" \
	    "$$offset16" "$$figure" "$$locks$${reason:+; $$reason}"; \
	  [ "$$verdict" != FAIL ] || status=1; \
	done; \
	for variant in $(SPUR_VARIANTS); do \
	  cat $(SPUR_OUT)/$$variant-[0-9]*.row 2>/dev/null | python3 dv/spur/spur_summary.py $$variant || status=1; \
	done; \
	echo "spurs: $(SPUR_SAMPLES) samples a seed, figures in dBc after $(SPUR_CHECKPOINT) and" \
	  "$(SPUR_SAMPLES) samples on one record and averaged over $(SPUR_RECORDS), limit $(SPUR_LIMIT) dBc" \
	  "for GOS on the averaged figure after $(SPUR_SAMPLES) (figure column), wall time" \
	  "$$(($$(date +%s) - start)) s, logs and dumps in $(SPUR_OUT)"; \
	exit $$status

# `make reconverge` runs the harness of make spurs with a step change of one sub-converter's
# mismatch after RECONVERGE_STEP_AT samples (+0.5% gain and, in GOS, +0.3% of the aggregate period
# in skew, on sub-converter 2 as in the loop model) and polls the gains and skews every
# RECONVERGE_POLL beats. Each row gives the settled residual before the step, the time until the
# stepped coefficient is back within twice that residual, and its gears and drop counts. A seed
# that is not back by the end of the run fails.
RECONVERGE_OUT ?= $(PERF_OUT)/reconverge
RECONVERGE_SAMPLES ?= 2^28
RECONVERGE_STEP_AT ?= 2^27
RECONVERGE_POLL ?= 2048
RECONVERGE_ROW := '%-7s %4s %-6s %7s  %8s %10s %7s %-9s %-5s  %8s %10s %7s %-9s %-5s  %s\n'

.PHONY: reconverge

reconverge: $(foreach v,$(SPUR_VARIANTS),$(call SPUR_HARNESS,$(v)))
	@mkdir -p $(RECONVERGE_OUT)
	@rm -f $(RECONVERGE_OUT)/*.row $(RECONVERGE_OUT)/*.log $(RECONVERGE_OUT)/trace-*.txt
	@start=$$(date +%s); \
	printf '%s\n' $(SPUR_RUNS) | xargs -P $(SPUR_JOBS) -I{} sh -c 'run={}; \
	  bash dv/spur/reconverge_seed.sh $(SPUR_OUT)/$${run%%:*}-t$(SPUR_THREADS)/elb_spur $${run%%:*} \
	    $${run#*:} $(RECONVERGE_SAMPLES) $(RECONVERGE_STEP_AT) $(RECONVERGE_POLL) $(RECONVERGE_OUT) \
	    $(SPUR_TIMEOUT) $(SPUR_HARNESS_ARGS) || true'; \
	printf $(RECONVERGE_ROW) "" "" "" "" gain "" "" "" "" skew "" "" "" "" ""; \
	printf $(RECONVERGE_ROW) variant seed result seconds residual samples ms gears drops \
	  residual samples ms gears drops reason; \
	status=0; \
	for run in $(SPUR_RUNS); do \
	  row=$(RECONVERGE_OUT)/$${run%%:*}-$${run#*:}.row; \
	  if [ ! -s $$row ]; then \
	    printf $(RECONVERGE_ROW) $${run%%:*} $${run#*:} FAIL - - - - - - - - - - - "no result"; \
	    status=1; continue; \
	  fi; \
	  IFS=$$'\t' read -r variant seed verdict seconds gain_residual gain_back gain_ms gain_gears \
	    gain_drops skew_residual skew_back skew_ms skew_gears skew_drops reason < $$row; \
	  printf $(RECONVERGE_ROW) "$$variant" "$$seed" "$$verdict" "$$seconds" "$$gain_residual" \
	    "$$gain_back" "$$gain_ms" "$$gain_gears" "$$gain_drops" "$$skew_residual" "$$skew_back" \
	    "$$skew_ms" "$$skew_gears" "$$skew_drops" "$$reason"; \
	  [ "$$verdict" = PASS ] || status=1; \
	done; \
	echo "reconverge: step after $(RECONVERGE_STEP_AT) of $(RECONVERGE_SAMPLES) samples, residuals in ppm" \
	  "(of the period for skew), samples and ms at 1.28 GS/s from the step until back within twice" \
	  "the residual, gears before>lowest>end (acq: acquiring), drops before>end;" \
	  "wall time $$(($$(date +%s) - start)) s, logs and traces in $(RECONVERGE_OUT)"; \
	exit $$status

# The NumPy loop model at the model's defaults (the reset values of the loop words): 8 seeds
# for 2^30 samples in GOS and GO side by side, with the held figures per seed after 2^28 and 2^30
# samples, each with a copy that takes a step change after 2^27 samples. Fails when a figure
# cannot be computed or a target is missed. A run takes hours.
.PHONY: loop-model

LOOP_MODEL_ARGS ?= --seeds 8 --samples 2**30 --checkpoints 2**28 2**30 --step-at 2**27

loop-model:
	@mkdir -p $(PERF_OUT)
	@start=$$(date +%s); \
	python3 dv/model/loop_model.py --variant gos $(LOOP_MODEL_ARGS) > $(PERF_OUT)/loop-model-gos.txt 2>&1 & gos=$$!; \
	python3 dv/model/loop_model.py --variant go $(LOOP_MODEL_ARGS) > $(PERF_OUT)/loop-model-go.txt 2>&1 & go=$$!; \
	status=0; \
	wait $$gos || status=$$?; \
	wait $$go || status=$$?; \
	cat $(PERF_OUT)/loop-model-gos.txt; \
	tail -n +3 $(PERF_OUT)/loop-model-go.txt; \
	echo "loop-model: $$(( $$(date +%s) - start )) s, exit status $$status"; \
	exit $$status
