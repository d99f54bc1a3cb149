`verilator_config

// Count stores that the harness upsets
public_flat_rw -module "sl_px_flop_array" -var "mem_q"
public_flat_rw -module "sl_px_hit_count" -var "hold_q"
