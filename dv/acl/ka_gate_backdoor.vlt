`verilator_config
// The netlist keeps no RAM wrapper, so the harness finds the level memories
// in the storage of the macro model instead
public_flat_rw -module "fakeram7_2048x39" -var "mem"
