dv/fault/pc_ram_2p_fault.sv
dv/fault/pc_ram_2p_fault.c
