-F common/chk.f
-F ctrl/chk.f
-F fe/chk.f
-F itr/chk.f
-F eq/chk.f
-F ldet/chk.f
-F smd/chk.f
-F sdet/chk.f
-F sbuf/chk.f
-F ldpc/chk.f
-F wr/chk.f
-F servo/chk.f
