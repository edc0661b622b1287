+define+KKP_TB_GATES
+define+KKP_TB_GATES_READERS=1
+define+KKP_TB_GATES_LANES=4
-F gl_tb.f
