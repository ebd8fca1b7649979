rtl/bpsw_pkg.sv
rtl/bpsw_ram_1p.sv
rtl/bpsw_buf_links.sv
rtl/bpsw_buf_group.sv
rtl/bpsw_buf.sv
rtl/bpsw_cfg_pkg.sv
rtl/bpsw_cfg_fifo.sv
rtl/bpsw_cfg_read.sv
rtl/bpsw_cfg.sv
rtl/bpsw_err_arb.sv
rtl/bpsw_err_msi.sv
rtl/bpsw_err_msg.sv
rtl/bpsw_err_port.sv
rtl/bpsw_err.sv
rtl/bpsw_fab_pkg.sv
rtl/bpsw_fab_rr.sv
rtl/bpsw_fab_alloc.sv
rtl/bpsw_fab_inbuf.sv
rtl/bpsw_fab_crd.sv
rtl/bpsw_fab_mux.sv
rtl/bpsw_leaf.sv
rtl/bpsw_ordq_pkg.sv
rtl/bpsw_ordq_queue.sv
rtl/bpsw_ordq_sched.sv
rtl/bpsw_ordq_rdp.sv
rtl/bpsw_ordq.sv
rtl/bpsw_plsel_pkg.sv
rtl/bpsw_plsel_ackq.sv
rtl/bpsw_plsel_stream.sv
rtl/bpsw_plsel_rule.sv
rtl/bpsw_plsel_ecr.sv
rtl/bpsw_plsel.sv
rtl/bpsw_route_pkg.sv
rtl/bpsw_route_lane.sv
rtl/bpsw_route.sv
rtl/bpsw_rx_pkg.sv
rtl/bpsw_rx_decode.sv
rtl/bpsw_rx_credit.sv
rtl/bpsw_rx.sv
rtl/bpsw_spine.sv
rtl/bpsw_tx_pkg.sv
rtl/bpsw_ram_1r1w.sv
rtl/bpsw_tx_order.sv
rtl/bpsw_tx_srcq.sv
rtl/bpsw_tx_fc.sv
rtl/bpsw_tx_ofifo.sv
rtl/bpsw_tx_ecr.sv
rtl/bpsw_tx_ackq.sv
rtl/bpsw_tx.sv
rtl/bpsw_top.sv
