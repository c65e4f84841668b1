// Bit flips in a RAM wrapper, bound into every pc_ram_2p of a testbench build.
module pc_ram_2p_fault #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 144,
    parameter bit USE_MACRO = 1'b0,
    parameter int COLUMN_W = 32
);

  import "DPI-C" context function int pc_flip_macro_bit(
    input string model,
    input int address,
    input int bit_index
  );
  import "DPI-C" context function int pc_flip_stored_bit(
    input string array,
    input int index,
    input int bit_index
  );
  export "DPI-C" function pc_ram_flip;

  // WRAPPER NAME
  // The name is taken outside any block, because a simulator may add an unnamed block to %m.
  string instance_name;

  initial instance_name = $sformatf("%m");

  function automatic string wrapper();
    for (int i = instance_name.len() - 1; i > 0; i--) begin
      if (instance_name[i] == ".") return instance_name.substr(0, i - 1);
    end
    return instance_name;
  endfunction

  // Flips one stored bit. Returns 0, or -1 when the address or bit is out of range.
  // A macro column flips its own bit, reached by its scope. The flop array is written by
  // always_ff in the wrapper, so the simulator flips that bit through its own access.
  function automatic int pc_ram_flip(input int address, input int bit_index);
    if (address < 0 || address >= DEPTH || bit_index < 0 || bit_index >= WIDTH) return -1;
    if (USE_MACRO) begin
      return pc_flip_macro_bit(
          $sformatf(
              "%s.g_column[%0d].g_used.g_sram.u_sram.u_core", wrapper(), bit_index / COLUMN_W
          ),
          address,
          bit_index % COLUMN_W
      );
    end
    return pc_flip_stored_bit({wrapper(), ".g_flop.memory"}, address, bit_index);
  endfunction

endmodule

bind pc_ram_2p pc_ram_2p_fault #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .USE_MACRO(USE_MACRO),
    .COLUMN_W(FULL_W)
) u_fault ();
