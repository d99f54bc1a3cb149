`verilator_config
public_flat_rw -module "DFF*_ASAP7_75t_R" -var "int_fwire_IQN"
