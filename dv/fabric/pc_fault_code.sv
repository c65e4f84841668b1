// Codewords of the input buffer's cell link and free-list entries, for the fault scenarios.
module pc_fault_code;

  localparam int CellWidth = pc_pkg::IN_CELL_W;
  localparam int CodeWidth = CellWidth + pc_secded_pkg::check_bits(CellWidth);
  localparam int HammingWidth = CodeWidth - CellWidth - 1;

  export "DPI-C" function pc_cell_code;

  // Cell index low, Hamming checks above, overall parity on top
  function automatic int pc_cell_code(input int index);
    logic [CellWidth-1:0] data;
    logic [HammingWidth-1:0] hamming;
    data = CellWidth'(index);
    for (int c = 0; c < HammingWidth; c++) begin
      hamming[c] = ^(data & CellWidth'(pc_secded_pkg::check_mask(CellWidth, c)));
    end
    return int'({^{hamming, data}, hamming, data});
  endfunction

endmodule

bind pc_switch pc_fault_code u_fault_code ();
