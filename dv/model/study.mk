# Reference model studies, run outside CI

MODEL_BUILD ?= build/model
STUDY_WORKERS ?= 2
STUDY_ET_ALL ?=
STUDY_ET_ARGS ?=
TAP_SEARCH_SCOPES ?= 63 64

.PHONY: study-fixed study-et study-feedback study-taps
study-fixed:
	mkdir -p $(MODEL_BUILD)
	PYTHONPATH=dv/model python3 dv/model/studies/fixed_point.py --out $(MODEL_BUILD) --workers $(STUDY_WORKERS)

study-et:
	mkdir -p $(MODEL_BUILD)
	PYTHONPATH=dv/model python3 dv/model/studies/early_termination.py --out $(MODEL_BUILD) \
		--workers $(STUDY_WORKERS) $(if $(STUDY_ET_ALL),--all) $(STUDY_ET_ARGS)

study-feedback:
	mkdir -p $(MODEL_BUILD)
	PYTHONPATH=dv/model python3 dv/model/studies/feedback.py --out $(MODEL_BUILD) --workers $(STUDY_WORKERS)

study-taps:
	mkdir -p $(MODEL_BUILD)
	cc -O2 -Wall -o $(MODEL_BUILD)/tap_search dv/model/studies/tap_search.c
	for scope in $(TAP_SEARCH_SCOPES); do \
		$(MODEL_BUILD)/tap_search 4 6 $$scope; \
	done | tee $(MODEL_BUILD)/tap_search.log
