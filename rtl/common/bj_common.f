+incdir+rtl/common
rtl/pkg/bj_pkg.sv
rtl/common/bj_ram_sp.sv
rtl/common/bj_ram_tp.sv
rtl/common/bj_ram_banked.sv
rtl/common/bj_ram_lvt.sv
rtl/common/bj_ram_sp_macro.sv
rtl/common/bj_ram_tp_macro.sv
rtl/common/bj_fifo.sv
rtl/common/bj_rr_arb.sv
rtl/common/bj_reset_sync.sv
rtl/common/bj_crc_pkg.sv
