[tasks]
prove
less

[options]
prove: mode prove
less: mode bmc
less: depth 20
less: expect fail

[engines]
prove: abc pdr
less: smtbmc yices

[script]
prove: read_slang -DBJ_FORMAL --top bj_fv_tx_no_underrun bj_pkg.sv bj_ram_tp.sv bj_tx_row_fifo.sv bj_tx_reader.sv bj_tx_fetch.sv bj_fv_tx_no_underrun.sv -I .
less: read_slang -DBJ_FORMAL --top bj_fv_tx_no_underrun -G STAGE_LESS=1 bj_pkg.sv bj_ram_tp.sv bj_tx_row_fifo.sv bj_tx_reader.sv bj_tx_fetch.sv bj_fv_tx_no_underrun.sv -I .
prep -top bj_fv_tx_no_underrun
memory_map
opt -fast

[files]
../../../rtl/pkg/bj_pkg.sv
../../../rtl/common/bj_assert.svh
../../../rtl/common/bj_ram_tp.sv
../../../rtl/tx/bj_tx_row_fifo.sv
../../../rtl/tx/bj_tx_reader.sv
../../../rtl/tx/bj_tx_fetch.sv
../bj_fv_tx_no_underrun.sv
