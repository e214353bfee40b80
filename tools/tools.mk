POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
VERILATOR ?= verilator
SLANG ?= slang

NPROC := $(shell nproc)

# tools each step needs
LINT_TOOLS = $(VERILATOR) $(SLANG)
ELAB_TOOLS = $(GATESYN)
SYNTH_TOOLS = $(GATESYN)
ifeq ($(SIM),verilator)
SIM_TOOLS = $(VERILATOR)
else
SIM_TOOLS = $(POPPY)
endif

check_tools = @for tool in $(1); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

# lint, $(call ...,file list,top)
VERILATOR_CMD = $(VERILATOR) --lint-only -Wall -Mdir build/lint rtl/lint_waivers.vlt -f $(1) --top-module $(2)
SLANG_CMD = $(SLANG) --quiet --error-limit 50 -f $(1) --top $(2)

# elaboration check, $(call ...,file list,top)
ELAB_CMD = $(GATESYN) lint --top $(2) --rules chip --no-latches --portable -f $(1)

# simulation templates filled in by the test runner
ifeq ($(SIM),verilator)
SIM_COMPILE = $(VERILATOR) --binary --timing --assert -Wno-fatal -j $(NPROC) -Mdir {work}/obj -f {filelist} --top-module {top}
SIM_RUN = {work}/obj/V{top} +verilator+seed+{seed} +verilator+rand+reset+2 {start} {plusargs}
SIM_START_RANDOM = +verilator+rand+reset+2
else
SIM_COMPILE = $(POPPY) elab -f {filelist} --top {top}
SIM_RUN = $(POPPY) sim -f {filelist} --top {top} --seed {seed} {start} {plusargs}
# the two-state part takes in the checkers bound into the design, so their assertions are dropped
# there, because a $past of two-state history is 0 at the first edge instead of unknown
SIM_START_RANDOM = --two-state=random:{seed} --two-state-module $(TOP) --two-state-no-assert
endif
export SIM_START_RANDOM

# synthesis on IHP SG13G2 at the slow corner, $(call ...,file list,top,netlist)
include syn/sram_macros.mk
STDCELL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SYNTH_LIBS = $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(SRAM_SLOW_LIBS)
SYNTH_LEFS = $(STDCELL_DIR)/lef/sg13g2_tech.lef $(STDCELL_DIR)/lef/sg13g2_stdcell.lef $(SRAM_LEFS)
SYNTH_CMD = $(GATESYN) tools/synth.tcl -top $(2) -f $(1) -o $(3) -sdc syn/chv_top.sdc -paths syn/timing_paths.tcl \
	-threads $(NPROC) -define CHV_SRAM_MACROS $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -lef ,$(SYNTH_LEFS))

# line, branch and cover-point coverage, filled in like the simulation templates
VERILATOR_COVERAGE ?= verilator_coverage
COV_TOOLS = $(VERILATOR) $(VERILATOR_COVERAGE)
COV_COMPILE = $(VERILATOR) --binary --timing --assert -Wno-fatal -j $(NPROC) --coverage-line --coverage-user \
	--output-split 5000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -Mdir {work}/obj -f {filelist} --top-module {top}
COV_RUN = {work}/obj/V{top} +verilator+seed+{seed} +verilator+rand+reset+2 \
	+verilator+coverage+file+$$(mktemp -u {work}/run_XXXXXXXX.dat) {plusargs}
COV_MERGE = $(VERILATOR_COVERAGE) --write {output} {inputs}
COV_ANNOTATE = $(VERILATOR_COVERAGE) --annotate {folder} --annotate-min 1 {input}
export COV_MERGE COV_ANNOTATE
