# ============================================================================
# tests_capture.mk : SH_CAPTURE writes inside a capture sequence
# ============================================================================

# ----------------------------------------------------------------------------
# Row SMALL8, W = 8
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += cap_mid_s_up_w8
PSN_CONFIG_cap_mid_s_up_w8 = 1
PSN_TOP_TESTS      += cap_mid_s_down_w8
PSN_CONFIG_cap_mid_s_down_w8 = 1
PSN_TOP_TESTS      += cap_mid_q_up_w8
PSN_CONFIG_cap_mid_q_up_w8 = 1
PSN_TOP_TESTS      += cap_mid_q_down_w8
PSN_CONFIG_cap_mid_q_down_w8 = 1

# ----------------------------------------------------------------------------
# Row SMALL32, W = 32
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += cap_mid_s_up_w32
PSN_CONFIG_cap_mid_s_up_w32 = 3
PSN_TOP_TESTS      += cap_mid_s_down_w32
PSN_CONFIG_cap_mid_s_down_w32 = 3
PSN_TOP_TESTS      += cap_mid_q_up_w32
PSN_CONFIG_cap_mid_q_up_w32 = 3
PSN_TOP_TESTS      += cap_mid_q_down_w32
PSN_CONFIG_cap_mid_q_down_w32 = 3
