// Free-cell ring of pc_cbuf, banked so that a packet's cells leave in one cycle.
module pc_cbuf_free
  import pc_pkg::*;
#(
    parameter  int CELLS   = IN_CELLS,
    localparam int CELL_W  = $clog2(CELLS),
    localparam int COUNT_W = CELL_W + 1
) (
    input logic clk,
    input logic rst_n,  // also the flush, which starts a rebuild
    output logic ready,  // rebuild finished
    output logic rebuild_valid,  // BANKS cells joined the ring this cycle
    // POP, the next cells in ring order
    input pkt_cells_t pop_count,
    output logic [MAX_PKT_CELLS-1:0][CELL_W-1:0] pop_cells,
    // PUSH, lanes below push_count in ring order
    input pkt_cells_t push_count,
    input logic [MAX_PKT_CELLS-1:0][CELL_W-1:0] push_cells,
    output logic [COUNT_W-1:0] count,
    output err_event_t err
);

  localparam int BANKS = MAX_PKT_CELLS;
  localparam int BANK_W = $clog2(BANKS);
  localparam int SLOTS = CELLS / BANKS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int CHECK_W = pc_secded_pkg::check_bits(CELL_W);
  localparam int CODE_W = CELL_W + CHECK_W;
  localparam logic [1:0] ERR_SPACE = 2'b10;

  logic [CODE_W-1:0] bank_memory[BANKS][SLOTS];
  logic [COUNT_W-1:0] read_pointer;
  logic [COUNT_W-1:0] write_pointer;
  logic rebuilding;
  logic [SLOT_W-1:0] rebuild_slot;

  assign ready = !rebuilding;
  assign rebuild_valid = rebuilding;
  assign count = write_pointer - read_pointer;

  // POP READ
  logic [BANK_W-1:0] read_bank;
  logic [SLOT_W-1:0] read_slot;
  logic [BANKS-1:0][CODE_W-1:0] bank_read;
  logic [MAX_PKT_CELLS-1:0][CODE_W-1:0] lane_code;
  logic [MAX_PKT_CELLS-1:0][CHECK_W-1:0] lane_syndrome;
  logic [MAX_PKT_CELLS-1:0] lane_single;
  logic [MAX_PKT_CELLS-1:0] lane_double;

  assign read_bank = read_pointer[BANK_W-1:0];
  assign read_slot = read_pointer[BANK_W+:SLOT_W];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [SLOT_W-1:0] slot;
      slot = read_slot + SLOT_W'(BANK_W'(bank) < read_bank);
      bank_read[bank] = bank_memory[bank][slot];
    end
    for (int lane = 0; lane < MAX_PKT_CELLS; lane++) begin
      lane_code[lane] = bank_read[read_bank+BANK_W'(lane)];
    end
  end

  for (genvar lane = 0; lane < MAX_PKT_CELLS; lane++) begin : g_pop
    pc_secded_dec #(
        .DATA_W(CELL_W)
    ) u_dec (
        .code(lane_code[lane]),
        .data(pop_cells[lane]),
        .syndrome(lane_syndrome[lane]),
        .single_error(lane_single[lane]),
        .double_error(lane_double[lane])
    );
  end

  // PUSH ENCODE
  logic [MAX_PKT_CELLS-1:0][CODE_W-1:0] push_code;
  logic [BANK_W-1:0] write_bank;
  logic [SLOT_W-1:0] write_slot;

  for (genvar lane = 0; lane < MAX_PKT_CELLS; lane++) begin : g_push
    pc_secded_enc #(
        .DATA_W(CELL_W)
    ) u_enc (
        .data(push_cells[lane]),
        .code(push_code[lane])
    );
  end

  assign write_bank = write_pointer[BANK_W-1:0];
  assign write_slot = write_pointer[BANK_W+:SLOT_W];

  // Identity codes for the rebuild
  logic [BANKS-1:0][CELL_W-1:0] rebuild_cells;
  logic [BANKS-1:0][CODE_W-1:0] rebuild_code;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_rebuild
    assign rebuild_cells[bank] = {rebuild_slot, BANK_W'(bank)};

    pc_secded_enc #(
        .DATA_W(CELL_W)
    ) u_enc (
        .data(rebuild_cells[bank]),
        .code(rebuild_code[bank])
    );
  end

  // STORAGE
  // Plain always, because fault injection writes the array too.
  always @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [BANK_W-1:0] lane;
      logic [SLOT_W-1:0] slot;
      lane = BANK_W'(bank) - write_bank;
      slot = write_slot + SLOT_W'(BANK_W'(bank) < write_bank);
      if (rebuilding) begin
        bank_memory[bank][rebuild_slot] <= rebuild_code[bank];
      end else if ({1'b0, lane} < push_count) begin
        bank_memory[bank][slot] <= push_code[lane];
      end
    end
  end

  // POINTERS AND REBUILD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer <= '0;
      write_pointer <= '0;
      rebuilding <= 1'b1;
      rebuild_slot <= '0;
    end else if (rebuilding) begin
      write_pointer <= write_pointer + COUNT_W'(BANKS);
      rebuild_slot  <= rebuild_slot + SLOT_W'(1);
      if (rebuild_slot == SLOT_W'(SLOTS - 1)) rebuilding <= 1'b0;
    end else begin
      read_pointer  <= read_pointer + COUNT_W'(pop_count);
      write_pointer <= write_pointer + COUNT_W'(push_count);
    end
  end

  // POP ERRORS
  // Only the lanes taken are checked, so stale entries past the packet stay quiet.
  always_comb begin
    int   pick;
    logic found;
    err   = '0;
    pick  = 0;
    found = 1'b0;
    for (int lane = 0; lane < MAX_PKT_CELLS; lane++) begin
      if (!found && lane < 32'(pop_count) && lane_double[lane]) begin
        found = 1'b1;
        pick  = lane;
      end
    end
    for (int lane = 0; lane < MAX_PKT_CELLS; lane++) begin
      if (!found && lane < 32'(pop_count) && lane_single[lane]) begin
        found = 1'b1;
        pick  = lane;
      end
    end
    if (found && !rebuilding) begin
      err.valid = 1'b1;
      err.code = lane_double[pick] ? ERR_PTR_DBE : ERR_PTR_SBE;
      err.addr = {ERR_SPACE, (ERR_ADDR_W - 2)'(CELL_W'(read_pointer[CELL_W-1:0] + CELL_W'(pick)))};
      err.syndrome = ERR_SYND_W'(lane_syndrome[pick]);
    end
  end

  // FAULT INJECTION
`ifndef SYNTHESIS
  export "DPI-C" function pc_ram_flip;

  // Flips one bit of a ring entry. Returns 0, or -1 when the entry or bit is out of range.
  function automatic int pc_ram_flip(input int address, input int bit_index);
    if (address < 0 || address >= CELLS || bit_index < 0 || bit_index >= CODE_W) return -1;
    bank_memory[address%BANKS][address/BANKS][bit_index] =
        !bank_memory[address%BANKS][address/BANKS][bit_index];
    return 0;
  endfunction
`endif

endmodule
