rtl/fwd/bj_fwd_pkg.sv
rtl/fwd/bj_fwd_arbiter.sv
rtl/fwd/bj_fwd_parse.sv
rtl/fwd/bj_fwd_index_table.sv
rtl/fwd/bj_fwd_fdb.sv
rtl/fwd/bj_fwd_fdb_engine.sv
rtl/fwd/bj_fwd_age.sv
rtl/fwd/bj_fwd_hit_ram.sv
rtl/fwd/bj_fwd_age_hits.sv
rtl/fwd/bj_fwd_result.sv
rtl/fwd/bj_fwd_pipeline.sv
