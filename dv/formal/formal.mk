# formal proofs
#
# Each job is dv/formal/<job>.sby, run from dv/formal since its files are
# named from there, on a harness with the unit at a small size, its input
# contract as assumptions and the properties as assertions. A job
# passes only when the prover returns PASS; a failure, an error, a time-out
# or an undecided run fails it. A job named in dv/known_failures.txt as
# formal_<job> still runs and is reported, but does not fail the target.

SBY ?= sby

# longest first, so that a parallel run ends sooner
FORMAL_JOBS += spad_events spad_grant_room spad_grant scoreboard errmgr_log errmgr_gate \
	errmgr_watchdog fifo spad_arb

FORMAL_DIR = $(BUILD)/formal

define formal_rule
$(FORMAL_DIR)/$(1)/result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@rm -f $$@
	@begin=$$$$(date +%s); \
	if ( cd dv/formal && TMPDIR=/tmp $(SBY) -f $(1).sby -d $(abspath $(FORMAL_DIR))/$(1) ) \
	    > $(FORMAL_DIR)/$(1).log 2>&1 \
	    && [ -f $(FORMAL_DIR)/$(1)/PASS ]; then \
	  kind=pass; \
	else \
	  kind=fail; \
	fi; \
	seconds=$$$$(( $$$$(date +%s) - begin )); \
	mkdir -p $(FORMAL_DIR)/$(1); \
	verdict=$$$$(grep -o 'DONE ([A-Z]*' $(FORMAL_DIR)/$(1).log | tail -n 1 | cut -c7-); \
	echo "$$$$kind formal_$(1): $$$${verdict:-no verdict} in $$$$seconds s" > $$@; \
	cat $$@
endef
$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rule,$(job))))

.PHONY: formal
formal: $(foreach job,$(FORMAL_JOBS),$(FORMAL_DIR)/$(job)/result)
	@passed=0; failed=0; known=0; \
	for job in $(FORMAL_JOBS); do \
	  if [ "$$(cut -d ' ' -f 1 $(FORMAL_DIR)/$$job/result)" = pass ]; then \
	    passed=$$((passed + 1)); \
	  elif grep -qx "formal_$$job" <(sed 's/#.*//; s/[[:space:]]*$$//' $(KNOWN_FAILURES)); then \
	    known=$$((known + 1)); echo "known failure: formal_$$job"; \
	  else \
	    failed=$$((failed + 1)); echo "failed: formal_$$job, see $(FORMAL_DIR)/$$job.log"; \
	  fi; \
	done; \
	echo "formal: $$passed proved, $$failed failed, $$known known failures"; \
	[ $$failed = 0 ]
