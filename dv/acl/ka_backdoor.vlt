`verilator_config
// The RAM wrapper's storage is public to the harness, which finds the level
// memories among it by the rows it writes
public_flat_rw -module "kt_ram_sp" -var "*"
