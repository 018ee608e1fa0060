dv/sva/ast_access_chk.sv
dv/sva/ast_collar_chk.sv
dv/sva/ast_fail_fifo_chk.sv
dv/sva/ast_apb_regs_chk.sv
dv/sva/ast_prog_check_chk.sv
dv/sva/ast_down_count_chk.sv
dv/sva/ast_sequencer_chk.sv
dv/sva/ast_addr_gen_chk.sv
dv/sva/ast_fail_count_chk.sv
dv/sva/ast_tr_order_chk.sv
dv/sva/ast_transparent_chk.sv
dv/sva/ast_tdr_chk.sv
dv/sva/ast_mbist_chk.sv
