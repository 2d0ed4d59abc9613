# Unit bench of the channelizer's FFT and post stage. Every case of dv/chan/unit/cases.list gets
# its stimulus and expected values from fft_post_cases.py and runs in the simulator. A case passes
# on exit code 0 with a TEST PASSED line and no error line.
CHAN_UNIT_DIR := $(BUILD)/chan-unit
CHAN_UNIT_FILES := dv/chan/unit/fft_post.f
CHAN_UNIT_TOP := tb_elb_chan_fft_post
CHAN_UNIT_CASES := dv/chan/unit/cases.list
CHAN_UNIT_VERILATOR_DIR := $(BUILD)/chan-unit-verilator

.PHONY: chan-unit chan-unit-verilator

chan-unit:
	@rm -rf $(CHAN_UNIT_DIR) && mkdir -p $(CHAN_UNIT_DIR)
	@status=0; passed=0; failed=0; \
	while read -r name seed frames plusargs; do \
	  case "$$name" in ''|\#*) continue;; esac; \
	  dir=$(CHAN_UNIT_DIR)/$$name-$$seed; log=$$dir.log; code=0; \
	  python3 dv/chan/unit/fft_post_cases.py $$name --seed $$seed --frames $$frames --out $$dir > $$log 2>&1 \
	    && $(call SIM_UNIT_RUN,$(CHAN_UNIT_FILES),$(CHAN_UNIT_TOP),$$seed,+CASE_DIR=$$dir $$plusargs) >> $$log 2>&1 \
	    || code=$$?; \
	  if [ $$code = 0 ] && grep -qx 'TEST PASSED' $$log && ! grep -Eq '$(SIM_FAIL_RE)' $$log; then \
	    echo "passed $$name $$seed: $$(grep -E '^fft parts checked' $$log)"; passed=$$((passed + 1)); \
	  else echo "FAILED $$name $$seed, see $$log"; failed=$$((failed + 1)); status=1; fi; \
	done < $(CHAN_UNIT_CASES); \
	echo "chan-unit: $$passed passed, $$failed failed"; \
	[ $$passed -gt 0 ] && exit $$status || exit 1

# The same cases in Verilator, from a random initial state, with the bench built once. Not in CI.
chan-unit-verilator:
	@rm -rf $(CHAN_UNIT_VERILATOR_DIR) && mkdir -p $(CHAN_UNIT_VERILATOR_DIR)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
	  --x-initial unique -j $(VERILATOR_JOBS) -f $(CHAN_UNIT_FILES) --top-module $(CHAN_UNIT_TOP) \
	  -Mdir $(CHAN_UNIT_VERILATOR_DIR)/obj -o sim > $(CHAN_UNIT_VERILATOR_DIR)/build.log 2>&1 \
	  || { tail -20 $(CHAN_UNIT_VERILATOR_DIR)/build.log; exit 1; }
	@status=0; passed=0; failed=0; \
	while read -r name seed frames plusargs; do \
	  case "$$name" in ''|\#*) continue;; esac; \
	  dir=$(CHAN_UNIT_VERILATOR_DIR)/$$name-$$seed; log=$$dir.log; code=0; \
	  python3 dv/chan/unit/fft_post_cases.py $$name --seed $$seed --frames $$frames --out $$dir > $$log 2>&1 \
	    && $(CHAN_UNIT_VERILATOR_DIR)/obj/sim +verilator+seed+$$seed +verilator+rand+reset+2 +CASE_DIR=$$dir $$plusargs \
	    >> $$log 2>&1 || code=$$?; \
	  if [ $$code = 0 ] && grep -qx 'TEST PASSED' $$log && ! grep -Eq '$(VERILATOR_FAIL_RE)' $$log; then \
	    echo "passed $$name $$seed: $$(grep -E '^fft parts checked' $$log)"; passed=$$((passed + 1)); \
	  else echo "FAILED $$name $$seed, see $$log"; failed=$$((failed + 1)); status=1; fi; \
	done < $(CHAN_UNIT_CASES); \
	echo "chan-unit-verilator: $$passed passed, $$failed failed"; \
	[ $$passed -gt 0 ] && exit $$status || exit 1
