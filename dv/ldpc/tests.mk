# =============================================================================
# tests.mk : LDPC generator check and decoder tests
# =============================================================================

# -----------------------------------------------------------------------------
# Code table rules and decoder hazards
# -----------------------------------------------------------------------------
TESTS += ldpc_gen_check

test-ldpc_gen_check:
	@mkdir -p $(BUILD)/test/ldpc_gen_check
	@cd $(BUILD)/test/ldpc_gen_check && rm -f result && \
	  python3 $(CURDIR)/rtl/ldpc/gen/kkp_ldpc_gen.py --check > sim.log 2>&1; \
	  rc=$$?; cat sim.log; \
	  if [ $$rc -eq 0 ] && grep -q 'all rules and hazard checks hold' sim.log; then \
	    echo "TEST PASSED" >> sim.log; echo PASS > result; \
	  else echo FAIL > result; fi; \
	  echo "ldpc_gen_check: $$(cat result)"

# -----------------------------------------------------------------------------
# Decoder against the reference decoder
# -----------------------------------------------------------------------------
TESTS += ldpc_dec
ldpc_dec_F    := dv/ldpc/ldpc.f
ldpc_dec_TOP  := tb_kkp_ldpc
ldpc_dec_DUT  := kkp_ldpc
ldpc_dec_C    := dv/ldpc/ldpc_ref.c
ldpc_dec_ARGS := +cases=60
ldpc_dec_SEED := 1

# The same cases, also compared with the project's reference model
TESTS += ldpc_dec_model
ldpc_dec_model_F    := dv/ldpc/ldpc.f
ldpc_dec_model_TOP  := tb_kkp_ldpc
ldpc_dec_model_DUT  := kkp_ldpc
ldpc_dec_model_C    := dv/ldpc/ldpc_ref.c dv/ldpc/ldpc_mdl.c dv/model/kkp_mdl_ldpc.c \
                       dv/model/kkp_mdl_code.c dv/model/kkp_mdl_wr.c
ldpc_dec_model_ARGS := +model +cases=60 +case_seed=1000
ldpc_dec_model_SEED := 3

LONG_TESTS += ldpc_dec_long
ldpc_dec_long_F    := dv/ldpc/ldpc.f
ldpc_dec_long_TOP  := tb_kkp_ldpc
ldpc_dec_long_DUT  := kkp_ldpc
ldpc_dec_long_C    := dv/ldpc/ldpc_ref.c dv/ldpc/ldpc_mdl.c dv/model/kkp_mdl_ldpc.c \
                      dv/model/kkp_mdl_code.c dv/model/kkp_mdl_wr.c
ldpc_dec_long_ARGS := +model +cases=400 +case_seed=5000 +max_cycles=2000000
ldpc_dec_long_SEED := 2

# -----------------------------------------------------------------------------
# Testbench encoder, CRC and scrambler against the reference model's writer
# -----------------------------------------------------------------------------
TESTS += ldpc_model_xcheck

test-ldpc_model_xcheck:
	@mkdir -p $(BUILD)/test/ldpc_model_xcheck
	@cd $(BUILD)/test/ldpc_model_xcheck && rm -f result && \
	  { gcc -O2 -I$(CURDIR)/dv/model -o xcheck $(CURDIR)/dv/ldpc/ldpc_xcheck.c \
	      $(CURDIR)/dv/ldpc/ldpc_ref.c $(CURDIR)/dv/model/kkp_mdl_wr.c \
	      $(CURDIR)/dv/model/kkp_mdl_code.c -lm && ./xcheck; } > sim.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' sim.log; then echo PASS > result; \
	  else echo FAIL > result; fi; \
	  echo "ldpc_model_xcheck: $$(cat result)"
