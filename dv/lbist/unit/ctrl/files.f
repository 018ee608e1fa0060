+incdir+rtl/lbist
rtl/lbist/ast_lbist_ctrl.v
dv/lbist/unit/ctrl/ast_lbist_ctrl_chk.sv
dv/lbist/unit/ctrl/tb_ctrl.sv
