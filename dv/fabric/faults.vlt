`verilator_config

// Both CAM copies are written by the fault scenarios between clock edges.
public_flat_rw -module "pc_cam" -var "copy_q"
