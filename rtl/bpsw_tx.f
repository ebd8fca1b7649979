rtl/bpsw_pkg.sv
rtl/bpsw_tx_pkg.sv
rtl/bpsw_ram_1r1w.sv
rtl/bpsw_tx_order.sv
rtl/bpsw_tx_srcq.sv
rtl/bpsw_tx_fc.sv
rtl/bpsw_tx_ofifo.sv
rtl/bpsw_tx_ecr.sv
rtl/bpsw_tx_ackq.sv
rtl/bpsw_tx.sv
