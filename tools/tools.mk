# Team tool rules: elaboration check, synthesis and layout

FLOW_HOME ?= /opt/orfs/flow
ASAP7     := $(FLOW_HOME)/platforms/asap7
MACRO_MODELS := $(addprefix --ours rtl/macros/,fakeram7_256x32.sv fakeram7_2048x39.sv \
                  fakeregfile_64x64.sv fakeregfile_128x64.sv)

.PHONY: elab synth pnr

# Refuse latches, loops and undriven or multiply driven nets
elab: elab-olt elab-onu

elab-%:
	@echo "[elab] gep_$*"
	cd rtl && gatesyn lint --top gep_$* --rules chip --no-latches \
	  $(subst rtl/,,$(MACRO_MODELS)) -D SYNTHESIS -f $*.f

# Synthesis of one build at the slow corner
synth:
	@mkdir -p $(BUILD)/synth/$(VARIANT)-$(LLIDS)
	gatesyn tools/synth.tcl $(VARIANT) $(LLIDS) $(BUILD)/synth/$(VARIANT)-$(LLIDS)

# Layout through the stock flow with the router
pnr: synth
	bash tools/pnr.sh $(VARIANT) $(LLIDS) $(BUILD)
