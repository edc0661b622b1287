+incdir+../include
kkp_smd.v
