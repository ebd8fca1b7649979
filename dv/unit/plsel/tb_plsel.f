-f rtl/bpsw_plsel.f
dv/unit/plsel/tb_plsel.sv
