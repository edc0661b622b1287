# =============================================================================
# formal.mk : scheduler and release proofs
# =============================================================================

SBY          ?= sby
FORMAL_DIR    = $(abspath $(BUILD))/formal

# CI runs the bounded check (depth 24) in three tasks, the cover task and the
# release's index bounds. The unbounded proof runs outside CI with
# formal-prove.
.PHONY: formal formal-prove
formal: formal-sbuf-bmc formal-sbuf-status formal-sbuf-pass formal-sbuf-cover formal-sbuf-bound

formal-prove: formal-sbuf-prove

# The harness in simulation, with its properties as concurrent assertions
TESTS += sbuf_fv_rand
sbuf_fv_rand_F    := dv/formal/fv_sim.f
sbuf_fv_rand_TOP  := tb_kkp_sbuf_fv
sbuf_fv_rand_DUT  := kkp_sbuf_fv
sbuf_fv_rand_ARGS := +seed=5 +cycles=300000
sbuf_fv_rand_SEED := 5

# A task passes only when the prover reports PASS; a time-out, an error or an
# undecided proof fails the target.
formal-sbuf-%:
	@mkdir -p $(FORMAL_DIR)
	@cd dv/formal && timeout $(or $(FORMAL_TIMEOUT),3600) $(SBY) -f -d $(FORMAL_DIR)/kkp_sbuf_$* \
	  kkp_sbuf.sby $* > $(FORMAL_DIR)/kkp_sbuf_$*.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_DIR)/kkp_sbuf_$*.log; then \
	    echo "formal sbuf $*: PASS"; \
	  else \
	    tail -5 $(FORMAL_DIR)/kkp_sbuf_$*.log; echo "formal sbuf $*: FAIL"; exit 1; \
	  fi
