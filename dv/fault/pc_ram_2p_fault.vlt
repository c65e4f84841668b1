`verilator_config

// The flop array of the RAM wrapper is flipped through VPI by the fault injection.
public_flat_rw -module "pc_ram_2p" -var "memory"
