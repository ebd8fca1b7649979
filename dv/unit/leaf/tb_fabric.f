-f rtl/bpsw_leaf.f
rtl/bpsw_spine.sv
dv/unit/leaf/tb_fab_pkg.sv
dv/unit/leaf/tb_fabric.sv
