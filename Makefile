include tools/tools.mk

TOP = chv_top
BUILDS = large small
PYTHON ?= python3
TEST_ARGS ?=

export SIM SIM_COMPILE SIM_RUN PYTHON

.PHONY: lint elab synth cases test clean

lint: $(addprefix lint-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

lint-%: rtl/chv_%.f
	$(call check_tools,$(LINT_TOOLS))
	@mkdir -p build/lint
	$(call VERILATOR_CMD,$<,$(TOP))
	$(call SLANG_CMD,$<,$(TOP))

elab-%: rtl/chv_%.f
	$(call check_tools,$(ELAB_TOOLS))
	$(call ELAB_CMD,$<,$(TOP))

synth-%: rtl/chv_%.f
	$(call check_tools,$(SYNTH_TOOLS))
	@mkdir -p build/syn
	$(call SYNTH_CMD,$<,$(TOP),build/syn/$(TOP)_$*.v)

cases:
	$(PYTHON) dv/py/gen_cases.py

test:
	$(call check_tools,$(SIM_TOOLS))
	$(PYTHON) dv/run_tests.py $(TEST_ARGS)

rtl/chv_%.f:
	@echo "file list $@ is missing" >&2
	@exit 1

clean:
	rm -rf build
