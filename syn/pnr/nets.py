PERIOD = 2270

# Seven-input OR of the evt vectors in sl_top, taken as an OR4x1 into an OR2x2
# at the slow corner with a 2 fF load (99 ps in OpenSTA).
EVT_OR_PS = 100

UNITS = [
    "sl_timing",
    "sl_link_align",
    "sl_unpack_norm",
    "sl_mac_array",
    "sl_weight_store",
    "sl_frame_builder",
    "sl_slow_ctrl",
]

# NETS BETWEEN UNITS
# receiver port: list of (driver unit, driver port); "top" marks an sl_top pin
# and "sl_rst_gen" the reset synchronizers.
SOURCES = {
    ("sl_timing", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_timing", "fcmd_i"): [("top", "fcmd")],
    ("sl_timing", "bx_marker_i"): [("top", "bx_marker")],
    ("sl_timing", "tcfg_shadow_i"): [("sl_slow_ctrl", "tcfg_shadow_o")],
    ("sl_timing", "commit_req_i"): [("sl_slow_ctrl", "commit_req_o")],
    ("sl_timing", "store_sts_i"): [("sl_weight_store", "store_sts_o")],
    ("sl_timing", "pointuse_done_i"): [("sl_frame_builder", "pointuse_done_o")],
    ("sl_link_align", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_link_align", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_link_align", "link_data_i"): [("top", "link_data")],
    ("sl_link_align", "link_valid_i"): [("top", "link_valid")],
    ("sl_link_align", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_link_align", "tcfg_i"): [("sl_timing", "tcfg_o")],
    ("sl_link_align", "rd_seq_i"): [("sl_timing", "rd_seq_o")],
    ("sl_link_align", "rd_xrec_i"): [("sl_timing", "rd_xrec_o")],
    ("sl_link_align", "sync_hist_i"): [("sl_timing", "sync_hist_o")],
    ("sl_link_align", "link_reset_i"): [("sl_timing", "link_reset_o")],
    ("sl_link_align", "lane_enable_i"): [("sl_slow_ctrl", "lane_enable_o")],
    ("sl_link_align", "lane_realign_i"): [("sl_slow_ctrl", "lane_realign_o")],
    ("sl_unpack_norm", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_unpack_norm", "aligned_i"): [("sl_link_align", "aligned_o")],
    ("sl_unpack_norm", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_unpack_norm", "fcfg_i"): [("sl_slow_ctrl", "fcfg_o")],
    ("sl_unpack_norm", "cfg_switch_i"): [("sl_timing", "cfg_switch_o")],
    ("sl_mac_array", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_mac_array", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_mac_array", "features_i"): [("sl_unpack_norm", "features_o")],
    ("sl_mac_array", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_mac_array", "slot_i"): [("sl_timing", "slot_o")],
    ("sl_mac_array", "cfg_switch_i"): [("sl_timing", "cfg_switch_o")],
    ("sl_mac_array", "fcfg_i"): [("sl_slow_ctrl", "fcfg_o")],
    ("sl_mac_array", "wbus_i"): [("sl_weight_store", "wbus_o")],
    ("sl_weight_store", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_weight_store", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_weight_store", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_weight_store", "repair_i"): [("sl_mac_array", "repair_o")],
    ("sl_weight_store", "store_cmd_i"): [("sl_timing", "store_cmd_o")],
    ("sl_weight_store", "wreq_i"): [("sl_slow_ctrl", "wreq_o")],
    ("sl_frame_builder", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_frame_builder", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_frame_builder", "acc_i"): [("sl_mac_array", "acc_o")],
    ("sl_frame_builder", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_frame_builder", "tcfg_i"): [("sl_timing", "tcfg_o")],
    ("sl_frame_builder", "wr_seq_i"): [("sl_timing", "wr_seq_o")],
    ("sl_frame_builder", "out_seq_i"): [("sl_timing", "out_seq_o")],
    ("sl_frame_builder", "out_xrec_i"): [("sl_timing", "out_xrec_o")],
    ("sl_frame_builder", "out_warm_i"): [("sl_timing", "out_warm_o")],
    ("sl_frame_builder", "cfg_switch_i"): [("sl_timing", "cfg_switch_o")],
    ("sl_frame_builder", "fcfg_i"): [("sl_slow_ctrl", "fcfg_o")],
    ("sl_slow_ctrl", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_slow_ctrl", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_slow_ctrl", "scl_i"): [("top", "scl_i")],
    ("sl_slow_ctrl", "sda_i"): [("top", "sda_i")],
    ("sl_slow_ctrl", "i2c_addr_i"): [("top", "i2c_addr")],
    ("sl_slow_ctrl", "evt_i"): [(unit, "evt_o") for unit in UNITS],
    ("sl_slow_ctrl", "lane_status_i"): [("sl_link_align", "lane_status_o")],
    ("sl_slow_ctrl", "commit_i"): [("sl_timing", "commit_o")],
    ("sl_slow_ctrl", "pending_i"): [("sl_timing", "pending_o")],
    ("sl_slow_ctrl", "commit_err_i"): [("sl_timing", "commit_err_o")],
    ("sl_slow_ctrl", "loaded_i"): [("sl_timing", "loaded_o")],
    ("sl_slow_ctrl", "set_id_i"): [("sl_timing", "set_id_o")],
    ("sl_slow_ctrl", "running_i"): [("sl_timing", "running_o")],
    ("sl_slow_ctrl", "bx_i"): [("sl_timing", "bx_o")],
    ("sl_slow_ctrl", "orbit_i"): [("sl_timing", "orbit_o")],
    ("sl_slow_ctrl", "tcfg_i"): [("sl_timing", "tcfg_o")],
    ("sl_slow_ctrl", "store_sts_i"): [("sl_weight_store", "store_sts_o")],
    ("sl_slow_ctrl", "wrsp_i"): [("sl_weight_store", "wrsp_o")],
}

TOP_OUTPUTS = {
    ("sl_frame_builder", "out_data_o"): "out_data",
    ("sl_frame_builder", "out_strobe_o"): "out_strobe",
    ("sl_slow_ctrl", "sda_oe_o"): "sda_oe",
}

# Logic in sl_top between a driver and its receiver, in ps
GLUE = {("sl_slow_ctrl", "evt_i"): (EVT_OR_PS, "the OR in sl_top")}
