# FORMAL
# One SymbiYosys run per proof and task. A run passes only when sby exits 0 and reports a result
# with return code 0, so a failed, undecided or timed-out proof fails the target. A task marked
# "expect fail" (a witness that a state is reached) returns 0 only when it finds its trace.
SBY ?= sby
FORMAL_DIR ?= $(BUILD_DIR)/formal
# CI runs the proofs beside the simulation builds, where a proof can take two to three times its
# time alone, so the time-out leaves room for that.
FORMAL_TIMEOUT ?= 2700

FORMAL_RUNS := rate_ctrl.coarse rate_ctrl.free enc_balance.occupancy enc_balance.order ich.history \
  ich.history_small ich.order ich.lag enc_ich.history enc_ich.history_small enc_ich.order enc_ich.lag \
  fifo.depth3 fifo.depth4 enc_ratebuf dec_rxbuf.head dec_rxbuf.bound dec_rxbuf.full crc_step \
  cdc_fifo.prove cdc_fifo.order cdc_fifo.cover cdc_handshake.prove cdc_handshake.cover

formal_sby = formal/hsr_$(firstword $(subst ., ,$(1))).sby
formal_task = $(word 2,$(subst ., ,$(1)))

.PHONY: formal $(addprefix formal.,$(FORMAL_RUNS))

formal: $(addprefix formal.,$(FORMAL_RUNS))

$(addprefix formal.,$(FORMAL_RUNS)): formal.%:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* $(call formal_sby,$*) $(call formal_task,$*) \
	  > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -qE 'DONE \((PASS|FAIL), rc=0\)' $(FORMAL_DIR)/$*.log; then \
	  echo "PASS  formal $* ($${seconds} s)"; \
	else \
	  grep -E 'summary|ERROR' $(FORMAL_DIR)/$*.log | tail -n 8; \
	  echo "FAIL  formal $* (exit $$status, $${seconds} s, log $(FORMAL_DIR)/$*.log)"; exit 1; \
	fi
