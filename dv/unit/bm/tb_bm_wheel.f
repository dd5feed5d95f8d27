-f rtl/common/bj_common.f
-f rtl/bm/bj_bm.f
dv/unit/bm/tb_bm_wheel.sv
