rtl/bpsw_pkg.sv
rtl/bpsw_rx_pkg.sv
rtl/bpsw_rx_decode.sv
rtl/bpsw_rx_credit.sv
rtl/bpsw_rx.sv
rtl/bpsw_route_pkg.sv
rtl/bpsw_route_lane.sv
rtl/bpsw_route.sv
dv/unit/rx/bpsw_rx_tb.sv
