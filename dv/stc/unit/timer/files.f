+incdir+rtl/stc
rtl/stc/ast_stc_timer.v
dv/stc/unit/timer/stc_timer_bench.sv
dv/stc/unit/timer/tb_timer.sv
