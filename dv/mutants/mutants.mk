# MUTANTS
# make mutants runs the rows marked for CI, and MUTANT_ROWS=all runs them all.
MUTANT_ROWS ?= ci
export MUTANT_ROWS

# The runner works under BUILD and runs MUTANT_JOBS mutants at once.
MUTANT_JOBS ?= $(NPROC)
export MUTANT_WORK = $(BUILD)/mutants
export MUTANT_JOBS

# ONU TEST
# The errors test on the ONU build, in the generic form of dv/tests.mk, so
# that the runner can point it at a copy of the RTL.
TESTS += top_onu_errors
top_onu_errors_FILES := dv/tb/tb_onu.f
top_onu_errors_TOP := lve_tb_top
top_onu_errors_SEEDS := 1
top_onu_errors_DPI_SRCS := $(TB_MODEL_SRCS)
top_onu_errors_DPI_CFLAGS := -Iinclude -Idv/model
top_onu_errors_DPI_LIBS := -lcrypto
top_onu_errors_PLUSARGS := +LVE_TEST=errors +SEED=1
top_onu_errors_SIM_ONLY := yes

# EQUIVALENCE PROOFS
# A survivor is waived only where eqy proves it equivalent. Each proof
# compares rtl/ with the copy that the runner makes for its row, so the
# runner runs first and fails the proof if it cannot apply the fault. A row
# can have several proofs, named after it (m88.eqy, m88_mask.eqy), and the
# runner then makes its copy once.
MUTANT_PROOFS := $(sort $(wildcard dv/mutants/m*.eqy))

.PHONY: mutant-proofs
mutant-proofs:
	@[ -n "$(strip $(MUTANT_PROOFS))" ] || { echo "mutant-proofs: no proof in dv/mutants"; exit 1; }
	@status=0; applied=" "; for proof in $(MUTANT_PROOFS); do \
	  name=$$(basename $$proof .eqy); id=$${name%%_*}; \
	  case "$$applied" in *" $$id "*) ;; *) \
	    MUTANT_WORK=build/mutants dv/mutants/run_mutants dv/mutants/mutants.tsv --only $$id -j 1 \
	      && applied="$$applied$$id ";; \
	  esac; \
	  case "$$applied" in *" $$id "*) ;; *) \
	    echo "$$name: not proved, the runner could not make the copy of $$id"; status=1; continue;; \
	  esac; \
	  if eqy -f -j $(or $(NPROC),2) -d build/mutants/$$name-eqy $$proof > build/mutants/$$name-eqy.log 2>&1; \
	  then echo "$$name: proved equivalent"; \
	  else echo "$$name: not proved, see build/mutants/$$name-eqy.log"; status=1; fi; \
	done; exit $$status

# MANAGEMENT CRYPTO TEST
# The access test of key derivation and message integrity on the smoke
# build, which the rows of the management register decode name.
TESTS += top_smoke_mc_access
top_smoke_mc_access_FILES := dv/tb/tb_smoke.f
top_smoke_mc_access_TOP := lve_tb_top
top_smoke_mc_access_SEEDS := 1
top_smoke_mc_access_DPI_SRCS := $(TB_MODEL_SRCS)
top_smoke_mc_access_DPI_CFLAGS := -Iinclude -Idv/model
top_smoke_mc_access_DPI_LIBS := -lcrypto
top_smoke_mc_access_PLUSARGS := +LVE_TEST=mc_access +SEED=1
top_smoke_mc_access_SIM_ONLY := yes

TESTS += top_smoke_mc_ecc
top_smoke_mc_ecc_FILES := dv/tb/tb_smoke.f
top_smoke_mc_ecc_TOP := lve_tb_top
top_smoke_mc_ecc_SEEDS := 1
top_smoke_mc_ecc_DPI_SRCS := $(TB_MODEL_SRCS)
top_smoke_mc_ecc_DPI_CFLAGS := -Iinclude -Idv/model
top_smoke_mc_ecc_DPI_LIBS := -lcrypto
top_smoke_mc_ecc_PLUSARGS := +LVE_TEST=mc_ecc +SEED=1
top_smoke_mc_ecc_SIM_ONLY := yes
