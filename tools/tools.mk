# Team tool rules: elaboration check, synthesis and layout

FLOW_HOME ?= /opt/orfs/flow
ASAP7     := $(FLOW_HOME)/platforms/asap7
MACRO_MODELS := $(addprefix --ours ,$(sort $(wildcard rtl/macros/*.sv)))

.PHONY: elab synth pnr pnr-eqcheck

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
SYNTH_SDC  ?= syn/unit.sdc
else
SYNTH_TOP  := gep_$(VARIANT)
SYNTH_NAME := $(VARIANT)-$(LLIDS)
SYNTH_SDC  ?= syn/constraints.sdc
endif
SYNTH_DIR := $(BUILD)/synth/$(SYNTH_NAME)

# Synthesize, then have laypnr's check_setup refuse an unconstrained endpoint
# or a port without both delays in the netlist
synth:
	@mkdir -p $(SYNTH_DIR)
	rm -f $(SYNTH_DIR)/constraints.txt
	gatesyn tools/synth.tcl $(SYNTH_TOP) $(LLIDS) $(SYNTH_DIR) $(JOBS) $(SYNTH_SDC)
	CHECK_NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v CHECK_TOP=$(SYNTH_TOP) CHECK_SDC=$(SYNTH_SDC) \
	  CHECK_REPORT=$(SYNTH_DIR)/constraints.txt laypnr -exit tools/check_constraints.tcl
	@cat $(SYNTH_DIR)/report.txt

# Layout through the stock flow with the router, then the report check. The
# OLT build is laid out unit by unit, each unit at its default parameters,
# which are those of its instance at 512 LLIDs.
OLT_UNITS := rs mac dsq dss mpcp dba usched usmon usq host crypt
PNR_REPORTS = $(BUILD)/pnr/$(1)/reports/asap7/$(2)/$(1)
PNR_NETLIST = $(BUILD)/pnr/$(1)/results/asap7/$(2)/$(1)/6_final.v

ifeq ($(VARIANT),olt)
PNR_UNITS := $(or $(UNIT),$(OLT_UNITS))

pnr:
	@test "$(LLIDS)" = 512 || { echo "[pnr] FAIL: OLT units are laid out at 512 LLIDs only"; exit 1; }
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  echo "[pnr] unit gep_$$unit"; \
	  if $(MAKE) --no-print-directory synth UNIT=$$unit && \
	    bash tools/pnr.sh $$unit gep_$$unit $(BUILD) && \
	    python3 syn/pnr/check_layout.py $(call PNR_REPORTS,$$unit,gep_$$unit); then \
	    echo "[pnr] gep_$$unit PASS"; \
	  else \
	    echo "[pnr] gep_$$unit FAIL"; status=1; \
	  fi; \
	done; \
	exit $$status

# Prove every routed unit equal to its RTL, with the stages of a fresh
# synthesis as hints. Without them the proof of the routed gep_host gave no
# answer after 1,680 s, and with them it passed in 46 s.
pnr-eqcheck:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  rm -rf $(BUILD)/signoff/$$unit/synth; \
	  $(MAKE) --no-print-directory signoff-synth UNIT=$$unit && \
	  $(MAKE) --no-print-directory eqcheck UNIT=$$unit \
	    NETLIST=$(call PNR_NETLIST,$$unit,gep_$$unit) || status=1; \
	done; \
	exit $$status
else
pnr: synth
	bash tools/pnr.sh $(VARIANT)-$(LLIDS) gep_$(VARIANT) $(BUILD)
	python3 syn/pnr/check_layout.py $(call PNR_REPORTS,$(VARIANT)-$(LLIDS),gep_$(VARIANT))

pnr-eqcheck:
	rm -rf $(SIGNOFF_DIR)/synth
	$(MAKE) --no-print-directory signoff-synth
	$(MAKE) --no-print-directory eqcheck \
	  NETLIST=$(call PNR_NETLIST,$(VARIANT)-$(LLIDS),gep_$(VARIANT))
endif

# Sign-off of a synthesized or routed netlist, outside CI; eqcheck also takes UNIT=dss

SIGNOFF_DIR := $(BUILD)/signoff/$(SYNTH_NAME)
SIGNOFF_NETLIST := $(SIGNOFF_DIR)/synth/$(SYNTH_TOP).v
NETLIST ?= $(SIGNOFF_NETLIST)
ifeq ($(VARIANT),olt)
GATESIM_TEST ?= test_olt_downstream test_latency
else
GATESIM_TEST ?= test_onu_framing test_onu_llid_parsing
endif

.PHONY: signoff signoff-synth eqcheck gatesim xstart

signoff: eqcheck gatesim xstart

# Synthesis as make synth, with the stages saved
signoff-synth: $(SIGNOFF_NETLIST)

$(SIGNOFF_NETLIST):
	@mkdir -p $(SIGNOFF_DIR)/synth
	gatesyn tools/signoff_synth.tcl $(SYNTH_TOP) $(LLIDS) $(SIGNOFF_DIR)/synth $(JOBS)
	@cat $(SIGNOFF_DIR)/synth/report.txt

# Prove the netlist equal to the RTL, macros compared at their pins
eqcheck: $(NETLIST)
	EQCHECK_THREADS=$(JOBS) bash tools/eqcheck.sh $(SYNTH_TOP) $(LLIDS) $(NETLIST) $(SIGNOFF_DIR)

# One top-level test against the netlist
gatesim: $(NETLIST)
	python3 tools/gatesim.py --top gep_$(VARIANT) --netlist $(NETLIST) \
	  --build $(SIGNOFF_DIR)/gatesim --seed $(SEED) \
	  --module $(word 1,$(GATESIM_TEST)) --testcase $(word 2,$(GATESIM_TEST))

# Leave reset from unknown state with every control output known
xstart: $(NETLIST)
	python3 tools/gatesim.py --top gep_$(VARIANT) --netlist $(NETLIST) \
	  --build $(SIGNOFF_DIR)/xstart --xstart
