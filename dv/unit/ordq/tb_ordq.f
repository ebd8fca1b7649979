-f rtl/bpsw_ordq.f
dv/unit/ordq/tb_ordq.sv
