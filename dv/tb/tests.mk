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

# control outputs known from an unknown start (also run on the netlist)
TOP_TESTS                    += reset_known
TOP_CLUSTER_reset_known      =  6
TOP_ARGS_reset_known         =  +test=reset_known

# memory content and functional traffic
TOP_TESTS                    += random_init
TOP_CLUSTER_random_init      =  4
TOP_ARGS_random_init         =  +test=random_init

TOP_TESTS                    += bypass
TOP_CLUSTER_bypass           =  4
TOP_ARGS_bypass              =  +test=bypass

# transparent runs on random content: S and group latency
TOP_TESTS                    += tr_keep_16_1
TOP_CLUSTER_tr_keep_16_1     =  1
TOP_ARGS_tr_keep_16_1        =  +test=tr_keep_16_1

TOP_TESTS                    += tr_keep_16_2
TOP_CLUSTER_tr_keep_16_2     =  2
TOP_ARGS_tr_keep_16_2        =  +test=tr_keep_16_2

TOP_TESTS                    += tr_keep_16_3
TOP_CLUSTER_tr_keep_16_3     =  3
TOP_ARGS_tr_keep_16_3        =  +test=tr_keep_16_3

TOP_TESTS                    += tr_keep_64_1
TOP_CLUSTER_tr_keep_64_1     =  1
TOP_ARGS_tr_keep_64_1        =  +test=tr_keep_64_1

TOP_TESTS                    += tr_keep_64_2
TOP_CLUSTER_tr_keep_64_2     =  2
TOP_ARGS_tr_keep_64_2        =  +test=tr_keep_64_2

# S 256 and S 64 at latency 3 need a test geometry of 256 words per latency (cluster 8)
TOP_TESTS                    += tr_keep_64_3
TOP_CLUSTER_tr_keep_64_3     =  8
TOP_ARGS_tr_keep_64_3        =  +test=tr_keep_64_3

TOP_TESTS                    += tr_keep_256_1
TOP_CLUSTER_tr_keep_256_1    =  8
TOP_ARGS_tr_keep_256_1       =  +test=tr_keep_256_1

TOP_TESTS                    += tr_keep_256_2
TOP_CLUSTER_tr_keep_256_2    =  8
TOP_ARGS_tr_keep_256_2       =  +test=tr_keep_256_2

TOP_TESTS                    += tr_keep_256_3
TOP_CLUSTER_tr_keep_256_3    =  8
TOP_ARGS_tr_keep_256_3       =  +test=tr_keep_256_3

# transparent faults, functional traffic, ABORT and reset
TOP_TESTS                    += tr_saf
TOP_CLUSTER_tr_saf           =  1
TOP_ARGS_tr_saf              =  +test=tr_saf

TOP_TESTS                    += tr_func
TOP_CLUSTER_tr_func          =  1
TOP_ARGS_tr_func             =  +test=tr_func

TOP_TESTS                    += tr_abort
TOP_CLUSTER_tr_abort         =  1
TOP_ARGS_tr_abort            =  +test=tr_abort

TOP_TESTS                    += tr_reset
TOP_CLUSTER_tr_reset         =  1
TOP_ARGS_tr_reset            =  +test=tr_reset

# serial register: tester flow through the TDR only at four tck periods (6, 14, 46 and 122
# against a clk period of 10), each on a loaded program with stop-on-fail and rerun-and-skip reruns
TOP_TESTS                    += tdr_flow_3
TOP_CLUSTER_tdr_flow_3       =  0
TOP_ARGS_tdr_flow_3          =  +test=tdr_flow_3 +tck_half=3

TOP_TESTS                    += tdr_flow_7
TOP_CLUSTER_tdr_flow_7       =  0
TOP_ARGS_tdr_flow_7          =  +test=tdr_flow_7 +tck_half=7

TOP_TESTS                    += tdr_flow_23
TOP_CLUSTER_tdr_flow_23      =  0
TOP_ARGS_tdr_flow_23         =  +test=tdr_flow_23 +tck_half=23

TOP_TESTS                    += tdr_flow_61
TOP_CLUSTER_tdr_flow_61      =  0
TOP_ARGS_tdr_flow_61         =  +test=tdr_flow_61 +tck_half=61

# serial register: resets, overrun, meeting accesses and review rows
# (the overrun needs a tck period of 6 or less, tdr_meet a period that moves the phase to clk)
TOP_TESTS                    += tdr_resets
TOP_CLUSTER_tdr_resets       =  0
TOP_ARGS_tdr_resets          =  +test=tdr_resets

TOP_TESTS                    += tdr_overrun
TOP_CLUSTER_tdr_overrun      =  0
TOP_ARGS_tdr_overrun         =  +test=tdr_overrun +tck_half=3

TOP_TESTS                    += tdr_meet
TOP_CLUSTER_tdr_meet         =  0
TOP_ARGS_tdr_meet            =  +test=tdr_meet +tck_half=23

TOP_TESTS                    += dr7
TOP_CLUSTER_dr7              =  7
TOP_ARGS_dr7                 =  +test=dr7

TOP_TESTS                    += dr8
TOP_CLUSTER_dr8              =  0
TOP_ARGS_dr8                 =  +test=dr8 +tck_half=7

TOP_TESTS                    += dr9
TOP_CLUSTER_dr9              =  0
TOP_ARGS_dr9                 =  +test=dr9

# stop-on-fail: CONTINUE written while the fail FIFO is full
TOP_TESTS                    += continue_full
TOP_CLUSTER_continue_full    =  0
TOP_ARGS_continue_full       =  +test=continue_full +runctl_case=dv/tests/cases/a4_stuckcol_stop

TOP_TESTS                    += continue_full_mix8
TOP_CLUSTER_continue_full_mix8 = 4
TOP_ARGS_continue_full_mix8  =  +test=continue_full +runctl_case=dv/tests/cases/mix8_allports_stop

# random start state of the design's registers, two seeds each
TOP_TESTS                    += por_1_rstart_1
TOP_CLUSTER_por_1_rstart_1   =  1
TOP_ARGS_por_1_rstart_1      =  +test=por_1 +random_start $(call SIM_RANDOM_INIT,1)

TOP_TESTS                    += por_1_rstart_2
TOP_CLUSTER_por_1_rstart_2   =  1
TOP_ARGS_por_1_rstart_2      =  +test=por_1 +random_start $(call SIM_RANDOM_INIT,2)

TOP_TESTS                    += por_4_rstart_1
TOP_CLUSTER_por_4_rstart_1   =  4
TOP_ARGS_por_4_rstart_1      =  +test=por_4 +random_start $(call SIM_RANDOM_INIT,1)

TOP_TESTS                    += por_4_rstart_2
TOP_CLUSTER_por_4_rstart_2   =  4
TOP_ARGS_por_4_rstart_2      =  +test=por_4 +random_start $(call SIM_RANDOM_INIT,2)

TOP_TESTS                    += saf_rstart_1
TOP_CLUSTER_saf_rstart_1     =  0
TOP_ARGS_saf_rstart_1        =  +case=dv/tests/cases/a4_marchc_saf +random_start $(call SIM_RANDOM_INIT,1)

TOP_TESTS                    += saf_rstart_2
TOP_CLUSTER_saf_rstart_2     =  0
TOP_ARGS_saf_rstart_2        =  +case=dv/tests/cases/a4_marchc_saf +random_start $(call SIM_RANDOM_INIT,2)

# start edge after a configuration write: each checked register flipped to a refused and back to an
# accepted value with START in the next transfer, over APB and over the serial register
TOP_TESTS                    += startcheck_flips
TOP_CLUSTER_startcheck_flips =  0
TOP_ARGS_startcheck_flips    =  +test=startcheck_flips

TOP_TESTS                    += startcheck_flips_tdr
TOP_CLUSTER_startcheck_flips_tdr = 0
TOP_ARGS_startcheck_flips_tdr =  +test=startcheck_flips +tdr +tck_half=7

# requests while a start is pending, and power-on starts around reset
TOP_TESTS                    += startcheck_pending
TOP_CLUSTER_startcheck_pending = 0
TOP_ARGS_startcheck_pending  =  +test=startcheck_pending

TOP_TESTS                    += startcheck_por
TOP_CLUSTER_startcheck_por   =  0
TOP_ARGS_startcheck_por      =  +test=startcheck_por

# a configuration write at the first edge out of reset meets a por_start held through reset
TOP_TESTS                    += startcheck_por_write
TOP_CLUSTER_startcheck_por_write = 0
TOP_ARGS_startcheck_por_write =  +test=startcheck_por_write

# TR_BASE over successive transparent runs on 48 words, and after runs with no grant
TOP_TESTS                    += startcheck_tr_base
TOP_CLUSTER_startcheck_tr_base = 3
TOP_ARGS_startcheck_tr_base  =  +test=startcheck_tr_base

# APB and TDR requests at fixed edge distances (a tck period of two clk periods keeps the phase)
TOP_TESTS                    += startcheck_mixed
TOP_CLUSTER_startcheck_mixed =  0
TOP_ARGS_startcheck_mixed    =  +test=startcheck_mixed +tck_half=10

# ABORT while waiting for a grant, STOPPED, in WAIT_DRAIN and inside a pause of 2^32-1 cycles
TOP_TESTS                    += abort_states
TOP_CLUSTER_abort_states     =  0
TOP_ARGS_abort_states        =  +test=abort_states

# ABORT at every edge of a pause after an element and of a leading pause, each followed by a
# checked run with pauses of 1 to 300 cycles
TOP_TESTS                    += abort_pause_edges
TOP_CLUSTER_abort_pause_edges = 0
TOP_ARGS_abort_pause_edges   =  +test=abort_pause_edges

# FAIL_POP at the edge of a push, once with the FIFO full
TOP_TESTS                    += pop_meet
TOP_CLUSTER_pop_meet         =  0
TOP_ARGS_pop_meet            =  +test=pop_meet

# fail event port: every event of a case against the model's log of every failing read
TOP_TESTS                    += events_stuckcol_normal
TOP_CLUSTER_events_stuckcol_normal = 0
TOP_ARGS_events_stuckcol_normal =  +case=dv/tests/cases/a4_stuckcol_normal +events

TOP_TESTS                    += events_stuckcol_stop
TOP_CLUSTER_events_stuckcol_stop = 0
TOP_ARGS_events_stuckcol_stop =  +case=dv/tests/cases/a4_stuckcol_stop +events

TOP_TESTS                    += events_stuckcol_rerun
TOP_CLUSTER_events_stuckcol_rerun = 0
TOP_ARGS_events_stuckcol_rerun =  +case=dv/tests/cases/a4_stuckcol_rerun +events

TOP_TESTS                    += events_allports_stop
TOP_CLUSTER_events_allports_stop = 4
TOP_ARGS_events_allports_stop =  +case=dv/tests/cases/mix8_allports_stop +events

TOP_TESTS                    += events_mixed_rerun
TOP_CLUSTER_events_mixed_rerun = 6
TOP_ARGS_events_mixed_rerun  =  +case=dv/tests/cases/g2_stuckcol_rerun +events

TOP_TESTS                    += events_final_read_stop
TOP_CLUSTER_events_final_read_stop = 3
TOP_ARGS_events_final_read_stop =  +case=dv/tests/cases/l3_final_read_stop +events

TOP_TESTS                    += events_transparent
TOP_CLUSTER_events_transparent = 1
TOP_ARGS_events_transparent  =  +case=dv/tests/cases/a6_tr_saf0 +events
