-f rtl/common/bj_common.f
-f rtl/fwd/bj_fwd.f
dv/unit/fwd/tb_fwd_pipeline.sv
rtl/fwd/bj_fwd_assert_arbiter.sv
