# LAYOUT
# Every unit of the layout build is laid out on its own by make pnr (or the
# units named in PNR_UNITS), and the whole build by make pnr-whole. make
# pnr-onu and make pnr-25g lay out the units of the ONU and 25G builds
# (PNR_ONU_UNITS, PNR_25G_UNITS) in folders of their own. Each run
# synthesizes its top, takes it through the stock flow from syn/config.mk and
# syn/lve.sdc, proves the routed netlist equal to the RTL and checks the
# layout. A unit of one direction is laid out in the direction
# with the larger build, or for the ONU the direction that is new to it
# (syn/units).
PNR_UNITS ?= intake port_ctrl cb_gen ks_sched aes_pipe combine err_stats regs mc
PNR_WORK := $(CURDIR)/$(BUILD)/pnr
LAYOUT_SYNTH := $(BUILD)/synth/$(LAYOUT_TOP)
LAYOUT_WORK := $(PNR_WORK)/whole

# The AES pipeline takes no configuration, so the 25G build's is the layout
# build's. The ONU's pipelines are masked, and a whole masked pipeline is too
# large for one layout, so its unit is one masked round (mask_round), and the
# masked pipeline is synthesized and timed whole (syn/mask.mk). The mask
# generator (rng) is a unit of the ONU build alone.
PNR_ONU_UNITS ?= intake port_ctrl cb_gen ks_sched combine err_stats regs mc mask_round rng
PNR_ONU_WORK := $(CURDIR)/$(BUILD)/pnr-onu
ONU_UNIT_FILES := syn/units/lve_unit_onu.f
PNR_25G_UNITS ?= intake port_ctrl cb_gen ks_sched combine err_stats regs mc
PNR_25G_WORK := $(CURDIR)/$(BUILD)/pnr-25g
UNIT_25G_FILES := syn/units/lve_unit_25g.f

# $(call pnr_top,run), $(call pnr_files,run), $(call pnr_synth,run)
pnr_top = $(if $(filter whole,$(1)),$(LAYOUT_TOP),lve_unit_$(1))
pnr_files = $(RTL_FILES) $(if $(filter whole,$(1)),$(LAYOUT_FILES),syn/units/lve_unit_$(1).sv)
pnr_synth = $(BUILD)/synth/$(call pnr_top,$(1))
pnr_check_args = $(foreach run,$(2),--run $(run) $(call PNR_REPORTS,$(1)/$(run)) \
	$(call PNR_RESULTS,$(1)/$(run)))

# Flow variables of one run, by its target without pnr- (intake, onu-intake).
# A unit's die is sized from its own netlist by the utilization of config.mk.
PNR_VARIABLES = DESIGN_NAME=$(2) $(PNR_VARIABLES_$(patsubst pnr-%,%,$(1)))

# The 25G register unit is sized at 30 %, because its 2,789 ports (the five
# pipelines' results and counts, the management unit's request and response)
# need more edge than a die at 40 % of its cells has.
PNR_VARIABLES_25g-regs = CORE_UTILIZATION=30

.PHONY: pnr pnr-onu pnr-25g $(addprefix pnr-,$(PNR_UNITS) whole) $(addprefix pnr-onu-,$(PNR_ONU_UNITS)) \
	$(addprefix pnr-25g-,$(PNR_25G_UNITS))

# $(call pnr_rules,target,run,top,file list,synthesis folder,work folder,
# equivalence folder)
define pnr_rules
$(1):
	@mkdir -p $(5) $(6)
	$$(call SYNTH,$(3),$(4),$(SDC),$(5)) \
	  > $(5)/synth.log 2>&1 || { tail -20 $(5)/synth.log; exit 1; }
	@grep 'FLOW-040' $(5)/synth.log
	@$$(call SYNTH_CLOCKED,$(5)/synth.log)
	@date +%s > $(6)/$(2).start
	$$(call PNR,$(abspath $(5)/$(3).v),$(SDC),$(6)/$(2),finish,$(call PNR_VARIABLES,$(1),$(3))) \
	  > $(6)/$(2).log 2>&1 || { tail -30 $(6)/$(2).log; exit 1; }
	@echo "wall $$$$(( $$$$(date +%s) - $$$$(cat $(6)/$(2).start) ))" \
	  > $(call PNR_REPORTS,$(6)/$(2))/6_wall.rpt
	$$(call EQ,$(3),$(4),$(call PNR_RESULTS,$(6)/$(2))/6_final.v,$(5)/stages,$(7))
	python3 syn/check_layout.py $(call pnr_check_args,$(6),$(2))
endef
$(foreach run,$(PNR_UNITS) whole,$(eval $(call pnr_rules,pnr-$(run),$(run),$(call pnr_top,$(run)),\
	$(call pnr_files,$(run)),$(call pnr_synth,$(run)),$(PNR_WORK),$(BUILD)/eq/$(call pnr_top,$(run)))))
$(foreach run,$(PNR_ONU_UNITS),$(eval $(call pnr_rules,pnr-onu-$(run),$(run),lve_unit_$(run),\
	$(ONU_UNIT_FILES) syn/units/lve_unit_$(run).sv,$(BUILD)/synth-onu/lve_unit_$(run),$(PNR_ONU_WORK),\
	$(BUILD)/eq-onu/lve_unit_$(run))))
$(foreach run,$(PNR_25G_UNITS),$(eval $(call pnr_rules,pnr-25g-$(run),$(run),lve_unit_$(run),\
	$(UNIT_25G_FILES) syn/units/lve_unit_$(run).sv,$(BUILD)/synth-25g/lve_unit_$(run),$(PNR_25G_WORK),\
	$(BUILD)/eq-25g/lve_unit_$(run))))

# Every unit runs, and the table of all of them is printed, even where one
# fails.
# $(call pnr_all,target prefix,units,work folder)
pnr_all = status=0; for unit in $(2); do \
	  $(MAKE) --no-print-directory $(1)$$unit || status=1; \
	done; \
	python3 syn/check_layout.py $(call pnr_check_args,$(3),$(2)) || status=1; \
	exit $$status

pnr:
	@+$(call pnr_all,pnr-,$(PNR_UNITS),$(PNR_WORK))

pnr-onu:
	@+$(call pnr_all,pnr-onu-,$(PNR_ONU_UNITS),$(PNR_ONU_WORK))

pnr-25g:
	@+$(call pnr_all,pnr-25g-,$(PNR_25G_UNITS),$(PNR_25G_WORK))

# The proof alone, on a netlist of the layout build that is already there, by
# default the routed one. EQ_STAGES must hold the stages of the synthesis run
# that the netlist came from.
EQ_NETLIST ?= $(call PNR_RESULTS,$(LAYOUT_WORK))/6_final.v
EQ_STAGES ?= $(LAYOUT_SYNTH)/stages

eq-layout:
	@[ -f $(EQ_NETLIST) ] || { echo "eq-layout: no netlist at $(EQ_NETLIST)"; exit 1; }
	@[ -d $(EQ_STAGES) ] || { echo "eq-layout: no synthesis stages at $(EQ_STAGES)"; exit 1; }
	$(call EQ,$(LAYOUT_TOP),$(RTL_FILES) $(LAYOUT_FILES),$(EQ_NETLIST),$(EQ_STAGES),$(BUILD)/eq/$(basename $(notdir $(EQ_NETLIST))))

# HIERARCHICAL PROOF
# make eq-hier proves the layout build in parts, for when the flat proof of
# the whole build gives no answer. Synthesis keeps every unit of
# EQ_HIER_UNITS as a module of its own, with the ports of its text and no
# logic across its border. The first part is the top's own logic with every
# such unit a black box, and each further part opens the instances of one
# unit while the others stay boxed. A box is compared at its pins, so the
# parts together prove this netlist equal to the RTL. It is a synthesis of
# its own and not the netlist that the layout flow reads. The AES pipeline,
# the management unit and the register unit take type parameters, which a
# black box cannot carry, so they are proved in every part.
EQ_HIER_UNITS ?= intake cb_gen combine port_ctrl ks_sched selftest err_stats
EQ_HIER_PARTS := top $(EQ_HIER_UNITS)
EQ_HIER_SYNTH := $(BUILD)/synth-hier/$(LAYOUT_TOP)
EQ_HIER_NETLIST := $(EQ_HIER_SYNTH)/$(LAYOUT_TOP).v
EQ_HIER_WORK := $(BUILD)/eq-hier
eq_hier_boxes = $(addprefix lve_,$(filter-out $(1),$(EQ_HIER_UNITS)))

.PHONY: eq-hier $(addprefix eq-hier-,$(EQ_HIER_PARTS))

$(EQ_HIER_NETLIST): SYNTH_KEEP += $(addprefix lve_,$(EQ_HIER_UNITS))
$(EQ_HIER_NETLIST): $(wildcard rtl/*.sv) $(LAYOUT_FILES) $(SDC)
	@mkdir -p $(@D)
	$(call SYNTH,$(LAYOUT_TOP),$(RTL_FILES) $(LAYOUT_FILES),$(SDC),$(EQ_HIER_SYNTH)) \
	  > $(EQ_HIER_SYNTH)/synth.log 2>&1 || { tail -20 $(EQ_HIER_SYNTH)/synth.log; exit 1; }

$(addprefix eq-hier-,$(EQ_HIER_PARTS)): eq-hier-%: $(EQ_HIER_NETLIST)
	$(call EQ_BOXED,$(LAYOUT_TOP),$(RTL_FILES) $(LAYOUT_FILES),$(EQ_HIER_NETLIST),$(EQ_HIER_SYNTH)/stages,$(EQ_HIER_WORK)/$*,$(call eq_hier_boxes,$*))

# Every part runs, and each one's result and time are printed, even where
# one fails.
eq-hier: $(EQ_HIER_NETLIST)
	@mkdir -p $(EQ_HIER_WORK)
	@sha256sum $(EQ_HIER_NETLIST)
	@status=0; for part in $(EQ_HIER_PARTS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory eq-hier-$$part > $(EQ_HIER_WORK)/$$part.log 2>&1; then result=pass; \
	  else result=fail; status=1; fi; \
	  echo "eq-hier-$$part: $$result in $$(( $$(date +%s) - start )) s ($(EQ_HIER_WORK)/$$part.log)"; \
	done; exit $$status
