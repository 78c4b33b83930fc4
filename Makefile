# groton-epon build and test

VARIANT ?= olt
SEED    ?= 1
# The ONU build keeps one LLID, so its default is the smallest table size
LLIDS   ?= $(if $(filter onu,$(VARIANT)),64,512)
JOBS    ?= $(shell nproc)

TOP      := gep_$(VARIANT)
FILELIST := rtl/$(VARIANT).f
BUILD    := build

.PHONY: all test lint elab synth pnr model coverage formal mutants clean

all: lint test elab

# Builds whose tests run: both, unless VARIANT is given
TEST_VARIANTS := $(if $(filter command line environment,$(origin VARIANT)),$(VARIANT),olt onu)

# Self-checking unit and top-level tests, after the models' own checks
test:
	python3 -m pytest -q dv/tests/upstream/test_models.py dv/tests/upstream/test_models_dualrate.py dv/tests/upstream/test_gmii_models.py dv/tests/upstream/test_loopback.py dv/tests/crypt/test_crypt_model.py
	python3 dv/run_suite.py --variant $(TEST_VARIANTS) --seed $(SEED) --jobs $(JOBS)

# Verilator -Wall and slang on each shipped build
lint: lint-olt lint-onu

lint-%:
	@echo "[lint] gep_$* with Verilator"
	verilator --lint-only -Wall lint/verilator.vlt -F rtl/$*.f -F rtl/macros.f --top-module gep_$*
	@echo "[lint] gep_$* with slang"
	slang --quiet -F rtl/$*.f -F rtl/macros.f --top gep_$*

# Both suites under Verilator, then line, branch and cover point coverage of each build
coverage:
	@status=0; \
	python3 dv/run_suite.py --variant olt onu --seed $(SEED) --sim verilator --jobs $(JOBS) || status=1; \
	python3 dv/coverage_report.py || status=1; \
	exit $$status

# Model checks of the MPCP registration protocol and link-table pipeline
model:
	bash model/run.sh

formal:
	bash formal/run.sh

mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# Tool-specific rules: elaboration check, synthesis, layout
include tools/tools.mk
