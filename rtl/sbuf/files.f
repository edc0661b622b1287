+incdir+../include
kkp_sbuf_intake.v
kkp_sbuf_smpcap.v
kkp_sbuf_llrcap.v
kkp_sbuf_itd_prior.v
kkp_sbuf_itd_place.v
kkp_sbuf_itd_wb.v
kkp_sbuf_itd.v
kkp_sbuf_sched.v
kkp_sbuf_rel.v
kkp_sbuf_col.v
kkp_sbuf_stage.v
kkp_sbuf_store.v
kkp_sbuf_comb.v
kkp_sbuf_order.v
kkp_sbuf.v
