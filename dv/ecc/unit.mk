# ============================================================================
# unit.mk
# ECC encoder and decoder unit tests
# ============================================================================

UNIT_TESTS += test-ecc
LONG_TESTS += test-ecc-long

ECC_BUILD      := $(BUILD)/ecc
ECC_RTL        := rtl/common/stk_pkg.sv $(shell $(FLIST) rtl/ecc/stk_ecc.f)
ECC_TB         := dv/ecc/stk_ecc_tb_if.sv dv/ecc/stk_ecc_tb_pkg.sv dv/ecc/stk_ecc_tb.sv
ECC_PY         := dv/ecc/rs_code.py dv/ecc/gen_ecc_tables.py dv/ecc/gen_vectors.py
ECC_BIN        := $(ECC_BUILD)/obj/Vstk_ecc_tb
ECC_SEED       := 1
ECC_LONG_SEEDS := 2 3 4 5
ECC_LONG_SCALE := 3

# numba caches galois kernels in the build folder instead of under HOME, and
# Python writes no bytecode into the source tree
ECC_PY_ENV := NUMBA_CACHE_DIR=$(abspath $(ECC_BUILD))/numba PYTHONDONTWRITEBYTECODE=1

.PHONY: test-ecc test-ecc-long ecc-tables

# The decoder makes a large model. Split C++ files build in parallel, and
# the fast path at -O1 costs little run time.
ECC_CFLAGS := --output-split-cfuncs 2000 --output-split 20000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

$(ECC_BIN): $(ECC_RTL) $(ECC_TB) dv/ecc/unit.mk
	@mkdir -p $(ECC_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert $(LINT_WAIVERS) --build-jobs 2 $(ECC_CFLAGS) \
	  -Mdir $(ECC_BUILD)/obj --top-module stk_ecc_tb $(ECC_RTL) $(ECC_TB) \
	  > $(ECC_BUILD)/build.log 2>&1 || { echo "FAIL: ecc build (see $(ECC_BUILD)/build.log)"; exit 1; }

$(ECC_BUILD)/vectors-$(ECC_SEED).txt: $(ECC_PY) rtl/ecc/stk_ecc_pkg.sv
	@mkdir -p $(ECC_BUILD)
	@$(ECC_PY_ENV) $(PYTHON) dv/ecc/gen_vectors.py --seed $(ECC_SEED) --out $@.part \
	  > $(ECC_BUILD)/vectors-$(ECC_SEED).log 2>&1 \
	  || { cat $(ECC_BUILD)/vectors-$(ECC_SEED).log; echo "FAIL: ecc vectors"; exit 1; }
	@cat $(ECC_BUILD)/vectors-$(ECC_SEED).log
	@mv $@.part $@

TEST_MODELS_test-ecc := $(ECC_BIN)

test-ecc: $(ECC_BIN) $(ECC_BUILD)/vectors-$(ECC_SEED).txt
	@$(ECC_BIN) +vectors=$(ECC_BUILD)/vectors-$(ECC_SEED).txt +seed=$(ECC_SEED) \
	  | tee $(ECC_BUILD)/run-$(ECC_SEED).log
	@grep -q "^PASS: stk_ecc_tb" $(ECC_BUILD)/run-$(ECC_SEED).log || { echo "FAIL: test-ecc"; exit 1; }
	@echo "PASS: test-ecc"

# Fresh vectors on more seeds, three times the CI count each, and the
# interpolation proof that the poison pattern is 8 lanes from every codeword
test-ecc-long: $(ECC_BIN)
	@mkdir -p $(ECC_BUILD)
	@$(ECC_PY_ENV) $(PYTHON) dv/ecc/gen_ecc_tables.py --check
	@for seed in $(ECC_LONG_SEEDS); do \
	  $(ECC_PY_ENV) $(PYTHON) dv/ecc/gen_vectors.py --seed $$seed --scale $(ECC_LONG_SCALE) \
	    --out $(ECC_BUILD)/long-$$seed.txt || exit 1; \
	  $(ECC_BIN) +vectors=$(ECC_BUILD)/long-$$seed.txt +seed=$$seed \
	    | tee $(ECC_BUILD)/long-$$seed.log; \
	  grep -q "^PASS: stk_ecc_tb" $(ECC_BUILD)/long-$$seed.log || { echo "FAIL: test-ecc-long seed $$seed"; exit 1; }; \
	done
	@echo "PASS: test-ecc-long"

# Rewrites the generated tables in rtl/ecc/stk_ecc_pkg.sv
ecc-tables:
	@$(ECC_PY_ENV) $(PYTHON) dv/ecc/gen_ecc_tables.py
