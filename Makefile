include tools/tools.mk

TOP = chv_top
BUILDS = large small
OSD_BUILDS = osd_large osd_small
WIN_BUILDS = win_large win_small
PYTHON ?= python3
TEST_ARGS ?=

export SIM SIM_COMPILE SIM_RUN PYTHON

.PHONY: lint elab synth cases test mutants coverage formal pnr eqcheck gatesim gatesim-routed gatesim-osd gatesim-osd-routed clean

lint: $(addprefix lint-,$(BUILDS) reduced $(OSD_BUILDS) $(WIN_BUILDS)) \
	$(addprefix lint-tb-,$(BUILDS) $(OSD_BUILDS) $(WIN_BUILDS))

elab: $(addprefix elab-,$(BUILDS) $(OSD_BUILDS) $(WIN_BUILDS))

synth: $(addprefix synth-,$(BUILDS))

# builds that keep their units apart through synthesis and layout, and are proved unit by unit
UNITS = chv_regs_q chv_code chv_cnu chv_vnu chv_synd chv_bt chv_osc

# submodules kept apart inside a unit, as submodule:parent
UNIT_PARTS = chv_synd_intake:chv_synd chv_synd_parity:chv_synd chv_synd_gather:chv_synd_parity \
	chv_synd_format:chv_synd
KEPT_MODULES = $(UNITS) $(foreach part,$(UNIT_PARTS),$(firstword $(subst :, ,$(part))))
export CHV_UNIT_BUILDS = reduced
kept_units = $(if $(filter $(1),$(CHV_UNIT_BUILDS)),$(KEPT_MODULES))

lint-%: rtl/chv_%.f
	$(call check_tools,$(LINT_TOOLS))
	@mkdir -p build/lint
	$(call VERILATOR_CMD,$<,$(TOP))
	$(call SLANG_CMD,$<,$(TOP))

# the RTL stands in for the netlist under the gate-level bench
TB_BENCHES = dv/tb/tb_top.f:tb_top dv/tb/tb_gate.f:tb_top $(foreach list,$(wildcard dv/unit/*.f),$(list):$(basename $(notdir $(list))))

lint-tb-%: rtl/chv_%.f
	$(call check_tools,$(LINT_TOOLS))
	@mkdir -p build/lint
	@set -e; for bench in $(TB_BENCHES); do \
	  list=$${bench%:*}; top=$${bench#*:}; echo "lint $$list on build $*"; \
	  $(call TB_VERILATOR_CMD,$<,$$list,$$top,build/lint/$*_$$top); \
	  $(call TB_SLANG_CMD,$<,$$list,$$top); \
	done

elab-%: rtl/chv_%.f
	$(call check_tools,$(ELAB_TOOLS))
	$(call ELAB_CMD,$<,$(TOP))

# the post-processor has a top level, constraints and path groups of its own
osd_targets = $(foreach step,$(1),$(addprefix $(step)-,$(OSD_BUILDS)))
$(call osd_targets,lint elab synth pnr layout eqcheck): TOP = chv_osd_top
$(addprefix synth-,$(OSD_BUILDS)): SYNTH_SDC = syn/chv_osd_top.sdc
$(addprefix synth-,$(OSD_BUILDS)): SYNTH_PATHS = syn/osd_timing_paths.tcl
$(addprefix lint-tb-,$(OSD_BUILDS)): TB_BENCHES = dv/osd/tb_osd_top.f:tb_osd_top dv/osd/tb_osd_gate.f:tb_osd_top

# so has the sliding-window manager
win_targets = $(foreach step,$(1),$(addprefix $(step)-,$(WIN_BUILDS)))
$(call win_targets,lint elab synth pnr layout eqcheck): TOP = chv_win_top
$(addprefix synth-,$(WIN_BUILDS)): SYNTH_SDC = syn/chv_win_top.sdc
$(addprefix synth-,$(WIN_BUILDS)): SYNTH_PATHS = syn/win_timing_paths.tcl
$(addprefix lint-tb-,$(WIN_BUILDS)): TB_BENCHES = dv/win/tb_win_top.f:tb_win_top

# Builds with kept modules are synthesized for proofs without stages, because the checker
# refuses the stages of the whole reduced build as too large, and without them it leaves the
# count of late lanes in chv_synd_parity undecided.
synth-%: rtl/chv_%.f
	$(call check_tools,$(SYNTH_TOOLS))
	@mkdir -p build/syn
	rm -rf build/syn/$(TOP)_$*.stages
	$(call SYNTH_CMD,$<,$(TOP),build/syn/$(TOP)_$*.v,build/syn/$(TOP)_$*.stages,$(call kept_units,$*),$(call kept_units,$*))

# layout, its pass check, equivalence of the routed netlist and the gate-level test
PNR_BUILDS ?= small reduced
PNR_DIR ?= build/pnr
pnr_folder = $(PNR_DIR)/$(1)/$(2)/ihp-sg13g2/chv_$(1)/base
routed_netlist = $(call pnr_folder,$(1),results)/6_final.v

pnr: $(addprefix pnr-,$(PNR_BUILDS))

eqcheck: $(addprefix eqcheck-,$(PNR_BUILDS))

pnr-%: synth-%
	$(MAKE) layout-$*

# layout of the netlist that synthesis left in build/syn
layout-%:
	$(call check_tools,$(PNR_TOOLS))
	@test -f build/syn/$(TOP)_$*.v || { echo "no netlist of build $*, run make synth-$*" >&2; exit 1; }
	rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	$(call PNR_CMD,$*,build/syn/$(TOP)_$*.v,$(PNR_DIR)/$*)
	$(MAKE) check-layout-$*

check-layout-%:
	$(PYTHON) syn/pnr_check.py --reports $(call pnr_folder,$*,reports) --logs $(call pnr_folder,$*,logs)

# make runs a recipe line that names MAKE even under -n, so the flat proof has a line of its own
eqcheck-%:
	$(call check_tools,$(EQ_TOOLS))
	@test -f $(call proof_netlist,$*) || { echo "no netlist $(call proof_netlist,$*), run make pnr-$*" >&2; exit 1; }
	@test -d build/syn/$(TOP)_$*.stages || { echo "no synthesis stages of build $*, run make pnr-$*" >&2; exit 1; }
	$(if $(call kept_units,$*),$(MAKE) -k $(call unit_proofs,$*))
	$(if $(call kept_units,$*),,$(call EQ_PREPARE_CMD,rtl/chv_$*.f,$(TOP),$(call proof_netlist,$*),build/syn/$(TOP)_$*.stages,build/eq/$*) && $(call EQ_CMD,build/eq/$*))

# one proof for each kept module, in its place in the top with the other kept modules as black
# boxes, and one for the top with every unit boxed, each with its own folder and time budget.
# the proof of a submodule holds its parents, and that of a parent boxes its submodules.
unit_proofs = $(addprefix eqcheck-$(1)-,$(TOP) $(KEPT_MODULES))
proof_build = $(firstword $(subst -, ,$(1)))
proof_unit = $(patsubst $(call proof_build,$(1))-%,%,$(1))
parent_of = $(patsubst $(1):%,%,$(filter $(1):%,$(UNIT_PARTS)))
module_path = $(1) $(foreach parent,$(call parent_of,$(1)),$(call module_path,$(parent)))
proof_boxes = $(foreach module,$(filter-out $(call module_path,$(1)),$(KEPT_MODULES)),\
	$(if $(filter $(UNITS),$(module))$(filter $(call module_path,$(1)),$(call parent_of,$(module))),$(module)))

# the netlist of a proof, the routed one unless PROOF_NETLIST names another
proof_netlist = $(or $(PROOF_NETLIST),$(call routed_netlist,$(1)))

$(foreach build,$(CHV_UNIT_BUILDS),$(call unit_proofs,$(build))): eqcheck-%:
	$(call check_tools,$(EQ_TOOLS))
	$(call EQ_PREPARE_CMD,rtl/chv_$(call proof_build,$*).f,$(TOP),$(call proof_netlist,$(call proof_build,$*)),build/syn/$(TOP)_$(call proof_build,$*).stages,build/eq/$*,$(call proof_boxes,$(call proof_unit,$*)))
	$(call EQ_CMD,build/eq/$*)

GATE_TEST ?= ^plain_and_search$$

gatesim: synth-small
	$(call check_tools,$(SIM_TOOLS))
	@mkdir -p build/gatesim
	$(call GATE_LIST_CMD,build/syn/$(TOP)_small.v,+define+CHV_SMALL,build/gatesim/synthesized_small.f)
	$(PYTHON) dv/run_tests.py --netlist build/gatesim/synthesized_small.f --build small --name '$(GATE_TEST)' \
	  --out-dir build/gatesim/synthesized

gatesim-routed:
	$(call check_tools,$(SIM_TOOLS))
	@test -f $(call routed_netlist,small) || { echo "no routed netlist of build small, run make pnr-small" >&2; exit 1; }
	@mkdir -p build/gatesim
	$(call GATE_LIST_CMD,$(call routed_netlist,small),+define+CHV_SMALL,build/gatesim/routed_small.f)
	$(PYTHON) dv/run_tests.py --netlist build/gatesim/routed_small.f --build small --name '$(GATE_TEST)' \
	  --out-dir build/gatesim/routed

# the post-processor's small build, tests of OSD_GATE_TEST from the main list that start from unknown values
OSD_GATE_TEST ?= ^(smoke|abort)$$
osd_netlist = build/syn/chv_osd_top_osd_small.v

gatesim-osd: synth-osd_small
	$(call check_tools,$(SIM_TOOLS))
	@mkdir -p build/gatesim
	$(call GATE_LIST_CMD,$(osd_netlist),+define+CHV_OSD_SMALL,build/gatesim/synthesized_osd_small.f)
	$(PYTHON) dv/run_tests.py --netlist build/gatesim/synthesized_osd_small.f --kind osd --build small \
	  --name '$(OSD_GATE_TEST)' --jobs 2 --out-dir build/gatesim/synthesized_osd

gatesim-osd-routed:
	$(call check_tools,$(SIM_TOOLS))
	@test -f $(call routed_netlist,osd_small) || { echo "no routed netlist of build osd_small, run make pnr-osd_small" >&2; exit 1; }
	@mkdir -p build/gatesim
	$(call GATE_LIST_CMD,$(call routed_netlist,osd_small),+define+CHV_OSD_SMALL,build/gatesim/routed_osd_small.f)
	$(PYTHON) dv/run_tests.py --netlist build/gatesim/routed_osd_small.f --kind osd --build small \
	  --name '$(OSD_GATE_TEST)' --jobs 2 --out-dir build/gatesim/routed_osd

cases:
	$(PYTHON) dv/py/gen_cases.py
	$(PYTHON) dv/py/osd_cases.py
	$(PYTHON) dv/py/win_cases.py

test:
	$(call check_tools,$(SIM_TOOLS))
	$(PYTHON) dv/run_tests.py $(TEST_ARGS)

mutants:
	$(call check_tools,$(SIM_TOOLS) sby yosys yosys-abc yices-smt2 bitwuzla)
	dv/mutants/run.sh $(MUTANTS)

coverage: SIM_COMPILE = $(COV_COMPILE)
coverage: SIM_RUN = $(COV_RUN)
coverage:
	$(call check_tools,$(COV_TOOLS))
	$(PYTHON) dv/coverage.py $(COVERAGE_ARGS)

FORMAL_DIR ?= build/formal
FORMAL_PROOFS = chv_regs_q chv_bt_search chv_bt_decide chv_osd_intake chv_osd_out chv_osd_elim chv_osd_cs chv_osd_select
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
