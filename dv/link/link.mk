# LINK TEST
# An OLT build and the ONU build back to back through a line model.
# test-link runs it on the RTL at its seeds in Verilator, and test-link-sim
# the same seeds in the simulator. test-link-dirbug runs it once in Verilator
# on a copy of the RTL with a deliberate bug (README.rst in dv/link) and
# passes only if the link test fails there with a keystream repeat. The file
# needs TB_MODEL_SRCS, so it is included after dv/tb/test.mk.
BUILD ?= build
LINK_BUILD := $(BUILD)/link
LINK_TOP := lve_link_top
LINK_SEEDS := 1 2
LINK_DIRBUG_SEED := 1
LINK_SOURCES := dv/link/link.mk dv/link/link.f dv/link/tb_link.f dv/link/lve_link_pkg.sv dv/link/lve_link_top.sv dv/tb/lve_tb_if.sv \
	dv/tb/lve_tb_pkg.sv
LINK_RTL := $(wildcard rtl/*.sv rtl/*.f rtl/macros/*.sv)
LINK_MODEL := $(TB_MODEL_SRCS) dv/model/lve_model.h include/lve_regs.h
LINK_ASSERT := --assert
LINK_FLAGS = --binary --timing $(LINK_ASSERT) --x-assign unique --x-initial unique \
	-j $(or $(NPROC),2) -Wno-fatal -Wno-lint -Wno-style \
	-MAKEFLAGS "-j $(or $(NPROC),2) OPT_FAST=-O1 OPT_GLOBAL=-O2"

.PHONY: test-link test-link-sim test-link-dirbug

# $(call LINK_VERILATE,RTL folder)
define LINK_VERILATE
@mkdir -p $(@D)
@echo "verilator build of the link test on $(1)"
@start=$$(date +%s); \
  $(VERILATOR) $(LINK_FLAGS) -F $(1)/lve.f -F $(1)/lve_macros_sim.f -F dv/link/link.f \
    --top-module $(LINK_TOP) -Mdir $(@D) -o Vlink $(abspath $(TB_MODEL_SRCS)) \
    -CFLAGS "-I$(abspath include) -I$(abspath dv/model)" -LDFLAGS "-lcrypto" \
    > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }; \
  echo "verilator build of the link test on $(1): $$(( $$(date +%s) - start )) s"
endef

$(LINK_BUILD)/rtl/Vlink: $(LINK_SOURCES) $(LINK_RTL) $(LINK_MODEL)
	$(call LINK_VERILATE,rtl)

# A run passes only if it exits 0 and ends with a line of passes and no failure.
test-link: $(LINK_BUILD)/rtl/Vlink
	@passed=0; failed=0; for seed in $(LINK_SEEDS); do \
	  log=$(LINK_BUILD)/link-$$seed.log; start=$$(date +%s); \
	  if $< +verilator+seed+$$seed $(VERILATOR_RUN_FLAGS) +SEED=$$seed > $$log 2>&1 \
	    && grep -Eq '$(PASS_LINE)' $$log; \
	  then result=pass; passed=$$((passed + 1)); else result=fail; failed=$$((failed + 1)); fi; \
	  echo "link seed $$seed: $$result in $$(( $$(date +%s) - start )) s ($$log)"; \
	  [ $$result = pass ] || grep -E '^(ERROR|%Error|%Fatal)' $$log | head -10; \
	done; \
	echo "test-link: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# The same runs in the simulator, on the RTL of rtl/.
test-link-sim: $(TB_MODEL)
	@mkdir -p $(LINK_BUILD)
	@passed=0; failed=0; for seed in $(LINK_SEEDS); do \
	  log=$(LINK_BUILD)/link-sim-$$seed.log; start=$$(date +%s); \
	  if $(call SIM,dv/link/tb_link.f,$(LINK_TOP),$$seed,$(TB_MODEL),+SEED=$$seed) > $$log 2>&1 \
	    && grep -Eq '$(PASS_LINE)' $$log; \
	  then result=pass; passed=$$((passed + 1)); else result=fail; failed=$$((failed + 1)); fi; \
	  echo "link seed $$seed in the simulator: $$result in $$(( $$(date +%s) - start )) s ($$log)"; \
	  [ $$result = pass ] || grep -E '^(ERROR|FATAL)' $$log | head -10; \
	done; \
	echo "test-link-sim: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# DELIBERATE TEST BUG
# The copy's CB generators build every counter block with the DS direction bit.
$(LINK_BUILD)/dirbug/rtl/lve.f: $(LINK_RTL)
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@cp -r rtl/. $(@D)/
	@sed -i 's/counter_block(DIR,/counter_block(lve_pkg::DIR_DS,/' $(@D)/lve_cb_gen.sv
	@grep -q 'counter_block(lve_pkg::DIR_DS,' $(@D)/lve_cb_gen.sv \
	  || { echo "test-link-dirbug: the direction argument was not found in lve_cb_gen.sv"; \
	       rm -rf $(@D); exit 1; }

# The CB generator asserts its own direction bit, so the copy is built without
# assertions, to leave the bug to the testbench.
$(LINK_BUILD)/dirbug/Vlink: LINK_ASSERT := --no-assert
$(LINK_BUILD)/dirbug/Vlink: $(LINK_BUILD)/dirbug/rtl/lve.f $(LINK_SOURCES) $(LINK_MODEL)
	$(call LINK_VERILATE,$(LINK_BUILD)/dirbug/rtl)

test-link-dirbug: $(LINK_BUILD)/dirbug/Vlink
	@log=$(LINK_BUILD)/dirbug-$(LINK_DIRBUG_SEED).log; \
	if $< +verilator+seed+$(LINK_DIRBUG_SEED) $(VERILATOR_RUN_FLAGS) +SEED=$(LINK_DIRBUG_SEED) \
	    > $$log 2>&1 && grep -Eq '$(PASS_LINE)' $$log; then \
	  echo "test-link-dirbug: the link test passed with the direction bit stuck at 0 ($$log)"; \
	  echo "test-link-dirbug: 0 passed, 1 failed"; exit 1; \
	elif grep -q '^keystream repeat:' $$log; then \
	  grep -m 1 '^keystream repeat:' $$log; \
	  echo "test-link-dirbug: 1 passed, 0 failed"; \
	else \
	  echo "test-link-dirbug: the link test failed without a keystream repeat ($$log)"; \
	  grep -E '^(ERROR|%Error|%Fatal)' $$log | head -5; \
	  echo "test-link-dirbug: 0 passed, 1 failed"; exit 1; \
	fi
