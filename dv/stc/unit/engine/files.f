+incdir+rtl/stc
rtl/ast_sync.v
rtl/stc/ast_stc_engine.v
dv/stc/unit/engine/stc_engine_bench.sv
dv/stc/unit/engine/tb_engine.sv
