+incdir+../../rtl/include
../../rtl/sbuf/kkp_sbuf_sched.v
../../rtl/sbuf/kkp_sbuf_order.v
../../rtl/sbuf/kkp_sbuf_rel.v
kkp_sbuf_fv.sv
kkp_sbuf_fv_sva.sv
tb_kkp_sbuf_fv.sv
