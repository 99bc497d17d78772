# LEAKAGE TEST
# Fixed-versus-random t-test of the masked pipeline and the masked core, each
# at the two LEAK_SEEDS, judged by the two-run rule. The pipeline runs in the
# simulator and the core in Verilator, the faster tool for each. LEAK_TOOL_pipe
# and LEAK_TOOL_core take sim or verilator.
BUILD ?= build
NPROC ?= $(shell nproc)
VERILATOR ?= verilator
PASS_LINE ?= ^[0-9]+ passed, 0 failed$$

LEAK_DIR := dv/unit/leak
LEAK_BUILD = $(BUILD)/leak
LEAK_SEEDS ?= 1 2
LEAK_PER_CLASS ?= 100000
LEAK_TOOL_pipe ?= sim
LEAK_TOOL_core ?= verilator
LEAK_UNITS := pipe core
LEAK_BUGS := entry refresh
LEAK_REGISTERS := $(LEAK_DIR)/registers.txt

LEAK_RTL_pipe := lve_pkg.sv lve_mask_cube_share.sv lve_mask_cube.sv lve_mask_sbox.sv \
	lve_mask_round.sv lve_mask_pipe.sv lve_rng.sv
LEAK_RTL_core := lve_pkg.sv lve_aes_sbox.sv lve_aes_round.sv lve_mask_cube_share.sv \
	lve_mask_cube.sv lve_mask_sbox.sv lve_mask_round.sv lve_aes_core.sv lve_rng.sv

LEAK_DPI_SRCS := $(LEAK_DIR)/lve_leak.c dv/unit/aes/lve_aes_ref.c
LEAK_DPI = $(LEAK_BUILD)/dpi.so
LEAK_VERILATOR_FLAGS = --binary --timing --assert --x-assign unique --x-initial unique \
	-j $(NPROC) -Wno-fatal -Wno-lint -Wno-style \
	-MAKEFLAGS "-j $(NPROC) OPT_FAST=-O2 OPT_GLOBAL=-O2"

.PHONY: leakage leakage-bugs leakage-self leakage-registers \
	$(foreach unit,$(LEAK_UNITS),leakage-$(unit)) \
	$(foreach bug,$(LEAK_BUGS),leakage-bug-$(bug))

$(LEAK_DPI): $(LEAK_DPI_SRCS)
	@mkdir -p $(@D)
	$(CC) -O2 -fPIC -shared -o $@ $^ -lcrypto -lm

# SELF-CHECK
# A clear register must leak, a two-share one must not, and the t of the
# accumulator must match the testbench's own. It also runs in make test.
TESTS += leak_self
leak_self_FILES := $(LEAK_DIR)/self.f
leak_self_TOP := lve_leak_self_tb
leak_self_SEEDS := 1
leak_self_DPI_SRCS := $(LEAK_DIR)/lve_leak.c
leak_self_DPI_LIBS := -lm
leak_self_PLUSARGS = +LEAK_OUT=$(abspath $(BUILD))/test/leak_self/self.t

$(LEAK_BUILD)/self.result: $(LEAK_DPI) FORCE
	@mkdir -p $(@D)
	@if $(call SIM,$(LEAK_DIR)/self.f,lve_leak_self_tb,1,$(LEAK_DPI),+LEAK_OUT=$(abspath $(LEAK_BUILD)/self.t)) \
	    > $(LEAK_BUILD)/self.log 2>&1 && grep -Eq '$(PASS_LINE)' $(LEAK_BUILD)/self.log; \
	  then echo pass > $@; else echo fail > $@; fi

leakage-self: $(LEAK_BUILD)/self.result
	@cat $(LEAK_BUILD)/self.log | grep -E '^leak|passed'; grep -qx pass $<

# REGISTER LIST
# Every register of the masked units must be tested or listed public.
$(LEAK_BUILD)/registers.result: FORCE
	@mkdir -p $(@D)
	@if python3 $(LEAK_DIR)/lve_leak_registers.py --rtl rtl --list $(LEAK_REGISTERS) \
	    --tb pipe=$(LEAK_DIR)/lve_leak_pipe_tb.sv --tb core=$(LEAK_DIR)/lve_leak_core_tb.sv \
	    > $(LEAK_BUILD)/registers.log 2>&1; \
	  then echo pass > $@; else echo fail > $@; fi; cat $(LEAK_BUILD)/registers.log

leakage-registers: $(LEAK_BUILD)/registers.result
	@grep -qx pass $<

# DELIBERATE TEST BUGS
# These copies carry deliberate test bugs and exist only under the build
# folder. Each copy of rtl/ takes one sed expression on the files named, and
# the lines that it must change are counted before and after.
# entry: the entry split of the pipeline and the core takes zero masks.
# refresh: the rounds of the pipeline and the core take zero refresh bits. It
# shows on the S-box output shares only, because stage B adds a masked key
# share before any register.
LEAK_BUG_entry_FILES := lve_mask_pipe.sv lve_aes_core.sv
LEAK_BUG_entry_FIND := mask_rand_i\.\(state\|key\)\[share-1\]
LEAK_BUG_entry_SED := s/$(LEAK_BUG_entry_FIND)/'0/g
LEAK_BUG_entry_LINES := 4

LEAK_BUG_refresh_FILES := lve_mask_pipe.sv lve_aes_core.sv
LEAK_BUG_refresh_FIND := (mask_rand_i\.refresh)
LEAK_BUG_refresh_SED := s/$(LEAK_BUG_refresh_FIND)/('0)/
LEAK_BUG_refresh_LINES := 1

$(foreach bug,$(LEAK_BUGS),$(LEAK_BUILD)/$(bug)/rtl/lve.f): $(LEAK_BUILD)/%/rtl/lve.f: \
	  $(wildcard rtl/*.sv rtl/*.f) $(LEAK_DIR)/leak.mk
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@cp -r rtl/. $(@D)/
	@for file in $(LEAK_BUG_$*_FILES); do \
	  count=$$(grep -c "$(LEAK_BUG_$*_FIND)" $(@D)/$$file); \
	  if [ "$$count" != $(LEAK_BUG_$*_LINES) ]; then \
	    echo "leakage-bugs: $* finds $$count lines in $$file, expected $(LEAK_BUG_$*_LINES)"; \
	    rm -rf $(@D); exit 1; fi; \
	  sed -i "$(LEAK_BUG_$*_SED)" $(@D)/$$file; \
	  if grep -q "$(LEAK_BUG_$*_FIND)" $(@D)/$$file; then \
	    echo "leakage-bugs: $* left $$file unchanged"; rm -rf $(@D); exit 1; fi; \
	done

# RUNS
# $(call leak_run_rules,variant,unit). The variant clean reads rtl/, and a
# bug reads its copy. Each run leaves its log, its points and its time.
LEAK_RTL_DIR = $(if $(filter clean,$(1)),rtl,$(LEAK_BUILD)/$(1)/rtl)

define leak_run_rules
$(LEAK_BUILD)/$(1)/$(2).f: $(if $(filter clean,$(1)),,$(LEAK_BUILD)/$(1)/rtl/lve.f) \
	  $(LEAK_DIR)/leak.mk
	@mkdir -p $$(@D)
	@printf '%s\n' $$(abspath $$(addprefix $(call LEAK_RTL_DIR,$(1))/,$$(LEAK_RTL_$(2))) \
	  $(LEAK_DIR)/lve_leak_$(2)_tb.sv) > $$@

$(LEAK_BUILD)/$(1)/verilator-$(2)/V$(2): $(LEAK_BUILD)/$(1)/$(2).f $(LEAK_DPI_SRCS) \
	  $(LEAK_DIR)/lve_leak_$(2)_tb.sv $(if $(filter clean,$(1)),$$(addprefix rtl/,$$(LEAK_RTL_$(2))))
	@mkdir -p $$(@D)
	@echo "leakage: verilator build of $(2) ($(1))"
	@start=$$$$(date +%s); \
	  $$(VERILATOR) $$(LEAK_VERILATOR_FLAGS) -F $$< --top-module lve_leak_$(2)_tb -Mdir $$(@D) \
	    -o V$(2) $$(abspath $$(LEAK_DPI_SRCS)) -LDFLAGS "-lcrypto" > $$(@D)/build.log 2>&1 \
	    || { tail -20 $$(@D)/build.log; rm -f $$@; exit 1; }; \
	  echo "leakage: verilator build of $(2) ($(1)): $$$$(( $$$$(date +%s) - start )) s"

$(foreach seed,$(LEAK_SEEDS),$(LEAK_BUILD)/$(1)/$(2)-$(seed).log): $(LEAK_BUILD)/$(1)/$(2)-%.log: \
	  $(LEAK_BUILD)/$(1)/$(2).f $(LEAK_DPI) \
	  $(if $(filter verilator,$(LEAK_TOOL_$(2))),$(LEAK_BUILD)/$(1)/verilator-$(2)/V$(2)) FORCE
	@start=$$$$(date +%s); \
	  points=$$(abspath $$(@:.log=.t)); rm -f $$$$points; \
	  if [ "$$(LEAK_TOOL_$(2))" = verilator ]; then \
	    $(LEAK_BUILD)/$(1)/verilator-$(2)/V$(2) +verilator+seed+$$* +verilator+rand+reset+2 \
	      +PER_CLASS=$$(LEAK_PER_CLASS) +LEAK_OUT=$$$$points > $$@.run 2>&1; \
	  else \
	    $$(call SIM,$(LEAK_BUILD)/$(1)/$(2).f,lve_leak_$(2)_tb,$$*,$(LEAK_DPI),+PER_CLASS=$$(LEAK_PER_CLASS) +LEAK_OUT=$$$$points) \
	      > $$@.run 2>&1; \
	  fi; \
	  echo $$$$(( $$$$(date +%s) - start )) > $$(@:.log=.time); mv $$@.run $$@; \
	  echo "leakage: $(2) ($(1)) seed $$* in $$(LEAK_TOOL_$(2)): $$$$(cat $$(@:.log=.time)) s, $$$$(grep -cE '$$(PASS_LINE)' $$@) pass line"
endef
$(foreach variant,clean $(LEAK_BUGS),$(foreach unit,$(LEAK_UNITS), \
	$(eval $(call leak_run_rules,$(variant),$(unit)))))

LEAK_LOGS = $(foreach unit,$(LEAK_UNITS),$(foreach seed,$(LEAK_SEEDS),$(LEAK_BUILD)/$(1)/$(unit)-$(seed).log))

# $(call LEAK_JUDGE,variant,units,clean or leak,extra result files)
LEAK_JUDGE = python3 $(LEAK_DIR)/lve_leak_judge.py --dir $(LEAK_BUILD)/$(1) --label leakage-$(1) \
	--units $(2) --seeds $(LEAK_SEEDS) --expect $(3) --registers $(LEAK_REGISTERS) \
	$(foreach result,$(4),--result $(notdir $(basename $(result)))=$(result))

# TARGETS
# leakage passes if neither unit leaks, leakage-bugs if both units leak on
# each copy. The runs go side by side, LEAK_JOBS at once, and a run that
# fails still leaves the others to finish. leakage-pipe, leakage-core and
# leakage-bug-NAME run a part.
LEAK_JOBS ?= 4
LEAK_CHECKS = $(LEAK_BUILD)/self.result $(LEAK_BUILD)/registers.result

leakage:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j $(LEAK_JOBS) -k $(LEAK_CHECKS) $(call LEAK_LOGS,clean) || true
	@$(call LEAK_JUDGE,clean,$(LEAK_UNITS),clean,$(LEAK_CHECKS))

$(foreach unit,$(LEAK_UNITS),leakage-$(unit)): leakage-%: \
	  $(foreach seed,$(LEAK_SEEDS),$(LEAK_BUILD)/clean/%-$(seed).log)
	@$(call LEAK_JUDGE,clean,$*,clean,)

leakage-bugs:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j $(LEAK_JOBS) -k \
	  $(foreach bug,$(LEAK_BUGS),$(call LEAK_LOGS,$(bug))) || true
	@status=0; for bug in $(LEAK_BUGS); do \
	  python3 $(LEAK_DIR)/lve_leak_judge.py --dir $(LEAK_BUILD)/$$bug --label leakage-$$bug \
	    --units $(LEAK_UNITS) --seeds $(LEAK_SEEDS) --expect leak --registers $(LEAK_REGISTERS) \
	    > $(LEAK_BUILD)/$$bug/judge.log || status=1; \
	  grep -v ' passed, ' $(LEAK_BUILD)/$$bug/judge.log; \
	done; \
	cat $(foreach bug,$(LEAK_BUGS),$(LEAK_BUILD)/$(bug)/judge.log) | \
	  awk '/^[0-9]+ passed, [0-9]+ failed$$/ { passed += $$1; failed += $$3 } \
	    END { printf "%d passed, %d failed\n", passed, failed }'; exit $$status

$(foreach bug,$(LEAK_BUGS),leakage-bug-$(bug)): leakage-bug-%: \
	  $(foreach unit,$(LEAK_UNITS),$(foreach seed,$(LEAK_SEEDS),$(LEAK_BUILD)/%/$(unit)-$(seed).log))
	@$(call LEAK_JUDGE,$*,$(LEAK_UNITS),leak,)
