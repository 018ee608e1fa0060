+incdir+rtl
rtl/ast_fail_count.v
dv/sva/ast_fail_count_chk.sv
dv/unit/fail_count/tb_fail_count.sv
