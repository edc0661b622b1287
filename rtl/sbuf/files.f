+incdir+../include
kkp_sbuf_intake.v
kkp_sbuf_smpcap.v
kkp_sbuf_llrcap.v
kkp_sbuf_rel.v
kkp_sbuf.v
