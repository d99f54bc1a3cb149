PERIOD = 3125

# Seven-input OR of the evt vectors in sl_px_top, the same structure as in
# sl_top (an OR4x1 into an OR2x2 at the slow corner, 99 ps in OpenSTA).
EVT_OR_PS = 100

UNITS = [
    "sl_px_timing",
    "sl_px_hit_in",
    "sl_px_hit_mem",
    "sl_px_bx_table",
    "sl_px_trigger",
    "sl_px_readout",
    "sl_px_slow_ctrl",
]

# NETS BETWEEN UNITS
# receiver port: list of (driver unit, driver port); "top" marks an
# sl_px_top pin and "sl_rst_gen" the reset synchronizers.
RESETS = {
    (unit, port): [("sl_rst_gen", port.replace("_ni", "_no"))] for unit in UNITS for port in ("rst_ni", "rst_vote_ni")
}
TICK = [("sl_px_timing", "tick_o")]
RCFG = [("sl_px_timing", "rcfg_o")]
CMD = [("sl_px_timing", "cmd_o")]
CLOSE = [("sl_px_timing", "close_o")]

SOURCES = {
    **RESETS,
    ("sl_px_timing", "bx_marker_i"): [("top", "bx_marker")],
    ("sl_px_timing", "fcmd_i"): [("top", "fcmd")],
    ("sl_px_timing", "rcfg_shadow_i"): [("sl_px_slow_ctrl", "rcfg_shadow_o")],
    ("sl_px_hit_in", "tick_i"): TICK,
    ("sl_px_hit_in", "rcfg_i"): RCFG,
    ("sl_px_hit_in", "cmd_i"): CMD,
    ("sl_px_hit_in", "close_i"): CLOSE,
    ("sl_px_hit_in", "free_i"): [("sl_px_trigger", "free_o")],
    ("sl_px_hit_in", "hit_valid_i"): [("top", "hit_valid")],
    ("sl_px_hit_in", "hit_data_i"): [("top", "hit_data")],
    ("sl_px_hit_mem", "tick_i"): TICK,
    ("sl_px_hit_mem", "mem_wr_i"): [("sl_px_hit_in", "mem_wr_o")],
    ("sl_px_hit_mem", "mem_rd_req_i"): [("sl_px_readout", "mem_rd_req_o")],
    ("sl_px_bx_table", "tick_i"): TICK,
    ("sl_px_bx_table", "rcfg_i"): RCFG,
    ("sl_px_bx_table", "cmd_i"): CMD,
    ("sl_px_bx_table", "close_i"): CLOSE,
    ("sl_px_bx_table", "close_bx_i"): [("sl_px_timing", "close_bx_o")],
    ("sl_px_bx_table", "counts_i"): [("sl_px_hit_in", "counts_o")],
    ("sl_px_bx_table", "row_req_i"): [("sl_px_trigger", "row_req_o")],
    ("sl_px_trigger", "tick_i"): TICK,
    ("sl_px_trigger", "rcfg_i"): RCFG,
    ("sl_px_trigger", "cmd_i"): CMD,
    ("sl_px_trigger", "trig_i"): [("sl_px_timing", "trig_o")],
    ("sl_px_trigger", "row_rsp_i"): [("sl_px_bx_table", "row_rsp_o")],
    ("sl_px_trigger", "pop_i"): [("sl_px_readout", "pop_o")],
    ("sl_px_trigger", "retire_i"): [("sl_px_readout", "retire_o")],
    ("sl_px_readout", "tick_i"): TICK,
    ("sl_px_readout", "rcfg_i"): RCFG,
    ("sl_px_readout", "cmd_i"): CMD,
    ("sl_px_readout", "head_i"): [("sl_px_trigger", "head_o")],
    ("sl_px_readout", "head_valid_i"): [("sl_px_trigger", "head_valid_o")],
    ("sl_px_readout", "mem_rd_rsp_i"): [("sl_px_hit_mem", "mem_rd_rsp_o")],
    ("sl_px_slow_ctrl", "scl_i"): [("top", "scl_i")],
    ("sl_px_slow_ctrl", "sda_i"): [("top", "sda_i")],
    ("sl_px_slow_ctrl", "i2c_addr_i"): [("top", "i2c_addr")],
    ("sl_px_slow_ctrl", "evt_i"): [(unit, "evt_o") for unit in UNITS],
    ("sl_px_slow_ctrl", "discard_hits_i"): [("sl_px_hit_in", "discard_o")],
    ("sl_px_slow_ctrl", "discard_entries_i"): [("sl_px_trigger", "discard_o")],
    ("sl_px_slow_ctrl", "running_i"): [("sl_px_timing", "running_o")],
    ("sl_px_slow_ctrl", "busy_i"): [("sl_px_trigger", "busy_o")],
    ("sl_px_slow_ctrl", "queue_level_i"): [("sl_px_trigger", "level_o")],
    ("sl_px_slow_ctrl", "bx_i"): [("sl_px_timing", "bx_o")],
    ("sl_px_slow_ctrl", "orbit_i"): [("sl_px_timing", "orbit_o")],
    ("sl_px_slow_ctrl", "event_count_i"): [("sl_px_timing", "event_count_o")],
    ("sl_px_slow_ctrl", "rcfg_i"): RCFG,
    ("sl_px_slow_ctrl", "cfg_refused_i"): [("sl_px_timing", "cfg_refused_o")],
    ("sl_px_slow_ctrl", "skip_lost_i"): [("sl_px_trigger", "skip_lost_o")],
    ("sl_px_slow_ctrl", "lost_count_i"): [("sl_px_bx_table", "lost_count_o")],
}

TOP_OUTPUTS = {
    ("sl_px_timing", "ts_o"): "ts",
    ("sl_px_hit_in", "hit_ready_o"): "hit_ready",
    ("sl_px_trigger", "busy_o"): "busy",
    ("sl_px_readout", "out_data_o"): "out_data",
    ("sl_px_readout", "out_strobe_o"): "out_strobe",
    ("sl_px_slow_ctrl", "sda_oe_o"): "sda_oe",
}

# Logic in sl_px_top between a driver and its receiver, in ps
GLUE = {("sl_px_slow_ctrl", "evt_i"): (EVT_OR_PS, "the OR in sl_px_top")}
