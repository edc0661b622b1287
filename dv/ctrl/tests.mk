# =============================================================================
# tests.mk : control unit tests
# =============================================================================

CTRL_TESTS := apb reset cmd illegal abort timeout_edge limit zone avg regs gates zone_time \
              zone_rst zone_race zone_rst_read

# Every test links the C register header, which the register test checks

define ctrl_test
TESTS += ctrl_$(1)
ctrl_$(1)_F    := dv/ctrl/ctrl.f
ctrl_$(1)_TOP  := tb_kkp_ctrl
ctrl_$(1)_DUT  := kkp_ctrl
ctrl_$(1)_C    := dv/ctrl/kkp_regs_hdr.c
ctrl_$(1)_ARGS := +test=$(1) +seed=1
ctrl_$(1)_SEED := 1
endef

$(foreach t,$(CTRL_TESTS),$(eval $(call ctrl_test,$(t))))

# Longer random regression of the command path, outside CI
TESTS += ctrl_cmd_long
ctrl_cmd_long_F       := dv/ctrl/ctrl.f
ctrl_cmd_long_TOP     := tb_kkp_ctrl
ctrl_cmd_long_DUT     := kkp_ctrl
ctrl_cmd_long_C       := dv/ctrl/kkp_regs_hdr.c
ctrl_cmd_long_ARGS    := +test=cmd +batches=300 +seed=7
ctrl_cmd_long_SEED    := 7
ctrl_cmd_long_TIMEOUT := 3600
