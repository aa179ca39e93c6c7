# Proofs of the job manager's and the DMA's ordering

FORMAL_DIR := build/formal
FORMAL_TASKS := dma_rd_page dma_rd_limit dma_rd_match dma_rd_inside dma_wr_page dma_wr_limit dma_wr_match dma_wr_room \
	dma_wr_bounds dma_wr_strobe dma_wr_realign job_once job_order job_drop job_bound job_reserve \
	stream_bind stream_request stream_admit stream_progress stream_cover
# Cover runs that show a bounded proof's depth reaching the events it checks,
# and the job manager reaching a failed write, a drop and a re-enable
FORMAL_COVER_TASKS := dma_wr_match_cover job_cover
# The job proofs again on copies of the packages with fewer entries and
# flags and a narrow ring index
FORMAL_SMALL_TASKS := job_once_small job_order_small
FORMAL_SMALL_SIZES ?= JOB_ID_W=4 CPL_ENTRIES=16 RING_IDX_W=8 CPL_FLAGS=16 CPL_FLAG_W=4
# Runs on a deliberately faulty copy of the RTL, which must fail
FORMAL_FAULT_TASKS := dma_wr_room_fault job_drop_fault
FORMAL_JOBS ?= $(JOBS)
FORMAL_TIMEOUT ?= 900
FORMAL_COVER_TIMEOUT ?= 3600
FORMAL_KNOWN := formal/known_issues.txt
# A proof listed as a known issue gets a shorter limit, so that it does not hold CI, and
# formal/known_issues.txt gives the depth that it must reach within the limit. The listed
# induction proofs stayed undecided after 10 to 26 minutes outside CI, and the bounded
# dma_wr_match reaches its depth in 30 to 120 s.
FORMAL_KNOWN_TIMEOUT ?= 180
FORMAL_KNOWN_TASKS := $(shell awk '!/^\#/ && NF { print $$1 }' $(FORMAL_KNOWN))

FORMAL_DMA_RTL := $(shell grep -v '^$$' rtl/dma/hnl_dma.f)
FORMAL_JOB_RTL := rtl/hnl_pkg.sv rtl/ctrl/hnl_ctrl_pkg.sv rtl/common/hnl_ram_pkg.sv rtl/common/hnl_ram_1r1w.sv \
	rtl/common/hnl_sync_fifo.sv rtl/ctrl/hnl_job_queue_regs.sv rtl/ctrl/hnl_job_fetch.sv \
	rtl/ctrl/hnl_job_cpl_flags.sv rtl/ctrl/hnl_job_cpl_writer.sv rtl/ctrl/hnl_job_mgr.sv
FORMAL_STREAM_RTL := $(shell grep -v '^$$' rtl/fe/hnl_stream.f)

.PHONY: formal formal-cover formal-small formal-fault formal-sources formal-run

formal:
	@$(MAKE) formal-sources
	@rm -f $(FORMAL_TASKS:%=$(FORMAL_DIR)/%.seconds)
	@$(MAKE) -j $(FORMAL_JOBS) formal-run || true
	@python3 formal/summary.py --dir $(FORMAL_DIR) --known $(FORMAL_KNOWN) $(FORMAL_TASKS)

# The cover runs take longer than CI allows, so they run on their own
formal-cover:
	@$(MAKE) formal-sources
	@rm -f $(FORMAL_COVER_TASKS:%=$(FORMAL_DIR)/%.seconds)
	@$(MAKE) -j $(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_COVER_TIMEOUT) \
		$(FORMAL_COVER_TASKS:%=$(FORMAL_DIR)/%.seconds) || true
	@python3 formal/summary.py --dir $(FORMAL_DIR) --known $(FORMAL_KNOWN) $(FORMAL_COVER_TASKS)

formal-small:
	@$(MAKE) formal-sources
	@rm -f $(FORMAL_SMALL_TASKS:%=$(FORMAL_DIR)/%.seconds)
	@$(MAKE) -j $(FORMAL_JOBS) $(FORMAL_SMALL_TASKS:%=$(FORMAL_DIR)/%.seconds) || true
	@python3 formal/summary.py --dir $(FORMAL_DIR) --known $(FORMAL_KNOWN) $(FORMAL_SMALL_TASKS)

# The fault runs pass when the property fails on the faulty copy
formal-fault:
	@$(MAKE) formal-sources
	@rm -f $(FORMAL_FAULT_TASKS:%=$(FORMAL_DIR)/%.seconds)
	@$(MAKE) -j $(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_COVER_TIMEOUT) \
		$(FORMAL_FAULT_TASKS:%=$(FORMAL_DIR)/%.seconds) || true
	@python3 formal/summary.py --dir $(FORMAL_DIR) --known $(FORMAL_KNOWN) --expect-fail $(FORMAL_FAULT_TASKS)

# The proof reader takes only one-expression assertions, so it gets copies of the
# RTL without each module's closing assertion section
formal-sources:
	@mkdir -p $(FORMAL_DIR)
	@python3 formal/strip_assertions.py --out $(FORMAL_DIR)/rtl --list $(FORMAL_DIR)/dma.f \
		$(FORMAL_DMA_RTL) > $(FORMAL_DIR)/strip.log
	@python3 formal/strip_assertions.py --out $(FORMAL_DIR)/rtl --list $(FORMAL_DIR)/job.f \
		$(FORMAL_JOB_RTL) >> $(FORMAL_DIR)/strip.log
	@python3 formal/strip_assertions.py --out $(FORMAL_DIR)/rtl --list $(FORMAL_DIR)/stream.f \
		$(FORMAL_STREAM_RTL) >> $(FORMAL_DIR)/strip.log
	@python3 formal/small_package.py --out $(FORMAL_DIR)/small --list $(FORMAL_DIR)/job_small.f \
		$(FORMAL_DIR)/job.f $(FORMAL_SMALL_SIZES) >> $(FORMAL_DIR)/strip.log
	@python3 formal/old_response_queue.py --out $(FORMAL_DIR)/fault --list $(FORMAL_DIR)/fault.f \
		$(FORMAL_DIR)/dma.f >> $(FORMAL_DIR)/strip.log
	@python3 formal/late_drop_mark.py --out $(FORMAL_DIR)/fault --list $(FORMAL_DIR)/job_fault.f \
		$(FORMAL_DIR)/job_small.f >> $(FORMAL_DIR)/strip.log

formal-run: $(FORMAL_TASKS:%=$(FORMAL_DIR)/%.seconds)

# Each proof runs in its own, new folder. Sby stops a proof at its limit with the
# status TIMEOUT and its log up to the depth reached. The outer limit, a minute
# later, ends a run that hangs, which then leaves no status, so it fails.
$(FORMAL_DIR)/%.seconds: FORMAL_FORCE
	@echo "formal $*: started"
	@rm -rf $(FORMAL_DIR)/$*
	@start=$$(date +%s); \
	limit=$(if $(filter $*,$(FORMAL_KNOWN_TASKS)),$(FORMAL_KNOWN_TIMEOUT),$(FORMAL_TIMEOUT)); \
	( cd formal && HNL_FORMAL_DIR=$(abspath $(FORMAL_DIR)) HNL_FORMAL_TIMEOUT=$$limit timeout $$((limit + 60)) \
	  sby -f $(firstword $(subst _, ,$*)).sby $* -d ../$(FORMAL_DIR)/$* > ../$(FORMAL_DIR)/$*.log 2>&1 ) || true; \
	echo $$(( $$(date +%s) - start )) > $@; \
	echo "formal $*: finished, $$(cat $(FORMAL_DIR)/$*/status 2>/dev/null || echo 'no status')"

FORMAL_FORCE:
