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

# testbench lint, $(call ...,rtl file list,bench file list,top,work folder)
# lint and style warnings are off but for IMPLICIT, which is an error, because the testbench
# is not held to the RTL's lint rules
TB_VERILATOR_CMD = $(VERILATOR) --lint-only --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
	-Wno-SYMRSVDWORD -Wwarn-IMPLICIT -Werror-IMPLICIT -Mdir $(4) -f $(1) -f $(2) --top-module $(3)
TB_SLANG_CMD = $(SLANG) --quiet --error-limit 50 --timescale 1ns/1ps -Werror=unused-implicit-net -f $(1) -f $(2) --top $(3)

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

# synthesis on IHP SG13G2 at the slow corner,
# $(call ...,file list,top,netlist,stages folder,kept modules,provable)
# provable leaves out the rewrites that eqcheck finds hardest to prove without stages
include syn/sram_macros.mk
STDCELL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SYNTH_LIBS = $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(SRAM_SLOW_LIBS)
SYNTH_LEFS = $(STDCELL_DIR)/lef/sg13g2_tech.lef $(STDCELL_DIR)/lef/sg13g2_stdcell.lef $(SRAM_LEFS)
SYNTH_SDC ?= syn/chv_top.sdc
SYNTH_PATHS ?= syn/timing_paths.tcl
SYNTH_CMD = $(GATESYN) tools/synth.tcl -top $(2) -f $(1) -o $(3) -sdc $(SYNTH_SDC) -paths $(SYNTH_PATHS) \
	-threads $(NPROC) -define CHV_SRAM_MACROS $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -lef ,$(SYNTH_LEFS)) \
	$(if $(4),-stages $(4)) $(addprefix -keep ,$(5)) $(if $(6),-provable 1)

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

# layout by the stock flow on the synthesized netlist, $(call PNR_CMD,build,netlist,work folder)
# in a hierarchical layout no step may add module ports, so that every unit keeps the ports of its text
FLOW_HOME ?= /opt/orfs/flow
PNR_CORES ?= 4
PNR_TOOLS = $(GATESYN) $(LAYPNR)
PNR_CMD = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk CHV_BUILD=$(1) \
	WORK_HOME=$(CURDIR)/$(3) SYNTH_NETLIST_FILES=$(CURDIR)/$(2) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	NUM_CORES=$(PNR_CORES) POST_SYNTH_TCL=$(CURDIR)/tools/keep_module_ports.tcl

# equivalence of a routed netlist to the RTL
# the checker refuses inputs in its working folder and paths through links,
# so every input is copied one folder below it.
EQ_TOOLS = $(GATESYN) $(EQCHECK)
EQ_THREADS ?= 4
EQ_WALL_S ?= 5400
comma := ,
empty :=
space := $(empty) $(empty)
# modules in the last argument are black boxes on both sides, compared at their pins
# $(call EQ_PREPARE_CMD,rtl file list,top,netlist,stages folder,work folder,boxed modules)
EQ_PREPARE_CMD = rm -rf $(5) && mkdir -p $(5)/in && \
	$(GATESYN) ref --top $(2) $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --blackbox ,$(6)) -D CHV_SRAM_MACROS -f $(1) \
	  -o $(5)/in/ref.v --findings $(5)/in/ref.found && \
	$(if $(6),$(PYTHON) tools/boxed_netlist.py $(3) $(5)/in/net.v $(6) --ports $(5)/in/ref.v.boxes,cp $(3) $(5)/in/net.v) && cp -r $(4) $(5)/in/stages && \
	sed -e 's|@TOP@|$(2)|' -e 's|@LIBS@|$(subst $(space),"$(comma) ",$(strip $(SYNTH_LIBS)))|' \
	  -e 's|@THREADS@|$(EQ_THREADS)|' -e 's|@WALL@|$(EQ_WALL_S)|' tools/eqcheck_job.yaml > $(5)/job.yaml
# exit 0 proves the netlist equal, 1 finds a difference, 2 gives no answer
EQ_CMD = cd $(1) && $(EQCHECK) --config job.yaml

# gate-level simulation from unknown values with the kit's cell and macro models, timing paths off
CELL_MODELS = $(STDCELL_DIR)/verilog/sg13g2_udp.v $(STDCELL_DIR)/verilog/sg13g2_stdcell.v
SRAM_MODELS = $(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	$(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
	$(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/verilog/$(macro).v)
# $(call GATE_LIST_CMD,netlist,build define,file list)
GATE_LIST_CMD = printf '%s\n' +incdir+rtl $(2) +define+FUNCTIONAL -nospecify '--timescale 1ns/1ps' \
	$(CELL_MODELS) $(SRAM_MODELS) $(1) > $(3)
