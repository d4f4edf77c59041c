# Reed-Solomon case files

PYTHON    ?= python3
CASES_DIR ?= build/cases/ecc
ECC_CASES  = encode.txt single.txt poison.txt

.PHONY: cases cases-update

# Write every case file into the build folder and compare the committed ones
cases: $(CASES_DIR)/double.txt
	@echo "cases: comparing dv/tests/cases/ecc with a fresh run of the generator"
	@for name in $(ECC_CASES); do \
	  cmp -s dv/tests/cases/ecc/$$name $(CASES_DIR)/$$name || { echo "cases: dv/tests/cases/ecc/$$name is stale, run make -f scripts/cases.mk cases-update"; exit 1; }; \
	done
	@echo "cases: committed ECC cases match the generator"

$(CASES_DIR)/double.txt: scripts/gen_ecc_cases.py $(PYTHON_READY)
	@mkdir -p $(CASES_DIR)
	$(PYTHON) scripts/gen_ecc_cases.py --out $(CASES_DIR) --double $@.tmp
	mv $@.tmp $@

# Rewrite the committed case files
cases-update: $(PYTHON_READY)
	$(PYTHON) scripts/gen_ecc_cases.py --out dv/tests/cases/ecc
