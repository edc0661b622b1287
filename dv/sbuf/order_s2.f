+define+KKP_ORDER_SLOTS=2
+incdir+../../rtl/include
../../rtl/sbuf/kkp_sbuf_order.v
../../rtl/sbuf/kkp_sbuf_order_chk.sv
tb_kkp_sbuf_order.sv
