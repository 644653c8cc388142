SCL_BUILD   := $(BUILD)/scl
SCL_CASES   := dv/tests/cases
SCL_FRAMES  ?= 2000
SCL_SEED    ?= 1
FER_FRAMES  ?= 20000
FER_SEED    ?= 1
FER_JOBS    ?= 4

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

# outside CI: the batched decoders are checked against the scalar models, then every point of
# dv/tests/cases/fer_points.txt runs through the three decoders
fer:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests/test_batch.py
	$(PYTHON) scripts/fer.py --frames $(FER_FRAMES) --seed $(FER_SEED) --jobs $(FER_JOBS)
