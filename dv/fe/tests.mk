# =============================================================================
# tests.mk : front-end tests
# =============================================================================

define fe_test
TESTS += $(1)
$(1)_F    := dv/fe/fe_$(2).f
$(1)_TOP  := tb_fe_$(2)
$(1)_DUT  := kkp_fe
$(1)_ARGS := +mode=$(3) +seed=$(4)
$(1)_SEED := $(4)
endef

$(eval $(call fe_test,fe_basic,large,basic,1))
$(eval $(call fe_test,fe_basic_small,small,basic,2))
$(eval $(call fe_test,fe_ta,large,ta,3))
$(eval $(call fe_test,fe_ta_small,small,ta,4))
