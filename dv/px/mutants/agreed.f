dv/px/mutants/sl_px_read_seq_agreed.sv
