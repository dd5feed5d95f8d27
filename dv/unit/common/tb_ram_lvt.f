-f rtl/common/bj_common.f
dv/unit/common/tb_ram_lvt.sv
