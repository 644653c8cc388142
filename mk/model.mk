MODEL_TESTS := $(wildcard dv/model/tests/test_nr*.py) dv/model/tests/test_job.py \
               dv/model/tests/test_top_cases.py dv/model/tests/test_top_random.py

# pytest exits non-zero on any failure, on a collection error and when no test is collected
.PHONY: test-model
test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider $(MODEL_TESTS)

TEST_TARGETS += test-model
