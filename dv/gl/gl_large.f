+define+KKP_TB_GATES
+define+KKP_TB_GATES_READERS=2
+define+KKP_TB_GATES_LANES=8
-F gl_tb.f
