TESTS += test-model

# Reference model self-tests
test-model:
	mkdir -p $(BUILD)/model-tests
	PYTHONPATH=dv/model $(PYTHON) -m pytest -v -o cache_dir=$(BUILD)/model-tests/cache dv/model/tests
