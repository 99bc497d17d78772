# LAYOUT
# Every unit of the layout build is laid out on its own by make pnr (or the
# units named in PNR_UNITS), and the whole build by make pnr-whole. Each run
# synthesizes its top, takes it through the stock flow from syn/config.mk and
# syn/lve.sdc, proves the routed netlist equal to the RTL and checks the
# layout. A unit of one direction is laid out in the direction with the
# larger build (syn/units).
PNR_UNITS ?= intake port_ctrl cb_gen ks_sched aes_pipe combine err_stats regs
PNR_WORK := $(CURDIR)/$(BUILD)/pnr
LAYOUT_SYNTH := $(BUILD)/synth/$(LAYOUT_TOP)
LAYOUT_WORK := $(PNR_WORK)/whole

# $(call pnr_top,run), $(call pnr_files,run), $(call pnr_synth,run)
pnr_top = $(if $(filter whole,$(1)),$(LAYOUT_TOP),lve_unit_$(1))
pnr_files = $(RTL_FILES) $(if $(filter whole,$(1)),$(LAYOUT_FILES),syn/units/lve_unit_$(1).sv)
pnr_synth = $(BUILD)/synth/$(call pnr_top,$(1))
pnr_check_args = $(foreach run,$(1),--run $(run) $(call PNR_REPORTS,$(PNR_WORK)/$(run)) \
	$(call PNR_RESULTS,$(PNR_WORK)/$(run)))

# Flow variables of one run. A unit's die is sized from its own netlist by
# the utilization of config.mk.
PNR_VARIABLES = DESIGN_NAME=$(call pnr_top,$(1)) $(PNR_VARIABLES_$(1))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS) whole)

define pnr_rules
pnr-$(1):
	@mkdir -p $(call pnr_synth,$(1)) $(PNR_WORK) $(BUILD)/eq
	$$(call SYNTH,$(call pnr_top,$(1)),$(call pnr_files,$(1)),$(SDC),$(call pnr_synth,$(1))) \
	  > $(call pnr_synth,$(1))/synth.log 2>&1 || { tail -20 $(call pnr_synth,$(1))/synth.log; exit 1; }
	@grep 'FLOW-040' $(call pnr_synth,$(1))/synth.log
	@date +%s > $(PNR_WORK)/$(1).start
	$$(call PNR,$(abspath $(call pnr_synth,$(1))/$(call pnr_top,$(1)).v),$(SDC),$(PNR_WORK)/$(1),finish,$(call PNR_VARIABLES,$(1))) \
	  > $(PNR_WORK)/$(1).log 2>&1 || { tail -30 $(PNR_WORK)/$(1).log; exit 1; }
	@echo "wall $$$$(( $$$$(date +%s) - $$$$(cat $(PNR_WORK)/$(1).start) ))" \
	  > $(call PNR_REPORTS,$(PNR_WORK)/$(1))/6_wall.rpt
	$$(call EQ,$(call pnr_top,$(1)),$(call pnr_files,$(1)),$(call PNR_RESULTS,$(PNR_WORK)/$(1))/6_final.v,$(call pnr_synth,$(1))/stages,$(BUILD)/eq/$(call pnr_top,$(1)))
	python3 syn/check_layout.py $(call pnr_check_args,$(1))
endef
$(foreach run,$(PNR_UNITS) whole,$(eval $(call pnr_rules,$(run))))

# Every unit runs, and the table of all of them is printed, even where one
# fails.
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	python3 syn/check_layout.py $(call pnr_check_args,$(PNR_UNITS)) || status=1; \
	exit $$status

# The proof alone, on a netlist of the layout build that is already there, by
# default the routed one. EQ_STAGES must hold the stages of the synthesis run
# that the netlist came from.
EQ_NETLIST ?= $(call PNR_RESULTS,$(LAYOUT_WORK))/6_final.v
EQ_STAGES ?= $(LAYOUT_SYNTH)/stages

eq-layout:
	@[ -f $(EQ_NETLIST) ] || { echo "eq-layout: no netlist at $(EQ_NETLIST)"; exit 1; }
	@[ -d $(EQ_STAGES) ] || { echo "eq-layout: no synthesis stages at $(EQ_STAGES)"; exit 1; }
	$(call EQ,$(LAYOUT_TOP),$(RTL_FILES) $(LAYOUT_FILES),$(EQ_NETLIST),$(EQ_STAGES),$(BUILD)/eq/$(basename $(notdir $(EQ_NETLIST))))
