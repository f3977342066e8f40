# SymbiYosys proofs, one run directory per proof and task under the build tree

CJ_ROOT ?= $(abspath ..)
BUILD   ?= $(CJ_ROOT)/build
RUN     := $(BUILD)/formal
SBY     ?= sby
JOBS    ?= 2

# Proof name, then its .sby file and task
sby_prs_rxq         := prs_rxq/prs_rxq.sby
sby_sch_queue       := sch_queue/sch_queue.sby
sby_pkt_page_count  := pkt_page/pkt_page.sby count
sby_pkt_page_own    := pkt_page/pkt_page.sby own
sby_pkt_page_walk   := pkt_page/pkt_page.sby walk
sby_pob_window_set  := pob_window/pob_window.sby set
sby_pob_window_once := pob_window/pob_window.sby once

PROOFS  := prs_rxq sch_queue pkt_page_count pkt_page_own pkt_page_walk pob_window_set \
           pob_window_once
RESULTS := $(addprefix $(RUN)/,$(addsuffix .result,$(PROOFS)))

.PHONY: formal clean

# At most JOBS proofs run at once, each under the time limit of its own .sby
# file. The target fails if any of them did not pass, so a time-out fails.
formal:
	@mkdir -p $(RUN)
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(RESULTS)
	@cat $(RESULTS)
	@! grep -qv ' PASS ' $(RESULTS)

$(RUN)/%.result:
	@start=$$(date +%s); \
	$(SBY) -f -d $(RUN)/$* $(sby_$*) > $(RUN)/$*.log 2>&1; \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(RUN)/$*.log | tail -n 1); \
	echo "$* $${result:-ERROR} $$(( $$(date +%s) - start ))s" > $@

clean:
	rm -rf $(RUN)
