SCL_BUILD   := $(BUILD)/scl
SCL_CASES   := dv/tests/cases
SCL_FRAMES  ?= 2000
SCL_SEED    ?= 1
FER_FRAMES  ?= 20000

TEST_TARGETS += test-scl

.PHONY: test-scl cases cases-random sweep fer

test-scl:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests/test_schedule.py dv/model/tests/test_scl.py

cases:
	$(PYTHON) scripts/gen_cases.py --out $(SCL_CASES)

cases-random:
	$(PYTHON) scripts/gen_cases.py --frames $(SCL_FRAMES) --seed $(SCL_SEED) --out $(SCL_BUILD)/cases_random_s$(SCL_SEED)

sweep:
	$(PYTHON) scripts/gen_cases.py --sweep

# outside CI: the default 20,000 frames a point take several CPU-hours per configuration
fer:
	$(PYTHON) scripts/fer.py --frames $(FER_FRAMES)
