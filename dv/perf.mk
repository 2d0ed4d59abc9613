# Long runs of the convergence and spur targets under Verilator, not in CI. `make converge` and
# `make spurs` each run their tests of dv/tests/perf.list and print one line per seed with the
# figures and the wall time. Included by the Makefile after TOP_LISTS.

PERF_LIST := $(TESTS)/perf.list
PERF_OUT ?= $(BUILD)/perf
PERF_JOBS ?= 2
PERF_TIMEOUT ?= 21600
PERF_BUILD_TIMEOUT ?= 3600
PERF_ROW := '%-14s %-4s %5s %-8s %9s  %s\n'

# These runs take hours, so they stay out of the CI test lists
TOP_LISTS := $(filter-out $(PERF_LIST),$(TOP_LISTS))

.PHONY: converge spurs

converge: PERF_TEST := perf_converge
spurs: PERF_TEST := perf_spur

converge spurs:
	@mkdir -p $(PERF_OUT)/$@ $(PERF_OUT)/dumps
	@grep -E '^$(PERF_TEST)[[:space:]]' $(PERF_LIST) > $(PERF_OUT)/$@/tests.list
	@$(RUN_TESTS) run --out $(PERF_OUT)/$@/run --jobs $(PERF_JOBS) --timeout $(PERF_TIMEOUT) \
	  --build-timeout $(PERF_BUILD_TIMEOUT) \
	  --bench top,$(TB_TOP),$(TB_FILES),$(PERF_OUT)/$@/tests.list \
	  --build-cmd '$(VERILATOR_BUILD)' --run-cmd '$(VERILATOR_RUN)' \
	  --fail-re '$(VERILATOR_FAIL_RE)' || status=$$?; \
	printf $(PERF_ROW) test variant seed result seconds figures; \
	tail -n +2 $(PERF_OUT)/$@/run/results.tsv | \
	tr '\t' '\037' | while IFS=$$'\037' read -r bench name variant seed verdict known seconds reason log; do \
	  figures=$$(grep -h -E '^PERF lock samples:|^worst interleaving spur:' "$$log" 2>/dev/null | \
	    sed -e 's/^PERF lock samples: //' -e 's/^worst interleaving spur: //' | tr '\n' ' ') || true; \
	  printf $(PERF_ROW) "$$name" "$$variant" "$$seed" "$$verdict" "$$seconds" "$${figures:-$$reason}"; \
	done; \
	exit $${status:-0}

# The NumPy loop model at the model's defaults (the reset values of the loop words): 8 seeds
# for 2^28 samples in GOS and GO side by side, each with a copy that takes a step change after
# 2^27 samples. Fails when a figure cannot be computed or a target is missed.
.PHONY: loop-model

LOOP_MODEL_ARGS ?= --seeds 8 --samples 2**28 --step-at 2**27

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
