rtl/ast_down_count.v
dv/sva/ast_down_count_chk.sv
dv/unit/down_count/tb_down_count.sv
