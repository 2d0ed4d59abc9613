# SymbiYosys proofs, included by the Makefile. Each run is name=file.sby[:task], and every
# run writes its own work folder in build/formal/. The FIFO proofs read a copy of the package
# with the FIFO cut to 8 entries and a fill level of 4. The channelizer's corner turn is proved
# at full size, with the RAM keeping one bit per word.
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= 3
# The channelizer's corner-turn proof took 6 to 16 minutes, depending on the other runs beside it
FORMAL_TIMEOUT ?= 2400

FORMAL_RUNS := \
  tmr_vote=formal/tmr_vote.sby \
  store=formal/store.sby \
  scrub=formal/scrub.sby \
  step=formal/step.sby:prove \
  step_cover=formal/step.sby:cover \
  fifo=formal/fifo.sby:prove \
  fifo_cover=formal/fifo.sby:cover \
  fifo_ratio=formal/fifo.sby:ratio \
  fifo_ratio_cover=formal/fifo.sby:ratio_cover \
  bridge=formal/bridge.sby:prove \
  bridge_cover=formal/bridge.sby:cover \
  bridge_ratio=formal/bridge.sby:ratio \
  chan_corner=formal/chan_corner.sby:control \
  chan_corner_cover=formal/chan_corner.sby:control_cover \
  chan_corner_data=formal/chan_corner.sby:data

FORMAL_SMALL_PKG := $(FORMAL_DIR)/small/elb_pkg.sv

.PHONY: formal

$(FORMAL_SMALL_PKG): rtl/elb_pkg.sv
	@mkdir -p $(@D)
	sed -E -e 's/(FIFO_DEPTH = )[0-9]+;/\18;/' -e 's/(FIFO_ADDR_W = )[0-9]+;/\13;/' \
	  -e 's/(FIFO_FILL_LEVEL = )[0-9]+;/\14;/' $< > $@
	@test "$$(grep -cE 'FIFO_(DEPTH = 8|ADDR_W = 3|FILL_LEVEL = 4);' $@)" = 3 \
	  || { echo "formal: the FIFO sizes in the package were not found"; exit 1; }

formal: $(FORMAL_SMALL_PKG)
	@rm -rf $(addprefix $(FORMAL_DIR)/,$(foreach run,$(FORMAL_RUNS),$(firstword $(subst =, ,$(run)))))
	@printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'run={}; name=$${run%%=*}; target=$${run#*=}; file=$${target%%:*}; task=$${target#$$file}; \
	   timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$name $$file $${task#:} > $(FORMAL_DIR)/$$name.log 2>&1; true'
	@python3 formal/results.py --dir $(FORMAL_DIR) $(FORMAL_RUNS)
