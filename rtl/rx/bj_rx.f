rtl/rx/bj_rx_ct_prog.sv
rtl/rx/bj_rx_ct_ring.sv
rtl/rx/bj_rx_context.sv
rtl/rx/bj_rx_adapter.sv
rtl/rx/bj_rx_gearbox.sv
