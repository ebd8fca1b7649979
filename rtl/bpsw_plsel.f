rtl/bpsw_pkg.sv
rtl/bpsw_plsel_pkg.sv
rtl/bpsw_plsel_ackq.sv
rtl/bpsw_plsel_stream.sv
rtl/bpsw_plsel_rule.sv
rtl/bpsw_plsel_ecr.sv
rtl/bpsw_plsel.sv
