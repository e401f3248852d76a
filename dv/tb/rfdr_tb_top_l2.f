--top-module rfdr_tb_top
+define+RFDR_TB_LANES=2
-f dv/tb/rfdr_tb_top.f
