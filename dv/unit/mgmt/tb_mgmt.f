-f rtl/common/bj_common.f
-f rtl/mgmt/bj_mgmt.f
-f rtl/time/bj_time.f
dv/unit/mgmt/tb_mgmt.sv
