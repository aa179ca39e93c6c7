# Reference model studies, run outside CI

MODEL_BUILD ?= build/model
STUDY_WORKERS ?= 2
STUDY_ET_ALL ?=
STUDY_ET_ARGS ?=

.PHONY: study-fixed study-et
study-fixed:
	mkdir -p $(MODEL_BUILD)
	PYTHONPATH=dv/model python3 dv/model/studies/fixed_point.py --out $(MODEL_BUILD) --workers $(STUDY_WORKERS)

study-et:
	mkdir -p $(MODEL_BUILD)
	PYTHONPATH=dv/model python3 dv/model/studies/early_termination.py --out $(MODEL_BUILD) \
		--workers $(STUDY_WORKERS) $(if $(STUDY_ET_ALL),--all) $(STUDY_ET_ARGS)
