# ============================================================================
# tests.mk : memory BIST and scan network system tests
# ============================================================================

# faults that need spare rows
PSN_SYS_TESTS        += sys_rows
PSN_SYS_ARGS_sys_rows = +test=sys_rows +seed=1

# faults that need spare IOs
PSN_SYS_TESTS        += sys_cols
PSN_SYS_ARGS_sys_cols = +test=sys_cols +seed=2

# a row and an IO on every host that has both
PSN_SYS_TESTS         += sys_mixed
PSN_SYS_ARGS_sys_mixed = +test=sys_mixed +seed=3

# random repairable cells
PSN_SYS_TESTS          += sys_random
PSN_SYS_ARGS_sys_random = +test=sys_random +seed=4
