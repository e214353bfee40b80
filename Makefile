include tools/tools.mk

TOP = chv_top
BUILDS = large small
PYTHON ?= python3
TEST_ARGS ?=

export SIM SIM_COMPILE SIM_RUN PYTHON

.PHONY: lint elab synth cases test mutants coverage formal clean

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

mutants:
	$(call check_tools,$(SIM_TOOLS) sby yosys yosys-abc)
	dv/mutants/run.sh $(MUTANTS)

coverage: SIM_COMPILE = $(COV_COMPILE)
coverage: SIM_RUN = $(COV_RUN)
coverage:
	$(call check_tools,$(COV_TOOLS))
	$(PYTHON) dv/coverage.py $(COVERAGE_ARGS)

FORMAL_DIR ?= build/formal
FORMAL_PROOFS = chv_regs_q chv_bt_search
FORMAL_TASKS = prove pdr bmc cover

formal:
	$(call check_tools,sby yosys yosys-abc yices-smt2)
	@mkdir -p $(FORMAL_DIR)
	@for proof in $(FORMAL_PROOFS); do \
	  for task in $(FORMAL_TASKS); do \
	    log=$(FORMAL_DIR)/$${proof}_$$task.log; \
	    sby -f -d $(FORMAL_DIR)/$${proof}_$$task formal/$$proof.sby $$task >$$log 2>&1; \
	    status=$$?; \
	    echo "$$proof $$task: $$(grep -h 'DONE (' $$log | tail -n 1 | sed 's/.*DONE/DONE/')"; \
	    [ $$status -eq 0 ] || { echo "formal proof failed, see $$log" >&2; exit 1; }; \
	  done; \
	done

rtl/chv_%.f:
	@echo "file list $@ is missing" >&2
	@exit 1

clean:
	rm -rf build
