+incdir+include
-F common/files.f
-F ctrl/files.f
-F fe/files.f
-F itr/files.f
-F eq/files.f
-F ldet/files.f
-F smd/files.f
-F sdet/files.f
-F sbuf/files.f
-F ldpc/files.f
-F wr/files.f
-F servo/files.f
kkp_top.v
