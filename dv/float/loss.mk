# =============================================================================
# loss.mk : implementation loss against the floating-point model
# =============================================================================

# Sweep of the loss run, at the zone budget and around the 1e-2 crossing
LOSS_SNRS     ?= 20.5 21.0
LOSS_SECTORS  ?= 3520
LOSS_BUDGET   ?= 3
LOSS_JOBS     ?= 0
LOSS_TABLE    ?= trained
LOSS_SEED     ?= 5001
LOSS_INCLUDE  ?=

# Stage attribution at the crossing
STAGES_SNRS    ?= 21.0
STAGES_SECTORS ?= 256
STAGES_SEED    ?= 7001

# -----------------------------------------------------------------------------
# Runs outside CI
# -----------------------------------------------------------------------------
.PHONY: loss loss-stages sdet-table
loss: $(FLOAT_DRIVER) $(FLOAT_LIB)
	python3 $(FLOAT_DIR)/loss.py --driver $(FLOAT_DRIVER) --work $(FLOAT_BIN)/loss_b$(LOSS_BUDGET)_$(LOSS_SEED) \
	  --snr $(LOSS_SNRS) --sectors $(LOSS_SECTORS) --budget $(LOSS_BUDGET) \
	  --jobs $(LOSS_JOBS) --table $(LOSS_TABLE) --seed $(LOSS_SEED) \
	  $(if $(LOSS_INCLUDE),--include $(LOSS_INCLUDE))

loss-stages: $(FLOAT_DRIVER) $(FLOAT_LIB)
	python3 $(FLOAT_DIR)/stages.py --driver $(FLOAT_DRIVER) --lib $(FLOAT_LIB) \
	  --work $(FLOAT_BIN)/stages --jobs $(LOSS_JOBS) --budget $(LOSS_BUDGET) \
	  --snr $(STAGES_SNRS) --sectors $(STAGES_SECTORS) --seed $(STAGES_SEED)

sdet-table: $(FLOAT_DRIVER) $(FLOAT_LIB)
	python3 $(FLOAT_DIR)/train_sdet.py --driver $(FLOAT_DRIVER) --lib $(FLOAT_LIB) \
	  --work $(FLOAT_BIN)/train --out $(FLOAT_DIR)/sdet_table.json --jobs $(LOSS_JOBS)
