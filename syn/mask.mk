# MASKED UNITS
# Each unit of MASK_UNITS, and each unmasked unit of MASK_BASE_UNITS that it
# is set against, is synthesized and timed at the slow corner as make synth
# does. make mask-synth-NAME runs one of them and fails unless it meets the
# clock, and make mask-figures prints the cells, registers and slack of all.
MASK_UNITS ?= mask_sbox mask_round mask_pipe mask_core rng mc
MASK_BASE_UNITS ?= mask_base_sbox mask_base_round aes_pipe
MASK_SYNTH := $(BUILD)/synth-mask
MASK_FILES ?= $(RTL_FILES)

# The management unit is the ONU build's, whose core is masked.
MASK_FILES_mc = $(ONU_UNIT_FILES)

# $(call mask_netlist,unit)
mask_netlist = $(MASK_SYNTH)/lve_unit_$(1)/lve_unit_$(1).v

.PHONY: mask-synth mask-figures mask-unchanged cone cone-bug \
	$(addprefix mask-synth-,$(MASK_UNITS) $(MASK_BASE_UNITS))

# $(call mask_synth_rules,unit,file list,synthesis folder)
define mask_synth_rules
$(3)/lve_unit_$(1).v: $(wildcard rtl/*.sv) $(2) $(SDC) tools/tools.mk
	@rm -rf $(3)
	@mkdir -p $(3)
	$$(call SYNTH,lve_unit_$(1),$(2),$(SDC),$(3)) > $(3)/synth.log 2>&1 \
	  || { tail -20 $(3)/synth.log; rm -f $$@; exit 1; }

mask-synth-$(1): $(3)/lve_unit_$(1).v
	@python3 tools/synth_figures.py $(3)/synth.log
	@$$(call SYNTH_MET,$(3)/synth.log)
endef
$(foreach unit,$(MASK_UNITS) $(MASK_BASE_UNITS),$(eval $(call mask_synth_rules,$(unit),\
	$(or $(MASK_FILES_$(unit)),$(MASK_FILES)) syn/units/lve_unit_$(unit).sv,$(MASK_SYNTH)/lve_unit_$(unit))))

# Every unit runs, and the table is printed even where one misses the clock.
mask-synth:
	@+status=0; for unit in $(MASK_UNITS) $(MASK_BASE_UNITS); do \
	  $(MAKE) --no-print-directory mask-synth-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory mask-figures || status=1; exit $$status

mask-figures:
	python3 tools/synth_figures.py $(foreach unit,$(MASK_UNITS) $(MASK_BASE_UNITS),\
	  $(MASK_SYNTH)/lve_unit_$(unit)/synth.log)

# UNMASKED NETLIST
# The unmasked pipeline unit is synthesized with and without the kept share
# modules, and the two netlists must be the same file.
MASK_UNCHANGED := $(BUILD)/mask-unchanged

$(MASK_UNCHANGED)/plain/lve_unit_aes_pipe.v: SYNTH_KEEP =

$(MASK_UNCHANGED)/%/lve_unit_aes_pipe.v: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	$(call SYNTH,lve_unit_aes_pipe,$(RTL_FILES) syn/units/lve_unit_aes_pipe.sv,$(SDC),$(@D)) \
	  > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }

mask-unchanged: $(MASK_UNCHANGED)/kept/lve_unit_aes_pipe.v $(MASK_UNCHANGED)/plain/lve_unit_aes_pipe.v
	cmp $(MASK_UNCHANGED)/kept/lve_unit_aes_pipe.v $(MASK_UNCHANGED)/plain/lve_unit_aes_pipe.v
	cmp $(MASK_UNCHANGED)/kept/lve_unit_aes_pipe.stat $(MASK_UNCHANGED)/plain/lve_unit_aes_pipe.stat
	@echo "mask-unchanged: the unmasked pipeline unit gives the same netlist with and without kept share modules"

# CONE CHECK
# The fan-in cones of the share registers in the netlists of the masked
# S-box, round and pipeline units, by the queries of synthesis. In the
# pipeline and core units, no cone may start at both a key and a block input
# bit. Any violation, unparsed report line, empty cone or missing report
# fails.
CONE_SUITES ?= sbox:mask_sbox round:mask_round pipe:mask_pipe core:mask_core
CONE_WORK := $(BUILD)/cone

# $(call cone_run,suite,netlist,top,report)
cone_run = rm -f $(4); $(call CONE_CHECK,$(4),$(2),$(3),$(1)) > $(4).log 2>&1; \
	python3 tools/cone_report.py $(1) $(4) $(4).log $$?

cone: $(foreach run,$(CONE_SUITES),$(call mask_netlist,$(lastword $(subst :, ,$(run)))))
	@mkdir -p $(CONE_WORK)
	@status=0; $(foreach run,$(CONE_SUITES),\
	  $(call cone_run,$(firstword $(subst :, ,$(run))),$(call mask_netlist,$(lastword $(subst :, ,$(run)))),\
	    lve_unit_$(lastword $(subst :, ,$(run))),$(CONE_WORK)/$(firstword $(subst :, ,$(run))).rpt) \
	  || status=1;) exit $$status

# The same rules on the routed netlist of the ONU's round unit, which
# make pnr-onu-mask_round leaves.
CONE_ROUTED = $(call PNR_RESULTS,$(PNR_ONU_WORK)/mask_round)/6_final.v

.PHONY: cone-layout

cone-layout:
	@[ -f $(CONE_ROUTED) ] || { echo "cone-layout: no routed netlist at $(CONE_ROUTED)"; exit 1; }
	@mkdir -p $(CONE_WORK)
	@$(call cone_run,round,$(CONE_ROUTED),lve_unit_mask_round,$(CONE_WORK)/round_routed.rpt)

# DELIBERATE TEST BUGS
# Each bug is applied to its own copy of the RTL in the build folder, and
# cone-bug passes only if the check fails on the netlist of that copy in
# every unit listed for the bug, by a violation of the rule named with it.
#
# In the cube copy, share 0 of both cubic layers is given share 0 beside
# share 1, its missing share. In the entry copy, the key is added to the
# block before the split, as the entry once did, so the first AddRoundKey is
# formed in clear.
CONE_BUG := $(BUILD)/cone-bug
CONE_BUGS := cube entry
CONE_BUG_FILES_cube := lve_mask_cube.sv
CONE_BUG_SED_cube := s/share_i({share_i\[3\], share_i\[2\], share_i\[1\]})/share_i({share_i[3], share_i[2], share_i[1] ^ share_i[0]})/
CONE_BUG_UNITS_cube ?= mask_sbox:layer1 mask_round:layer1
CONE_BUG_FILES_entry := lve_mask_pipe.sv lve_aes_core.sv
CONE_BUG_SED_entry := s/in_valid_i ? in_block_i :/in_valid_i ? in_block_i ^ in_key_i :/; s/start_i ? block_i :/start_i ? block_i ^ key_i :/
CONE_BUG_UNITS_entry ?= mask_core:entry mask_pipe:entry

CONE_BUG_RUNS := $(foreach bug,$(CONE_BUGS),$(foreach run,$(CONE_BUG_UNITS_$(bug)),$(bug)-$(firstword $(subst :, ,$(run)))))

.PHONY: cone-bug-rtl $(addprefix cone-bug-,$(CONE_BUG_RUNS))

cone-bug: cone-bug-rtl
	@+status=0; for run in $(CONE_BUG_RUNS); do \
	  $(MAKE) --no-print-directory cone-bug-$$run || status=1; \
	done; exit $$status

cone-bug-rtl:
	@rm -rf $(CONE_BUG)
	@$(foreach bug,$(CONE_BUGS),mkdir -p $(CONE_BUG)/$(bug)/rtl && \
	  cp rtl/*.sv rtl/lve.f $(CONE_BUG)/$(bug)/rtl/ && \
	  sed -i '$(CONE_BUG_SED_$(bug))' $(addprefix $(CONE_BUG)/$(bug)/rtl/,$(CONE_BUG_FILES_$(bug))) && \
	  for file in $(CONE_BUG_FILES_$(bug)); do \
	    ! cmp -s rtl/$$file $(CONE_BUG)/$(bug)/rtl/$$file \
	      || { echo "cone-bug: the $(bug) test bug did not apply to $$file"; exit 1; }; \
	  done &&) true

# $(call cone_bug_rules,bug,unit,rule)
define cone_bug_rules
cone-bug-$(1)-$(2): SUITE = $(subst mask_,,$(2))
cone-bug-$(1)-$(2): WORK = $(CONE_BUG)/$(1)/lve_unit_$(2)
cone-bug-$(1)-$(2):
	@[ -f $(CONE_BUG)/$(1)/rtl/lve.f ] || { echo "cone-bug: no $(1) copy of the RTL"; exit 1; }
	@rm -rf $$(WORK)
	@mkdir -p $$(WORK)
	$$(call SYNTH,lve_unit_$(2),$(CONE_BUG)/$(1)/rtl/lve.f syn/units/lve_unit_$(2).sv,$(SDC),$$(WORK)) \
	  > $$(WORK)/synth.log 2>&1 || { tail -20 $$(WORK)/synth.log; exit 1; }
	@$$(call cone_run,$$(SUITE),$$(WORK)/lve_unit_$(2).v,lve_unit_$(2),$$(WORK)/cone.rpt); status=$$$$?; \
	if [ $$$$status -eq 1 ] && grep -qE '^(rule|inputs) $(3) .* violations [1-9]' $$(WORK)/cone.rpt; then \
	  echo "cone-bug: the check finds the $(1) test bug in $(2) by rule $(3), as it must"; \
	elif [ $$$$status -eq 1 ]; then echo "cone-bug: the check fails $(2), but not by rule $(3)"; exit 1; \
	elif [ $$$$status -eq 0 ]; then echo "cone-bug: the check passes $(2) despite the $(1) test bug"; exit 1; \
	else echo "cone-bug: the check cannot judge $(2)"; exit 1; fi
endef
$(foreach bug,$(CONE_BUGS),$(foreach run,$(CONE_BUG_UNITS_$(bug)),$(eval $(call cone_bug_rules,$(bug),$(firstword $(subst :, ,$(run))),$(lastword $(subst :, ,$(run)))))))

# STAGES OF THE MASKED ROUND
# The worst path into the layer registers (stage A) and out of them (stage B),
# with its levels, in the S-box and round units.
MASK_STAGE_UNITS ?= mask_sbox mask_round

.PHONY: mask-stages

mask-stages: $(foreach unit,$(MASK_STAGE_UNITS),$(call mask_netlist,$(unit)))
	@status=0; $(foreach unit,$(MASK_STAGE_UNITS),\
	  $(call STAGE_TIMING,$(MASK_SYNTH)/lve_unit_$(unit)/stages.txt,$(call mask_netlist,$(unit)),\
	    lve_unit_$(unit),$(SDC)) > $(MASK_SYNTH)/lve_unit_$(unit)/stages.log 2>&1 \
	  && cat $(MASK_SYNTH)/lve_unit_$(unit)/stages.txt || { tail -5 $(MASK_SYNTH)/lve_unit_$(unit)/stages.log; status=1; };) \
	exit $$status
