# TOP-LEVEL TESTS
# Each target runs one test of dv/tb on one build at its seeds. The simulator
# runs by default, and TB_TOOL=verilator runs the same testbench in Verilator.
BUILD ?= build
VERILATOR ?= verilator
VERILATOR_RUN_FLAGS ?= +verilator+rand+reset+2
PASS_LINE ?= ^[0-9]+ passed, 0 failed$$

TB_BUILD := $(BUILD)/tb
TB_TOP := lve_tb_top
TB_TOOL ?= sim
TB_MODEL_SRCS := dv/model/lve_model.c dv/model/lve_regs_dpi.c
TB_MODEL_HEADERS := dv/model/lve_model.h include/lve_regs.h
TB_MODEL_CFLAGS := -O2 -Wall -Iinclude -Idv/model
TB_MODEL := $(TB_BUILD)/lve_model.so
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.f dv/tb/*.vlt rtl/*.sv rtl/*.f rtl/macros/*.sv)

TB_SEEDS_smoke := 1 2
TB_SEEDS_random := 1 2
TB_SEEDS_layout := 3
TB_SEEDS_latency := 1
TB_SEEDS_backpressure := 1
TB_SEEDS_errors := 1 2
TB_SEEDS_reset := 1
TB_SEEDS_load := 1
TB_SEEDS_load_long := 1
TB_SEEDS_recovery := 7
TB_SEEDS_hold_short := 4
TB_SEEDS_commands := 5
TB_SEEDS_throughput := 6
TB_SEEDS_contract := 8
TB_SEEDS_lost_mark := 1 9
TB_SEEDS_us_drop := 1 2
TB_SEEDS_table_full := 1
TB_SEEDS_bursts := 1 2
TB_SEEDS_ecc_flips := 1 2
TB_SEEDS_ecc_flips_long := 3 4
TB_SEEDS_ecc_poison := 1
TB_SEEDS_ecc_zeroize := 1
TB_SEEDS_ecc_repair := 1
TB_SEEDS_ecc_idle_load := 1
TB_SEEDS_ecc_scrub_rate := 1
TB_SEEDS_bcast_rekeys := 1 2
TB_SEEDS_max_frame := 1
TB_SEEDS_rx_dense := 1
TB_SEEDS_merge_worst := 1
TB_SEEDS_merge_reach := 1
TB_SEEDS_mc_keys := 1
TB_SEEDS_mc_mic := 1
TB_SEEDS_mc_access := 1
TB_SEEDS_mc_zeroize := 1
TB_SEEDS_mc_reset := 1
TB_SEEDS_mc_ecc := 1
TB_SEEDS_mc_timing := 1
TB_SEEDS_seed_refusals := 1
TB_SEEDS_seed_partial := 1
TB_SEEDS_seed_access := 1
TB_SEEDS_reseed_traffic := 1
TB_SEEDS_masked_reset := 1
TB_SEEDS_zeroize_race := 1 2
TB_SEEDS_scrub_interval := 1
TB_SEEDS_inject_zeroize := 1
TB_SEEDS_error_run := 1 2
TB_SEEDS_long_error := 1

# Key derivation and message integrity run on every build.
TB_MC_TESTS := mc_keys mc_mic mc_access mc_zeroize mc_reset mc_ecc mc_timing

# Seeding runs on the masked builds, and its access rules on the smoke build too.
TB_SEED_TESTS := seed_refusals seed_partial seed_access reseed_traffic masked_reset

# The ONU build runs the tests whose rules apply to it, at the same seeds.
TB_ONU_TESTS := smoke random latency backpressure errors reset load recovery contract lost_mark \
	us_drop bursts ecc_flips ecc_poison bcast_rekeys max_frame rx_dense error_run long_error \
	$(TB_MC_TESTS) $(TB_SEED_TESTS) zeroize_race scrub_interval inject_zeroize

# The masked smoke build is an OLT of one port with the masked option.
TB_SMOKE_MASKED_TESTS := smoke random mc_keys $(TB_SEED_TESTS)

# The 25G build is an OLT and runs every top-level test.
TB_25G_TESTS := smoke random latency backpressure errors reset load recovery hold_short commands \
	throughput contract lost_mark us_drop table_full bursts ecc_flips ecc_poison ecc_zeroize \
	ecc_repair ecc_idle_load ecc_scrub_rate bcast_rekeys max_frame rx_dense merge_worst \
	error_run long_error $(TB_MC_TESTS) zeroize_race scrub_interval inject_zeroize

.PHONY: test-model test-top test-top-smoke test-top-random test-top-layout test-top-latency \
	test-top-backpressure test-top-errors test-top-reset test-top-load test-top-hold_short \
	test-top-commands test-top-throughput test-top-contract test-top-lost_mark test-top-us_drop \
	test-top-table_full test-top-bursts test-top-ecc_flips test-top-ecc_poison \
	test-top-ecc_zeroize test-top-ecc_repair test-top-ecc_idle_load test-top-ecc_scrub_rate load \
	recovery ecc_long test-top-bcast_rekeys test-top-onu $(addprefix test-onu-,$(TB_ONU_TESTS)) \
	load-onu recovery-onu test-top-max_frame test-top-rx_dense test-top-merge_worst test-top-merge_reach test-25g-merge_reach \
	test-top-error_run test-top-long_error test-top-zeroize_race test-top-scrub_interval \
	test-top-inject_zeroize test-top-layout-max_frame test-top-smoke-max_frame test-top-25g \
	$(addprefix test-25g-,$(TB_25G_TESTS)) load-25g recovery-25g coverage-25g \
	$(addprefix test-top-,$(TB_MC_TESTS)) $(addprefix test-top-smoke-,$(TB_MC_TESTS)) \
	$(addprefix test-top-layout-,$(TB_MC_TESTS)) test-top-mc test-top-smoke-seed_access \
	test-top-smoke_masked $(addprefix test-smoke_masked-,$(TB_SMOKE_MASKED_TESTS))

# MODEL
$(TB_MODEL): $(TB_MODEL_SRCS) $(TB_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CC) $(TB_MODEL_CFLAGS) -shared -fPIC -o $@ $(TB_MODEL_SRCS) -lcrypto

$(TB_BUILD)/lve_model_check: $(TB_MODEL_SRCS) dv/model/lve_model_check.c $(TB_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CC) $(TB_MODEL_CFLAGS) -o $@ $(TB_MODEL_SRCS) dv/model/lve_model_check.c -lcrypto

TB_MODEL_FIXTURE := dv/tests/fixtures/rfc4493_cmac.txt

test-model: $(TB_BUILD)/lve_model_check $(TB_MODEL_FIXTURE)
	@mkdir -p $(TB_BUILD)/results
	@if $< $(TB_MODEL_FIXTURE) > $(TB_BUILD)/model-check.log 2>&1 && grep -Eq '$(PASS_LINE)' $(TB_BUILD)/model-check.log; \
	  then echo pass > $(TB_BUILD)/results/model-check.result; \
	  else echo fail > $(TB_BUILD)/results/model-check.result; fi
	@echo "model check: $$(cat $(TB_BUILD)/results/model-check.result) ($(TB_BUILD)/model-check.log)"
	@grep -qx pass $(TB_BUILD)/results/model-check.result

# VERILATOR BUILDS
# One build of a configuration serves every test on it. Only the code that is
# evaluated every cycle is optimized, and the slow code (constructors, initial
# blocks) stays at Verilator's -O0. An -O in -CFLAGS would reach both, so the
# levels go in through OPT_FAST and OPT_GLOBAL. -MAKEFLAGS takes the place of
# the compile jobs that -j would give, so it names them again.
TB_VERILATOR_OPT ?= -O1
TB_VERILATOR_FLAGS = --binary --timing --assert --x-assign unique --x-initial unique \
	-j $(or $(NPROC),2) -Wno-fatal -Wno-lint -Wno-style \
	-MAKEFLAGS "-j $(or $(NPROC),2) OPT_FAST=$(TB_VERILATOR_OPT) OPT_GLOBAL=-O2"

# $(call TB_VERILATE,configuration,extra options)
define TB_VERILATE
@mkdir -p $(@D)
@echo "verilator build of $(1)$(if $(2), with $(2))"
@start=$$(date +%s); \
  $(VERILATOR) $(TB_VERILATOR_FLAGS) $(2) -F dv/tb/tb_$(1).f --top-module $(TB_TOP) -Mdir $(@D) \
    -o Vtb $(abspath $(TB_MODEL_SRCS)) -CFLAGS "-I$(abspath include) -I$(abspath dv/model)" \
    -LDFLAGS "-lcrypto" > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }; \
  echo "verilator build of $(1): $$(( $$(date +%s) - start )) s"
endef

$(TB_BUILD)/verilator-%/Vtb: $(TB_SOURCES) $(TB_MODEL_SRCS) $(TB_MODEL_HEADERS)
	$(call TB_VERILATE,$*)

# MUTANT TEST
# The random test on the smoke build, in the generic form of dv/tests.mk, so
# that the mutant runner can point it at a copy of the RTL. Verilator runs
# the same testbench in the coverage build.
TESTS += top_smoke
top_smoke_FILES := dv/tb/tb_smoke.f
top_smoke_TOP := lve_tb_top
top_smoke_SEEDS := 1
top_smoke_DPI_SRCS := $(TB_MODEL_SRCS)
top_smoke_DPI_CFLAGS := -Iinclude -Idv/model
top_smoke_DPI_LIBS := -lcrypto
top_smoke_PLUSARGS := +LVE_TEST=random +SEED=1
top_smoke_SIM_ONLY := yes

TESTS += top_smoke_errors
top_smoke_errors_FILES := dv/tb/tb_smoke.f
top_smoke_errors_TOP := lve_tb_top
top_smoke_errors_SEEDS := 1
top_smoke_errors_DPI_SRCS := $(TB_MODEL_SRCS)
top_smoke_errors_DPI_CFLAGS := -Iinclude -Idv/model
top_smoke_errors_DPI_LIBS := -lcrypto
top_smoke_errors_PLUSARGS := +LVE_TEST=errors +SEED=1
top_smoke_errors_SIM_ONLY := yes

TESTS += top_smoke_masked
top_smoke_masked_FILES := dv/tb/tb_smoke_masked.f
top_smoke_masked_TOP := lve_tb_top
top_smoke_masked_SEEDS := 1
top_smoke_masked_DPI_SRCS := $(TB_MODEL_SRCS)
top_smoke_masked_DPI_CFLAGS := -Iinclude -Idv/model
top_smoke_masked_DPI_LIBS := -lcrypto
top_smoke_masked_PLUSARGS := +LVE_TEST=random +SEED=1
top_smoke_masked_SIM_ONLY := yes

# COVERAGE BUILDS
# The smoke build holds one instance of every unit and the layout build adds
# the port and pipeline arbitration, at a fraction of the default build's
# compile time. CI runs the top-level tests in both, each at the first of its
# seeds, and merges their coverage. A test joins a build by its name in
# TB_COVERAGE_smoke, TB_COVERAGE_smoke_masked, TB_COVERAGE_layout, TB_COVERAGE_onu
# or TB_COVERAGE_25g. The ONU build is as small as the smoke build and holds a
# transmit direction with bursts, and the masked smoke build holds the masked
# pipeline and core on an OLT. The 25G coverage build is the shipped 25G build with the AES
# pipeline left out of the coverage data, because its five instances alone are
# over 80 MB of C++ and the pipeline is the same RTL as in the other builds.
TB_COVERAGE_DIR := $(BUILD)/coverage/top
TB_COVERAGE_PLUSARGS := +CYCLES=20000
TB_COVERAGE_smoke := smoke random errors reset backpressure latency load contract lost_mark recovery \
	us_drop table_full bursts ecc_flips ecc_poison bcast_rekeys max_frame $(TB_MC_TESTS) seed_access
TB_COVERAGE_smoke_masked := $(TB_SMOKE_MASKED_TESTS)
TB_COVERAGE_layout := random latency backpressure errors reset load hold_short commands throughput \
	contract lost_mark recovery us_drop bursts ecc_flips ecc_poison ecc_zeroize ecc_repair \
	ecc_idle_load ecc_scrub_rate bcast_rekeys max_frame rx_dense merge_worst $(TB_MC_TESTS) \
	zeroize_race inject_zeroize
TB_COVERAGE_onu := $(TB_ONU_TESTS)
TB_COVERAGE_25g := random errors us_drop bcast_rekeys bursts backpressure ecc_flips load reset latency \
	throughput max_frame rx_dense merge_worst lost_mark mc_keys mc_mic error_run long_error \
	zeroize_race inject_zeroize

TB_COVERAGE_OPTIONS_25g := dv/tb/coverage_25g.vlt

$(TB_BUILD)/coverage-%/Vtb: $(TB_SOURCES) $(TB_MODEL_SRCS) $(TB_MODEL_HEADERS)
	$(call TB_VERILATE,$*,--coverage-line --coverage-user $(TB_COVERAGE_OPTIONS_$*))

# A run passes only if it exits 0, ends with a line of passes and no failure,
# and leaves its coverage data.
define TB_COVERAGE_RUN
$(TB_COVERAGE_DIR)/$(1)-$(2)-$(3).result: $(TB_BUILD)/coverage-$(1)/Vtb FORCE
	@mkdir -p $$(@D)
	@rm -f $$(@:.result=.dat)
	@start=$$$$(date +%s); \
	  if $$< +verilator+seed+$(3) $$(VERILATOR_RUN_FLAGS) +LVE_TEST=$(2) +SEED=$(3) \
	    $$(TB_COVERAGE_PLUSARGS) +verilator+coverage+file+$$(@:.result=.dat) > $$(@:.result=.log) 2>&1 \
	    && grep -Eq '$$(PASS_LINE)' $$(@:.result=.log) && [ -s $$(@:.result=.dat) ]; \
	  then echo pass > $$@; else echo fail > $$@; fi; \
	  echo "coverage run $(2) on $(1), seed $(3): $$$$(cat $$@) in $$$$(( $$$$(date +%s) - start )) s"

TB_COVERAGE_RESULTS += $(TB_COVERAGE_DIR)/$(1)-$(2)-$(3).result
endef
$(foreach config,smoke smoke_masked layout onu 25g,$(foreach test,$(TB_COVERAGE_$(config)), \
	$(eval $(call TB_COVERAGE_RUN,$(config),$(test),$(firstword $(TB_SEEDS_$(test)))))))

coverage-25g: $(foreach test,$(TB_COVERAGE_25g),$(TB_COVERAGE_DIR)/25g-$(test)-$(firstword $(TB_SEEDS_$(test))).result)
	@$(call TEST_SUMMARY,coverage-25g,$^)

# RUNS
# $(call TB_RUN,build,test,seeds,plusargs). A run passes only if it exits 0
# and ends with a line of passes and no failure.
define TB_RUN
@mkdir -p $(TB_BUILD)
@status=0; for seed in $(3); do \
  log=$(TB_BUILD)/$(1)-$(2)-$(TB_TOOL)-$$seed.log; start=$$(date +%s); \
  if [ "$(TB_TOOL)" = verilator ]; then \
    $(TB_BUILD)/verilator-$(1)/Vtb +verilator+seed+$$seed $(VERILATOR_RUN_FLAGS) \
      +LVE_TEST=$(2) +SEED=$$seed $(4) > $$log 2>&1; \
  else \
    $(call SIM,dv/tb/tb_$(1).f,$(TB_TOP),$$seed,$(TB_MODEL),+LVE_TEST=$(2) +SEED=$$seed $(4)) \
      > $$log 2>&1; \
  fi; \
  code=$$?; \
  if [ $$code -eq 0 ] && grep -Eq '$(PASS_LINE)' $$log; then result=pass; else result=fail; status=1; fi; \
  mkdir -p $(TB_BUILD)/results; echo $$result > $(TB_BUILD)/results/$(1)-$(2)-$(TB_TOOL)-$$seed.result; \
  echo "$(2) on $(1) in $(TB_TOOL), seed $$seed: $$result in $$(( $$(date +%s) - start )) s ($$log)"; \
  [ $$result = pass ] || grep -E '^(ERROR|FATAL|%Error|%Fatal)' $$log | head -10; \
done; exit $$status
endef

# $(call TB_DEPS,build,tool or empty for TB_TOOL)
TB_DEPS = $(TB_MODEL) $(if $(filter verilator,$(or $(2),$(TB_TOOL))),$(TB_BUILD)/verilator-$(1)/Vtb)

test-top-smoke: $(call TB_DEPS,smoke)
	$(call TB_RUN,smoke,smoke,$(TB_SEEDS_smoke))

test-top-random: $(call TB_DEPS,default)
	$(call TB_RUN,default,random,$(TB_SEEDS_random))

test-top-layout: $(call TB_DEPS,layout)
	$(call TB_RUN,layout,random,$(TB_SEEDS_layout))

test-top-latency: $(call TB_DEPS,default)
	$(call TB_RUN,default,latency,$(TB_SEEDS_latency))

test-top-backpressure: $(call TB_DEPS,default)
	$(call TB_RUN,default,backpressure,$(TB_SEEDS_backpressure))

test-top-errors: $(call TB_DEPS,default)
	$(call TB_RUN,default,errors,$(TB_SEEDS_errors))

# The random start state needs the simulator's own option, from tools.mk.
test-top-reset: $(call TB_DEPS,default)
	@if [ "$(TB_TOOL)" != verilator ] && [ -z "$(SIM_RANDOM_INIT)" ]; then \
	  echo "test-top-reset: SIM_RANDOM_INIT is not set, no random start state"; exit 1; fi
	$(call TB_RUN,default,reset,$(TB_SEEDS_reset),$(if $(filter verilator,$(TB_TOOL)),,$(SIM_RANDOM_INIT)))

test-top-load: $(call TB_DEPS,default)
	$(call TB_RUN,default,load,$(TB_SEEDS_load),+CYCLES=20000)

test-top-hold_short: $(call TB_DEPS,default)
	$(call TB_RUN,default,hold_short,$(TB_SEEDS_hold_short))

test-top-commands: $(call TB_DEPS,default)
	$(call TB_RUN,default,commands,$(TB_SEEDS_commands))

test-top-throughput: $(call TB_DEPS,default)
	$(call TB_RUN,default,throughput,$(TB_SEEDS_throughput))

test-top-contract: $(call TB_DEPS,default)
	$(call TB_RUN,default,contract,$(TB_SEEDS_contract))

test-top-lost_mark: $(call TB_DEPS,default)
	$(call TB_RUN,default,lost_mark,$(TB_SEEDS_lost_mark))

test-top-us_drop: $(call TB_DEPS,default)
	$(call TB_RUN,default,us_drop,$(TB_SEEDS_us_drop))

test-top-table_full: $(call TB_DEPS,default)
	$(call TB_RUN,default,table_full,$(TB_SEEDS_table_full))

test-top-bursts: $(call TB_DEPS,default)
	$(call TB_RUN,default,bursts,$(TB_SEEDS_bursts))

test-top-ecc_flips: $(call TB_DEPS,default)
	$(call TB_RUN,default,ecc_flips,$(TB_SEEDS_ecc_flips))

test-top-ecc_poison: $(call TB_DEPS,default)
	$(call TB_RUN,default,ecc_poison,$(TB_SEEDS_ecc_poison))

test-top-ecc_zeroize: $(call TB_DEPS,default)
	$(call TB_RUN,default,ecc_zeroize,$(TB_SEEDS_ecc_zeroize))

test-top-ecc_repair: $(call TB_DEPS,default)
	$(call TB_RUN,default,ecc_repair,$(TB_SEEDS_ecc_repair))

test-top-ecc_idle_load: $(call TB_DEPS,default)
	$(call TB_RUN,default,ecc_idle_load,$(TB_SEEDS_ecc_idle_load))

test-top-ecc_scrub_rate: $(call TB_DEPS,default)
	$(call TB_RUN,default,ecc_scrub_rate,$(TB_SEEDS_ecc_scrub_rate))

test-top-bcast_rekeys: $(call TB_DEPS,default)
	$(call TB_RUN,default,bcast_rekeys,$(TB_SEEDS_bcast_rekeys))

test-top-max_frame: $(call TB_DEPS,default)
	$(call TB_RUN,default,max_frame,$(TB_SEEDS_max_frame))

test-top-smoke-max_frame: $(call TB_DEPS,smoke)
	$(call TB_RUN,smoke,max_frame,$(TB_SEEDS_max_frame))

test-top-layout-max_frame: $(call TB_DEPS,layout)
	$(call TB_RUN,layout,max_frame,$(TB_SEEDS_max_frame))

test-top-rx_dense: $(call TB_DEPS,default)
	$(call TB_RUN,default,rx_dense,$(TB_SEEDS_rx_dense))

test-top-merge_worst: $(call TB_DEPS,default)
	$(call TB_RUN,default,merge_worst,$(TB_SEEDS_merge_worst))

# Command ordering: a zeroize against a keyed fragment and against an ECC_INJECT write, and
# ECC_CTRL changes while the scrubs run.
TB_COMMAND_TESTS := zeroize_race scrub_interval inject_zeroize

$(addprefix test-top-,$(TB_COMMAND_TESTS)): test-top-%: $(call TB_DEPS,default)
	$(call TB_RUN,default,$*,$(TB_SEEDS_$*))

test-top-error_run: $(call TB_DEPS,default)
	$(call TB_RUN,default,error_run,$(TB_SEEDS_error_run))

test-top-long_error: $(call TB_DEPS,default)
	$(call TB_RUN,default,long_error,$(TB_SEEDS_long_error))

# merge_reach is merge_worst with the stated waits required to be reached. It
# fails today (known issue in the README) and runs outside CI; the merge
# unit test drives the worst sequence directly.
test-top-merge_reach: $(call TB_DEPS,default)
	$(call TB_RUN,default,merge_reach,$(TB_SEEDS_merge_reach))

test-25g-merge_reach: $(call TB_DEPS,25g)
	$(call TB_RUN,25g,merge_reach,$(TB_SEEDS_merge_reach))

# KEY DERIVATION AND MESSAGE INTEGRITY
# test-top-NAME runs on the default build, test-top-smoke-NAME and
# test-top-layout-NAME on the smoke and layout builds.
define TB_MC_TARGET
test-top-$(1): $$(call TB_DEPS,default)
	$$(call TB_RUN,default,$(1),$$(TB_SEEDS_$(1)))

test-top-smoke-$(1): $$(call TB_DEPS,smoke)
	$$(call TB_RUN,smoke,$(1),$$(TB_SEEDS_$(1)))

test-top-layout-$(1): $$(call TB_DEPS,layout)
	$$(call TB_RUN,layout,$(1),$$(TB_SEEDS_$(1)))
endef
$(foreach test,$(TB_MC_TESTS),$(eval $(call TB_MC_TARGET,$(test))))

test-top-mc: $(foreach build,top top-smoke top-layout,$(addprefix test-$(build)-,$(TB_MC_TESTS)))

# SEEDING
# test-top-smoke-seed_access checks that the smoke build, which is not masked,
# maps no SEED register and refuses no command as not seeded.
test-top-smoke-seed_access: $(call TB_DEPS,smoke)
	$(call TB_RUN,smoke,seed_access,$(TB_SEEDS_seed_access))

# MASKED SMOKE BUILD
# test-smoke_masked-NAME runs one test on the masked smoke build.
define TB_SMOKE_MASKED_TARGET
test-smoke_masked-$(1): $$(call TB_DEPS,smoke_masked)
	$$(call TB_RUN,smoke_masked,$(1),$$(TB_SEEDS_$(1)))
endef
$(foreach test,$(TB_SMOKE_MASKED_TESTS),$(eval $(call TB_SMOKE_MASKED_TARGET,$(test))))

test-top-smoke_masked: $(addprefix test-smoke_masked-,$(TB_SMOKE_MASKED_TESTS))

# ONU BUILD
# test-onu-NAME runs one test on the ONU build. The load run is short here,
# as on the OLT, and reset needs the random start state, as on the OLT.
TB_ONU_PLUSARGS_load := +CYCLES=20000

define TB_ONU_TARGET
test-onu-$(1): $$(call TB_DEPS,onu)
	$$(call TB_RUN,onu,$(1),$$(TB_SEEDS_$(1)),$$(TB_ONU_PLUSARGS_$(1)))
endef
$(foreach test,$(filter-out reset,$(TB_ONU_TESTS)),$(eval $(call TB_ONU_TARGET,$(test))))

test-onu-reset: $(call TB_DEPS,onu)
	@if [ "$(TB_TOOL)" != verilator ] && [ -z "$(SIM_RANDOM_INIT)" ]; then \
	  echo "test-onu-reset: SIM_RANDOM_INIT is not set, no random start state"; exit 1; fi
	$(call TB_RUN,onu,reset,$(TB_SEEDS_reset),$(if $(filter verilator,$(TB_TOOL)),,$(SIM_RANDOM_INIT)))

test-top-onu: $(addprefix test-onu-,$(TB_ONU_TESTS))

# 25G BUILD
# test-25g-NAME runs one test on the 25G build, in the simulator unless TB_TOOL=verilator.
TB_25G_PLUSARGS_load := +CYCLES=20000

define TB_25G_TARGET
test-25g-$(1): $$(call TB_DEPS,25g)
	$$(call TB_RUN,25g,$(1),$$(TB_SEEDS_$(1)),$$(TB_25G_PLUSARGS_$(1)))
endef
$(foreach test,$(filter-out reset,$(TB_25G_TESTS)),$(eval $(call TB_25G_TARGET,$(test))))

test-25g-reset: $(call TB_DEPS,25g)
	@if [ "$(TB_TOOL)" != verilator ] && [ -z "$(SIM_RANDOM_INIT)" ]; then \
	  echo "test-25g-reset: SIM_RANDOM_INIT is not set, no random start state"; exit 1; fi
	$(call TB_RUN,25g,reset,$(TB_SEEDS_reset),$(if $(filter verilator,$(TB_TOOL)),,$(SIM_RANDOM_INIT)))

test-top-25g: $(addprefix test-25g-,$(TB_25G_TESTS))

# Result files that a full test-top run must leave, so that a run that never
# started is counted as a failure and not passed over.
TB_RESULT = $(foreach seed,$(3),$(TB_BUILD)/results/$(1)-$(2)-sim-$(seed).result)
TB_EXPECTED_RESULTS := $(TB_BUILD)/results/model-check.result \
	$(call TB_RESULT,smoke,smoke,$(TB_SEEDS_smoke)) \
	$(call TB_RESULT,default,random,$(TB_SEEDS_random)) \
	$(call TB_RESULT,layout,random,$(TB_SEEDS_layout)) \
	$(call TB_RESULT,default,latency,$(TB_SEEDS_latency)) \
	$(call TB_RESULT,default,backpressure,$(TB_SEEDS_backpressure)) \
	$(call TB_RESULT,default,errors,$(TB_SEEDS_errors)) \
	$(call TB_RESULT,default,reset,$(TB_SEEDS_reset)) \
	$(call TB_RESULT,default,load,$(TB_SEEDS_load)) \
	$(call TB_RESULT,default,hold_short,$(TB_SEEDS_hold_short)) \
	$(call TB_RESULT,default,commands,$(TB_SEEDS_commands)) \
	$(call TB_RESULT,default,throughput,$(TB_SEEDS_throughput)) \
	$(call TB_RESULT,default,contract,$(TB_SEEDS_contract)) \
	$(call TB_RESULT,default,lost_mark,$(TB_SEEDS_lost_mark)) \
	$(call TB_RESULT,default,us_drop,$(TB_SEEDS_us_drop)) \
	$(call TB_RESULT,default,table_full,$(TB_SEEDS_table_full)) \
	$(call TB_RESULT,default,bursts,$(TB_SEEDS_bursts)) \
	$(call TB_RESULT,default,ecc_flips,$(TB_SEEDS_ecc_flips)) \
	$(call TB_RESULT,default,ecc_poison,$(TB_SEEDS_ecc_poison)) \
	$(call TB_RESULT,default,ecc_zeroize,$(TB_SEEDS_ecc_zeroize)) \
	$(call TB_RESULT,default,ecc_repair,$(TB_SEEDS_ecc_repair)) \
	$(call TB_RESULT,default,ecc_idle_load,$(TB_SEEDS_ecc_idle_load)) \
	$(call TB_RESULT,default,ecc_scrub_rate,$(TB_SEEDS_ecc_scrub_rate)) \
	$(call TB_RESULT,default,bcast_rekeys,$(TB_SEEDS_bcast_rekeys)) \
	$(call TB_RESULT,default,max_frame,$(TB_SEEDS_max_frame)) \
	$(call TB_RESULT,smoke,max_frame,$(TB_SEEDS_max_frame)) \
	$(call TB_RESULT,layout,max_frame,$(TB_SEEDS_max_frame)) \
	$(call TB_RESULT,default,rx_dense,$(TB_SEEDS_rx_dense)) \
	$(call TB_RESULT,default,merge_worst,$(TB_SEEDS_merge_worst)) \
	$(foreach test,$(TB_COMMAND_TESTS),$(call TB_RESULT,default,$(test),$(TB_SEEDS_$(test)))) \
	$(call TB_RESULT,default,error_run,$(TB_SEEDS_error_run)) \
	$(call TB_RESULT,default,long_error,$(TB_SEEDS_long_error)) \
	$(foreach build,default smoke layout,$(foreach test,$(TB_MC_TESTS), \
	  $(call TB_RESULT,$(build),$(test),$(TB_SEEDS_$(test))))) \
	$(foreach test,$(TB_ONU_TESTS),$(call TB_RESULT,onu,$(test),$(TB_SEEDS_$(test)))) \
	$(call TB_RESULT,smoke,seed_access,$(TB_SEEDS_seed_access)) \
	$(foreach test,$(TB_SMOKE_MASKED_TESTS),$(call TB_RESULT,smoke_masked,$(test),$(TB_SEEDS_$(test))))

test-top: test-model test-top-smoke test-top-random test-top-layout test-top-latency \
	test-top-backpressure test-top-errors test-top-reset test-top-load test-top-hold_short \
	test-top-commands test-top-throughput test-top-contract test-top-lost_mark test-top-us_drop \
	test-top-table_full test-top-bursts test-top-ecc_flips test-top-ecc_poison \
	test-top-ecc_zeroize test-top-ecc_repair test-top-ecc_idle_load test-top-ecc_scrub_rate \
	test-top-bcast_rekeys test-top-max_frame test-top-smoke-max_frame test-top-layout-max_frame \
	test-top-rx_dense test-top-merge_worst test-top-error_run test-top-long_error \
	$(addprefix test-top-,$(TB_COMMAND_TESTS)) test-top-mc \
	test-top-onu test-top-smoke-seed_access test-top-smoke_masked

# LONG RUNS, OUTSIDE CI
# All run in Verilator unless TB_TOOL is given (TB_TOOL=sim for the
# simulator). ecc_long runs twelve rounds of key store flips at two more seeds.
# load-onu and recovery-onu are the same runs on the ONU build.
TB_LONG_TOOL := $(if $(filter command line environment,$(origin TB_TOOL)),$(TB_TOOL),verilator)

recovery load ecc_long load-onu recovery-onu load-25g recovery-25g: TB_TOOL = $(TB_LONG_TOOL)

load: $(call TB_DEPS,default,$(TB_LONG_TOOL))
	$(call TB_RUN,default,load,$(TB_SEEDS_load_long),+CYCLES=1000000)

recovery: $(call TB_DEPS,default,$(TB_LONG_TOOL))
	$(call TB_RUN,default,recovery,$(TB_SEEDS_recovery),+FAULTS=10000)

ecc_long: $(call TB_DEPS,default,$(TB_LONG_TOOL))
	$(call TB_RUN,default,ecc_flips,$(TB_SEEDS_ecc_flips_long),+ROUNDS=12)

load-onu: $(call TB_DEPS,onu,$(TB_LONG_TOOL))
	$(call TB_RUN,onu,load,$(TB_SEEDS_load_long),+CYCLES=1000000)

recovery-onu: $(call TB_DEPS,onu,$(TB_LONG_TOOL))
	$(call TB_RUN,onu,recovery,$(TB_SEEDS_recovery),+FAULTS=10000)

load-25g: $(call TB_DEPS,25g,$(TB_LONG_TOOL))
	$(call TB_RUN,25g,load,$(TB_SEEDS_load_long),+CYCLES=1000000)

recovery-25g: $(call TB_DEPS,25g,$(TB_LONG_TOOL))
	$(call TB_RUN,25g,recovery,$(TB_SEEDS_recovery),+FAULTS=10000)
