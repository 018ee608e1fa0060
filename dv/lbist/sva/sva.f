+incdir+rtl/lbist
+incdir+rtl/lbist/cfg
+incdir+dv/include
dv/lbist/sva/ast_lbist_apb_chk.sv
dv/lbist/sva/ast_lbist_capture_chk.sv
dv/lbist/sva/ast_lbist_load_chk.sv
dv/lbist/sva/ast_lbist_word_chk.sv
dv/lbist/sva/ast_lbist_compactor_chk.sv
dv/lbist/sva/ast_lbist_misr_chk.sv
dv/lbist/sva/ast_lbist_regs_chk.sv
dv/lbist/sva/ast_lbist_bind.sv
