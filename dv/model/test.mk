# Reference model tests

TESTS += model

model_CMD = echo "model: pytest started" && \
	PYTHONPATH=dv/model python3 -m pytest -q -p no:cacheprovider dv/model/tests

.PHONY: test-model
test-model:
	@$(model_CMD)
