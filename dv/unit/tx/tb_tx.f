-f rtl/bpsw_tx.f
dv/unit/tx/tb_tx.sv
