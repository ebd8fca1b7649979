-f rtl/bpsw_leaf.f
dv/unit/leaf/tb_fab_pkg.sv
dv/unit/leaf/tb_leaf.sv
