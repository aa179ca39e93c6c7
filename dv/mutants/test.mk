# Mutation runs

# Units whose share of the mutant table runs, added as each unit's own tests pass
MUTANT_UNITS ?=
MUTANT_TABLE ?= dv/mutants/mutants.csv

# Rows to run by id, all rows of the units when empty
MUTANT_IDS ?=

MUTANT_DIR := build/mutants
MUTANT_RUN = python3 dv/mutants/run.py --table $(MUTANT_TABLE) --units $(MUTANT_UNITS) \
	$(if $(strip $(MUTANT_IDS)),--ids $(MUTANT_IDS)) --jobs $(JOBS) --output $(MUTANT_DIR)

.PHONY: mutants mutants-runs mutants-summary

mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then echo "mutants: MUTANT_UNITS is empty"; exit 1; fi
	$(MUTANT_RUN)

# The same as a step of CI, which keeps the log and its verdict for the summary
mutants-runs:
	@mkdir -p $(MUTANT_DIR)
	@if [ -n "$(strip $(MUTANT_UNITS))" ] && $(MUTANT_RUN) 2>&1 | tee $(MUTANT_DIR)/run.log; then \
	  echo pass > $(MUTANT_DIR)/run.result; \
	else \
	  echo fail > $(MUTANT_DIR)/run.result; \
	fi

mutants-summary:
	@grep '^mutants: ' $(MUTANT_DIR)/run.log | grep -v 'copying' || true
	@result=$$(cat $(MUTANT_DIR)/run.result 2>/dev/null || echo missing); \
	echo "mutants: $$result (log $(MUTANT_DIR)/run.log)"; \
	[ "$$result" = pass ]

# Equivalence proofs of survivors that no test can see. Each proof synthesizes
# the product and the mutant of one top and checks the two netlists equivalent:
# strict pairs the registers one to one, reset compares both from a reset.
MUTANT_PROOF_DIR ?= $(MUTANT_DIR)/proofs
MUTANT_PROOFS := M003 M010 M012 M013 M019 M021 M023 M032 M040 M061

# Top, kind of proof and sources of each, file lists before single files
M003_PROOF := hnl_core_read_probe reset rtl/hnl_common.f rtl/hnl_core.f \
	dv/mutants/hnl_core_read_probe.sv
M010_PROOF := hnl_profile_check reset rtl/hnl_common.f rtl/ctrl/hnl_ctrl.f
M012_PROOF := hnl_profile_store strict rtl/hnl_common.f rtl/ctrl/hnl_ctrl.f
M013_PROOF := hnl_profile_store strict rtl/hnl_common.f rtl/ctrl/hnl_ctrl.f
M019_PROOF := hnl_enc_emit strict rtl/hnl_common.f rtl/enc/hnl_enc.f
M021_PROOF := hnl_enc_setup reset rtl/hnl_common.f rtl/enc/hnl_enc.f
M023_PROOF := hnl_encoder reset rtl/hnl_common.f rtl/enc/hnl_enc.f
M032_PROOF := hnl_fe_datapath strict rtl/hnl_common.f rtl/fe/hnl_fe.f
M040_PROOF := hnl_job_cpl_writer reset rtl/hnl_common.f rtl/ctrl/hnl_ctrl.f
M061_PROOF := hnl_job_cpl_writer reset rtl/hnl_common.f rtl/ctrl/hnl_ctrl.f

# Submodules kept as black boxes, the same in both netlists and compared at
# their pins. The whole encoder gives the check too many registers to pair.
M023_PROOF_BOXES := hnl_enc_loader hnl_enc_block_store hnl_enc_source hnl_enc_parity \
	hnl_enc_emit hnl_enc_packer

mutant_proof_top = $(word 1,$($(1)_PROOF))
mutant_proof_kind = $(word 2,$($(1)_PROOF))
mutant_proof_sources = $(foreach source,$(wordlist 3,$(words $($(1)_PROOF)),$($(1)_PROOF)),\
	$(if $(filter %.f,$(source)),--list,--source) $(source))

.PHONY: mutant-proofs mutant-proof-runs mutant-proofs-summary $(MUTANT_PROOFS:%=mutant-proof-%)

# Run every proof even after a failure, and fail at the end. The proofs run in
# parallel, so each synthesis and check takes one thread.
mutant-proofs:
	@$(MAKE) $(PARALLEL) mutant-proof-runs
	@$(MAKE) mutant-proofs-summary

mutant-proof-runs: $(MUTANT_PROOFS:%=$(MUTANT_PROOF_DIR)/%.result)

mutant-proofs-summary:
	@$(call tally,mutant proofs,$(MUTANT_PROOFS:%=$(MUTANT_PROOF_DIR)/%.result))

$(MUTANT_PROOFS:%=$(MUTANT_PROOF_DIR)/%.result): $(MUTANT_PROOF_DIR)/%.result: FORCE
	@mkdir -p $(MUTANT_PROOF_DIR)
	@echo "mutant proof $*: started"
	@start=$$(date +%s); \
	if $(MAKE) mutant-proof-$* JOBS=1 > $(MUTANT_PROOF_DIR)/$*.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo "exit $$?" > $@; tail -n 20 $(MUTANT_PROOF_DIR)/$*.log; \
	fi; \
	echo "mutant proof $*: $$(cat $@) ($$(( $$(date +%s) - start )) s)"

$(MUTANT_PROOFS:%=mutant-proof-%): mutant-proof-%:
	@echo "mutant proof $*: writing the sources"
	@python3 dv/mutants/apply.py --table $(MUTANT_TABLE) --id $* $(call mutant_proof_sources,$*) \
		--out $(MUTANT_PROOF_DIR)/$*
	@for version in product mutant; do \
	  echo "mutant proof $*: synthesis of the $$version"; \
	  $(if $($*_PROOF_BOXES),$\
	    $(call synth_boxed_run,$(call mutant_proof_top,$*),$(MUTANT_PROOF_DIR)/$*/$$version.f,$\
	      $(MUTANT_PROOF_DIR)/$*/$$version,$($*_PROOF_BOXES)),$\
	    $(call synth_proof_run,$(call mutant_proof_top,$*),$(MUTANT_PROOF_DIR)/$*/$$version.f,$\
	      $(MUTANT_PROOF_DIR)/$*/$$version)); \
	done
	@echo "mutant proof $*: equivalence of the netlists, $(call mutant_proof_kind,$*)"
	@$(call eq_pair_run,$(call mutant_proof_top,$*),$\
		$(MUTANT_PROOF_DIR)/$*/product/$(call mutant_proof_top,$*).v,$\
		$(MUTANT_PROOF_DIR)/$*/mutant/$(call mutant_proof_top,$*).v,$\
		$(MUTANT_PROOF_DIR)/$*/equivalence,$(call mutant_proof_kind,$*))
	@echo "mutant proof $*: equivalent"
