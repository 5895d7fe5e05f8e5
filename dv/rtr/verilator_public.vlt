`verilator_config

// Upsets from the router's harness
public_flat_rw -module "mlg_ram_2p" -var "mem"
public_flat_rw -module "mlg_tmr_copy" -var "copy_q_r"
