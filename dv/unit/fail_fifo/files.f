+incdir+rtl
rtl/ast_fifo_store.v
rtl/ast_fail_fifo.v
dv/sva/ast_fail_fifo_chk.sv
dv/cov/ast_fail_fifo_cov.sv
dv/unit/fail_fifo/tb_fail_fifo.sv
