rtl/bm/bj_bm_free_list.sv
rtl/bm/bj_bm_read_count.sv
rtl/bm/bj_bm_wheel.sv
rtl/bm/bj_bm_wheel_grant.sv
rtl/bm/bj_bm_bank.sv
rtl/bm/bj_bm_discard.sv
rtl/bm/bj_bm_allocator.sv
rtl/bm/bj_bm_admission.sv
rtl/bm/bj_buffer_manager.sv
