`verilator_config

// Copy flops of the triplicated registers only
public_flat_rw -module "DFF*_ASAP7_75t_R_copy" -var "IQN"
