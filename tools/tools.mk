# Team tool rules: elaboration check, synthesis and layout

FLOW_HOME ?= /opt/orfs/flow
ASAP7     := $(FLOW_HOME)/platforms/asap7
MACRO_MODELS := $(addprefix --ours ,$(sort $(wildcard rtl/macros/*.sv)))

.PHONY: elab synth pnr

# Refuse latches, loops and undriven or multiply driven nets
elab: elab-olt elab-onu

elab-%:
	@echo "[elab] gep_$*"
	cd rtl && gatesyn lint --top gep_$* --rules chip --no-latches \
	  $(subst rtl/,,$(MACRO_MODELS)) -D SYNTHESIS -f $*.f

# Synthesis at the slow corner of a build, or of one unit with UNIT=mac
ifdef UNIT
SYNTH_TOP  := gep_$(UNIT)
SYNTH_NAME := $(UNIT)
else
SYNTH_TOP  := gep_$(VARIANT)
SYNTH_NAME := $(VARIANT)-$(LLIDS)
endif

synth:
	@mkdir -p $(BUILD)/synth/$(SYNTH_NAME)
	gatesyn tools/synth.tcl $(SYNTH_TOP) $(LLIDS) $(BUILD)/synth/$(SYNTH_NAME) $(JOBS)
	@cat $(BUILD)/synth/$(SYNTH_NAME)/report.txt

# Layout through the stock flow with the router
pnr: synth
	bash tools/pnr.sh $(VARIANT) $(LLIDS) $(BUILD)
