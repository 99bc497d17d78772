# TOOL PATHS
SIM_TOOL ?= poppy
SYNTH_TOOL ?= gatesyn
PNR_TOOL ?= $(shell command -v laypnr)
EQ_TOOL ?= eqcheck

# SIMULATION
# $(call SIM,file list,top,seed,DPI library or empty,plusargs)
SIM = $(SIM_TOOL) sim -F $(1) --top $(2) --seed $(3) $(if $(strip $(4)),-sv_lib $(basename $(abspath $(4)))) $(5)

# GATE-LEVEL SIMULATION
# $(call GATE_SIM,file list,netlist,top,seed,DPI library or empty,plusargs).
# The netlist starts from X, and the cell models run without their specify
# blocks, so that the run is zero-delay.
GATE_SIM = $(call SIM,$(1) $(2),$(3),$(4),$(5),-nospecify --threads $(NPROC) --build-threads $(NPROC) $(6))

# ELABORATION
# $(call ELAB,top,file list,trusted macro models). The clock-gate wrapper is a
# black box, so that its latch is not refused. The body of a black box is
# still elaborated, so the kit's models of the sequential cells declare the
# gate cell that it names. The lint then warns (SV-258) that the gated clocks
# race with the registers of their enables, because it cannot see the latch.
ELAB_BLACKBOXES ?= lve_clock_gate
ELAB_CELL_MODELS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
ELAB = $(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches $(foreach module,$(ELAB_BLACKBOXES),--blackbox $(module)) \
	$(foreach model,$(ELAB_CELL_MODELS) $(3),--ours $(model)) -F $(2)

# SYNTHESIS
# $(call SYNTH,top,file list,SDC,output folder). The standard cells come
# first because the first library sets the time unit (ps).
#
# Every instance of a module in SYNTH_KEEP stays a hierarchy boundary with the
# ports of its text, and no logic crosses it (--in-place), so that the share
# functions of a masked S-box are never merged. A pattern that fits no module
# only warns (WOPT-006), and an unmasked build gives the same netlist, byte for
# byte, as without it (make mask-unchanged). Retiming stays off, because no
# flag of set_retiming is given.
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF*
SYNTH_KEEP ?= lve_mask_cube_share*
SYNTH_KEEP_FLAGS = $(foreach module,$(SYNTH_KEEP),--keep '$(module)') $(if $(strip $(SYNTH_KEEP)),--in-place)
SYNTH = $(SYNTH_TOOL) --top $(1) $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) --sdc $(3) \
	--same-polarity --threads $(NPROC) $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	$(SYNTH_KEEP_FLAGS) --stages $(4)/stages --stat $(4)/$(1).stat -o $(4)/$(1).v -F $(2)

# The run passes only if its closing timing note finds the clock met, no
# flip-flop is left untimed (SDC-003) and create_clock found its source
# (SDC-002). A note that no timed path has logic fails, because a clock that
# reaches no register gives it. A unit without registers still times its
# port-to-port paths against the clock when create_clock finds no port, so
# that warning is checked on its own. Other SDC-002 lines pass, because a unit
# without a reset input drops the reset's false path. The layout runs take
# SYNTH_CLOCKED alone, because their slack is judged after the router.
SYNTH_CLOCKED = { ! grep -E '\[SDC-003\]|\[SDC-002\].* create_clock:' $(1) \
	  || { echo "$(1): the clock reaches no source or misses flip-flops (lines above)"; false; }; }
SYNTH_MET = { grep -qE 'FLOW-040.* is met with' $(1) \
	  || { echo "$(1): the clock is not met on a timed path (FLOW-040)"; false; }; } \
	&& $(call SYNTH_CLOCKED,$(1))

# CONE CHECK
# $(call CONE_CHECK,report,netlist,top,suite). gatesyn reads the netlist as it
# stands (link_design -as_written) and answers get_fanin for every share
# register of the suite. tools/cone_report.py judges the report.
CONE_CHECK = $(SYNTH_TOOL) tools/cone_check.tcl $(1) $(2) $(3) $(4) $(SYNTH_LIBS)

# $(call STAGE_TIMING,report,netlist,top,SDC). The worst path into and out of
# the layer registers of the masked S-boxes, by report_checks, with its levels.
STAGE_TIMING = $(SYNTH_TOOL) tools/stage_timing.tcl $(1) $(2) $(3) $(4) $(SYNTH_LIBS)

# PLACE AND ROUTE
# $(call PNR,netlist,SDC,work folder,flow target,flow variables). The
# netlist and SDC are laid where the stock flow's synthesis would write them,
# and make is told they are old, so that the flow starts at the floorplan.
# Because of that the flow would keep the stages of an earlier run, so the
# work folder is cleared first. The flow variables of a run override those of
# syn/config.mk.
PNR_RESULTS = $(1)/results/asap7/$(LAYOUT_NICKNAME)/base
define PNR
rm -rf $(3)
mkdir -p $(call PNR_RESULTS,$(3))
cp $(1) $(call PNR_RESULTS,$(3))/1_2_yosys.v
cp $(2) $(call PNR_RESULTS,$(3))/1_2_yosys.sdc
$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(3) OPENROAD_EXE=$(PNR_TOOL) SYNTH_NETLIST_FILES=$(1) NUM_CORES=$(NPROC) \
	-o $(call PNR_RESULTS,$(3))/1_2_yosys.v -o $(call PNR_RESULTS,$(3))/1_2_yosys.sdc $(5) $(4)
endef

PNR_REPORTS = $(1)/reports/asap7/$(LAYOUT_NICKNAME)/base

# EQUIVALENCE
# $(call EQ,top,file list,netlist,stages folder,work folder,reference
# flags or empty). The checker refuses inputs in its own folder and paths
# through symbolic links, so the inputs are copied one level down and it runs
# in the real folder. Only exit 0 is a pass, and exit 2 (no answer) can hide
# a real fault.
#
# The reset is named so that registers which synthesis merged or found
# constant out of reset still have partners. The run fails where the
# findings of the reference name an x (x, undriven, full_case or
# parallel_case), so that golden_x stays free and no x of the RTL is taken
# as a don't-care.
#
# The control rule is off because, with it on, the checker refuses the ladder
# of synthesis stages (a control hazard at the reset synchronizer) and the
# layout build gives no answer within 45 minutes. Plain controls are asked
# for in its place, so the netlist's clock and clears must still come through
# buffers and the synchronizer alone.
EQ_BUDGET ?= 3600
EQ_RESET_CYCLES ?= 2
define EQ
rm -rf $(5)/in
mkdir -p $(5)/in
cp $(3) $(5)/in/net.v
cp -r $(4) $(5)/in/stages
$(SYNTH_TOOL) ref --top $(1) $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) $(6) --findings $(5)/in/findings.txt \
	-o $(5)/in/ref.v -F $(2)
if grep -E '^(x|undriven|full_case|parallel_case) ' $(5)/in/findings.txt; then \
	echo "$(5)/in/findings.txt: the reference holds x (lines above)"; exit 1; fi
printf '%s\n' \
	"input_paths:" \
	"  - ['in/ref.v', 'in/ref.v.boxes']" \
	"  - ['in/net.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(1)'" \
	"verilog_design2_top: '$(1)'" \
	"liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))]" \
	"mode: replace" \
	"control_rule: off" \
	"controls: plain" \
	"reset: {rst_ni: 0}" \
	"reset_cycles: $(EQ_RESET_CYCLES)" \
	"golden_x: free" \
	"coarse_cells: true" \
	"clock: ['clk_i']" \
	"hints: ['in/stages']" \
	"report_json: 'report.json'" \
	"threads: $(NPROC)" \
	"budget_wall_s: $(EQ_BUDGET)" > $(5)/job.yaml
cd $$(realpath $(5)) && $(EQ_TOOL) --config job.yaml 2>&1 | tee eq.log; exit $${PIPESTATUS[0]}
endef

# BOXED EQUIVALENCE
# $(call EQ_BOXED,top,file list,netlist,stages folder,work folder,black
# boxes). The reference keeps the named modules as black boxes (--blackbox),
# one box per set of parameters (name__HASH). The netlist must keep them as
# modules (SYNTH_KEEP). tools/box_netlist.py drops their bodies from a copy
# of it and gives each instance the box that the reference has under the
# same instance name. It fails where an instance of one side has no partner
# on the other. The proof is then that of the EQ recipe, whose reference
# takes the same boxes, and the pass line counts the boxes compared at their
# pins. The stages of synthesis do not name the boxes, so the checker leaves
# them out of its search ("ladder left out").
EQ_BOX_FLAGS = $(foreach module,$(1),--blackbox $(module))
define EQ_BOXED
mkdir -p $(5)/boxed
$(SYNTH_TOOL) ref --top $(1) $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) $(call EQ_BOX_FLAGS,$(6)) \
	-o $(5)/boxed/ref.v -F $(2) > $(5)/boxed/ref.log 2>&1 || { tail -20 $(5)/boxed/ref.log; exit 1; }
python3 tools/box_netlist.py $(3) $(5)/boxed/ref.v $(5)/boxed/net.v $(6) > $(5)/boxed/boxes.txt || { cat $(5)/boxed/boxes.txt; exit 1; }
$(call EQ,$(1),$(2),$(5)/boxed/net.v,$(4),$(5),$(call EQ_BOX_FLAGS,$(6)))
endef

comma := ,
space := $(subst ,, )

# RANDOM START STATE
# Registers and memories of the design start from random two-state values.
SIM_RANDOM_INIT ?= --two-state=random:1 --two-state-module lve_top
