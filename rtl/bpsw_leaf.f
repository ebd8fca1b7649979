rtl/bpsw_pkg.sv
rtl/bpsw_fab_pkg.sv
rtl/bpsw_fab_rr.sv
rtl/bpsw_fab_alloc.sv
rtl/bpsw_fab_inbuf.sv
rtl/bpsw_fab_crd.sv
rtl/bpsw_fab_mux.sv
rtl/bpsw_leaf.sv
