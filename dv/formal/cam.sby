[options]
mode prove

[engines]
abc pdr

[script]
read_slang pc_pkg.sv pc_cam.sv cam_formal.sv --top cam_formal
prep -top cam_formal

[files]
../../rtl/pc_pkg.sv
../../rtl/pc_cam.sv
cam_formal.sv
