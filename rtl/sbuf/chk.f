kkp_sbuf_chk.sv
kkp_sbuf_intake_chk.sv
kkp_sbuf_smpcap_chk.sv
kkp_sbuf_llrcap_chk.sv
kkp_sbuf_sched_chk.sv
kkp_sbuf_rel_chk.sv
kkp_sbuf_col_chk.sv
kkp_sbuf_itd_chk.sv
kkp_sbuf_itd_wb_chk.sv
kkp_sbuf_stage_chk.sv
kkp_sbuf_store_chk.sv
kkp_sbuf_comb_chk.sv
kkp_sbuf_order_chk.sv
