# =============================================================================
# tests.mk : common library tests
# =============================================================================

TESTS += common_fifo
common_fifo_F    := dv/common/common_fifo.f
common_fifo_TOP  := tb_kkp_fifo
common_fifo_DUT  := kkp_fifo
common_fifo_ARGS := +cycles=20000
common_fifo_SEED := 1

TESTS += common_ram
common_ram_F     := dv/common/common_ram.f
common_ram_TOP   := tb_kkp_ram
common_ram_ARGS  := +cycles=20000
common_ram_SEED  := 1

TESTS += common_ram_tiles
common_ram_tiles_F    := dv/common/common_ram_tiles.f
common_ram_tiles_TOP  := tb_kkp_ram
common_ram_tiles_ARGS := +cycles=20000
common_ram_tiles_SEED := 1

TESTS += common_cdc
common_cdc_F     := dv/common/common_cdc.f
common_cdc_TOP   := tb_kkp_cdc_hs
common_cdc_DUT   := kkp_cdc_hs
common_cdc_SEED  := 1
