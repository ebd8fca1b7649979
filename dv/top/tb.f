-f rtl/bpsw_top.f
+incdir+dv/top
--timescale 1ns/1ps
dv/top/bpsw_dll_if.sv
dv/top/bpsw_tb_pkg.sv
dv/top/bpsw_tb_cover.sv
dv/top/tb_bpsw_top.sv
dv/top/bpsw_top_probe.sv
