rtl/bpsw_pkg.sv
rtl/bpsw_cfg_pkg.sv
rtl/bpsw_cfg_fifo.sv
rtl/bpsw_cfg_read.sv
rtl/bpsw_cfg.sv
