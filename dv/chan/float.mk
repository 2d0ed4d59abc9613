# Floating-point measurements of the channelizer from the RTL's dumped output: passband ripple,
# folded-tone rejection and arithmetic noise per channel (dv/chan/model/chan_float.py). Included
# by the Makefile.
CHAN_FLOAT_OUT ?= $(BUILD)/chan-float

.PHONY: chan-float

chan-float:
	@mkdir -p $(CHAN_FLOAT_OUT)
	python3 dv/chan/model/chan_float.py --out $(CHAN_FLOAT_OUT) \
	  --sim '$(call SIM_TOP_RUN,dv/chan/float/dump.f,tb_elb_chan_dump,+stimulus={stimulus} +dump={dump})'
