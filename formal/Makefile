# SymbiYosys proofs, one run directory per proof and task under the build tree

CJ_ROOT ?= $(abspath ..)
BUILD   ?= $(CJ_ROOT)/build
RUN     := $(BUILD)/formal
SBY     ?= sby

PROOFS  := pkt_page/pkt_page.sby:count \
           pkt_page/pkt_page.sby:own \
           sch_queue/sch_queue.sby:

.PHONY: formal clean

# The proofs run side by side, each under the time limit of its own .sby
# file. The target fails if any of them did not pass, so a time-out fails.
formal:
	@mkdir -p $(RUN)
	@rm -f $(RUN)/*.result
	@for entry in $(PROOFS); do \
	  file=$${entry%%:*}; task=$${entry#*:}; \
	  name=$$(basename $$file .sby)$${task:+_$$task}; \
	  ( start=$$(date +%s); \
	    $(SBY) -f -d $(RUN)/$$name $$file $$task > $(RUN)/$$name.log 2>&1; \
	    result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(RUN)/$$name.log | tail -n 1); \
	    echo "$$name $${result:-ERROR} $$(( $$(date +%s) - start ))s" > $(RUN)/$$name.result ) & \
	done; \
	wait
	@cat $(RUN)/*.result
	@! grep -qv ' PASS ' $(RUN)/*.result

clean:
	rm -rf $(RUN)
