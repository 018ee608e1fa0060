# ============================================================================
# tests.mk : top-level directed tests
# ============================================================================

# March C- cycle counts by order and latency
TOP_TESTS                    += cycles_0_1
TOP_CLUSTER_cycles_0_1       =  1
TOP_ARGS_cycles_0_1          =  +test=cycles_0_1

TOP_TESTS                    += cycles_0_2
TOP_CLUSTER_cycles_0_2       =  2
TOP_ARGS_cycles_0_2          =  +test=cycles_0_2

TOP_TESTS                    += cycles_0_3
TOP_CLUSTER_cycles_0_3       =  3
TOP_ARGS_cycles_0_3          =  +test=cycles_0_3

TOP_TESTS                    += cycles_1_1
TOP_CLUSTER_cycles_1_1       =  1
TOP_ARGS_cycles_1_1          =  +test=cycles_1_1

TOP_TESTS                    += cycles_1_2
TOP_CLUSTER_cycles_1_2       =  2
TOP_ARGS_cycles_1_2          =  +test=cycles_1_2

TOP_TESTS                    += cycles_1_3
TOP_CLUSTER_cycles_1_3       =  3
TOP_ARGS_cycles_1_3          =  +test=cycles_1_3

TOP_TESTS                    += cycles_2_1
TOP_CLUSTER_cycles_2_1       =  1
TOP_ARGS_cycles_2_1          =  +test=cycles_2_1

TOP_TESTS                    += cycles_2_2
TOP_CLUSTER_cycles_2_2       =  2
TOP_ARGS_cycles_2_2          =  +test=cycles_2_2

TOP_TESTS                    += cycles_2_3
TOP_CLUSTER_cycles_2_3       =  3
TOP_ARGS_cycles_2_3          =  +test=cycles_2_3

# pauses
TOP_TESTS                    += pause_1
TOP_CLUSTER_pause_1          =  1
TOP_ARGS_pause_1             =  +test=pause_1

TOP_TESTS                    += pause_2
TOP_CLUSTER_pause_2          =  1
TOP_ARGS_pause_2             =  +test=pause_2

TOP_TESTS                    += pause_big
TOP_CLUSTER_pause_big        =  1
TOP_ARGS_pause_big           =  +test=pause_big

# run control
TOP_TESTS                    += abort_mid
TOP_CLUSTER_abort_mid        =  1
TOP_ARGS_abort_mid           =  +test=abort_mid

TOP_TESTS                    += refusals
TOP_CLUSTER_refusals         =  3
TOP_ARGS_refusals            =  +test=refusals

TOP_TESTS                    += func_mid
TOP_CLUSTER_func_mid         =  1
TOP_ARGS_func_mid            =  +test=func_mid

TOP_TESTS                    += stale_ack
TOP_CLUSTER_stale_ack        =  1
TOP_ARGS_stale_ack           =  +test=stale_ack

TOP_TESTS                    += pass_timeout
TOP_CLUSTER_pass_timeout     =  7
TOP_ARGS_pass_timeout        =  +test=pass_timeout

TOP_TESTS                    += reset_mid
TOP_CLUSTER_reset_mid        =  4
TOP_ARGS_reset_mid           =  +test=reset_mid

# power-on start on every cluster except the eight-word transparent one
TOP_TESTS                    += por_0
TOP_CLUSTER_por_0            =  0
TOP_ARGS_por_0               =  +test=por_0

TOP_TESTS                    += por_1
TOP_CLUSTER_por_1            =  1
TOP_ARGS_por_1               =  +test=por_1

TOP_TESTS                    += por_2
TOP_CLUSTER_por_2            =  2
TOP_ARGS_por_2               =  +test=por_2

TOP_TESTS                    += por_3
TOP_CLUSTER_por_3            =  3
TOP_ARGS_por_3               =  +test=por_3

TOP_TESTS                    += por_4
TOP_CLUSTER_por_4            =  4
TOP_ARGS_por_4               =  +test=por_4

TOP_TESTS                    += por_6
TOP_CLUSTER_por_6            =  6
TOP_ARGS_por_6               =  +test=por_6

TOP_TESTS                    += por_7
TOP_CLUSTER_por_7            =  7
TOP_ARGS_por_7               =  +test=por_7

# memory content and functional traffic
TOP_TESTS                    += random_init
TOP_CLUSTER_random_init      =  4
TOP_ARGS_random_init         =  +test=random_init

TOP_TESTS                    += bypass
TOP_CLUSTER_bypass           =  4
TOP_ARGS_bypass              =  +test=bypass
