--timing
+incdir+dv/unit/framer
rtl/rfdr_pkg.sv
rtl/rfdr_ram_1p.sv
rtl/rfdr_staging.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/framer/tb_rfdr_staging.sv
