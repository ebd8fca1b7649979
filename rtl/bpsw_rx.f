rtl/bpsw_pkg.sv
rtl/bpsw_rx_pkg.sv
rtl/bpsw_rx_decode.sv
rtl/bpsw_rx_credit.sv
rtl/bpsw_rx.sv
