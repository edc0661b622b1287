+incdir+../include
kkp_ldet_lane.v
kkp_ldet.v
