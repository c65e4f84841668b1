// Free list of pc_cbuf, a FIFO of cell indices on a RAM, with the ownership audit.
module pc_cbuf_free
  import pc_pkg::*;
#(
    parameter  int CELLS   = IN_CELLS,
    parameter  bit MACRO   = 1'b1,
    localparam int CELL_W  = $clog2(CELLS),
    localparam int COUNT_W = CELL_W + 1
) (
    input logic clk,
    input logic rst_n,  // also the flush, which starts a rebuild
    output logic ready,  // rebuild finished
    output logic rebuild_valid,  // rebuild_cell joins the list this cycle
    output logic [CELL_W-1:0] rebuild_cell,
    // POP, the oldest free cell
    input logic pop,
    output logic pop_cell_valid,
    output logic [CELL_W-1:0] pop_cell,
    // PUSH
    input logic push,
    input logic [CELL_W-1:0] push_cell,
    output logic [COUNT_W-1:0] count,
    output logic [CELLS-1:0] owned,
    input logic [RESIDENCY_W-1:0] residency,  // units of 4,096 cycles, 0 for never
    output err_event_t err,
    output logic fault
);

  localparam int CHECK_W = pc_secded_pkg::check_bits(CELL_W);
  localparam int CODE_W = CELL_W + CHECK_W;
  localparam int HELD = 2;
  localparam logic [1:0] ERR_SPACE = 2'b10;

  // Lowest set bit by a tree of pairs, so the search is CELL_W levels deep.
  function automatic logic [CELL_W:0] first_set(input logic [CELLS-1:0] bits);
    logic [CELLS-1:0] found;
    logic [CELLS-1:0][CELL_W-1:0] index;
    int width;
    found = bits;
    index = '0;
    width = CELLS;
    for (int level = 0; level < CELL_W; level++) begin
      width = width / 2;
      for (int pair = 0; pair < CELLS / 2; pair++) begin
        if (pair < width) begin
          index[pair] = found[2*pair] ? index[2*pair] : (index[2*pair+1] | CELL_W'(1 << level));
          found[pair] = found[2*pair] || found[2*pair+1];
        end
      end
    end
    return {found[0], index[0]};
  endfunction

  // POINTERS AND REBUILD
  logic [COUNT_W-1:0] read_pointer;  // next slot to fetch
  logic [COUNT_W-1:0] write_pointer;
  logic [COUNT_W-1:0] stored;  // entries still in the RAM
  logic rebuilding;
  logic fetch;
  logic landing;  // fetched entry on the RAM output
  logic [CELL_W-1:0] landing_slot;
  logic [1:0] held_count;
  logic [HELD-1:0][CELL_W-1:0] held;

  assign stored = write_pointer - read_pointer;
  assign ready = !rebuilding;
  assign rebuild_valid = rebuilding;
  assign count = stored + COUNT_W'(held_count) + COUNT_W'(landing);

  // The fetch counts this cycle's pop, so one pop per cycle is sustained with two held cells.
  assign fetch = (stored != '0) && ({1'b0, held_count} + 3'(landing) - 3'(pop) < 3'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer <= '0;
      write_pointer <= '0;
      rebuilding <= 1'b1;
      rebuild_cell <= '0;
    end else begin
      if (fetch) read_pointer <= read_pointer + COUNT_W'(1);
      if (rebuilding) begin
        write_pointer <= write_pointer + COUNT_W'(1);
        rebuild_cell  <= rebuild_cell + CELL_W'(1);
        if (rebuild_cell == CELL_W'(CELLS - 1)) rebuilding <= 1'b0;
      end else if (push) begin
        write_pointer <= write_pointer + COUNT_W'(1);
      end
    end
  end

  // SWEEP STATE
  typedef enum logic [1:0] {
    SWEEP_START,
    SWEEP_WALK,
    SWEEP_SETTLE,
    SWEEP_COMPARE
  } sweep_e;

  sweep_e sweep_state;
  logic [COUNT_W-1:0] walk_slot;
  logic [COUNT_W-1:0] walk_end;
  logic [COUNT_W-1:0] walk_ahead;  // slots from the fetch pointer to the end
  logic [COUNT_W-1:0] walk_remaining;
  logic walk_done;
  logic walk_read;
  logic [COUNT_W-1:0] walk_address;
  logic walk_landing;
  logic [COUNT_W-1:0] walk_landing_slot;
  logic fix_valid;
  logic [COUNT_W-1:0] fix_slot;
  logic [CELL_W-1:0] fix_cell;
  logic fix_live;
  logic fix_write;

  assign walk_ahead = walk_end - read_pointer;
  assign walk_remaining = walk_end - walk_slot;
  assign walk_done = (walk_remaining == '0) || (walk_ahead == '0) || (walk_ahead > COUNT_W'(CELLS));

  // Slots already fetched are skipped, because the landing marks their cells.
  assign walk_address = (walk_ahead < walk_remaining) ? read_pointer : walk_slot;
  assign walk_read = (sweep_state == SWEEP_WALK) && !walk_done && !fetch && !fix_valid &&
      !rebuilding;

  // RAM
  logic ram_wr_en;
  logic [CELL_W-1:0] ram_wr_addr;
  logic [CELL_W-1:0] ram_wr_cell;
  logic [CODE_W-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [CELL_W-1:0] ram_rd_addr;
  logic [CODE_W-1:0] ram_rd_data;

  assign fix_live = (fix_slot - read_pointer) < stored;
  assign fix_write = fix_valid && fix_live && !rebuilding && !push &&
      !(fetch && read_pointer[CELL_W-1:0] == fix_slot[CELL_W-1:0]);

  assign ram_wr_en = rebuilding || push || fix_write;
  always_comb begin
    if (rebuilding) begin
      ram_wr_addr = rebuild_cell;
      ram_wr_cell = rebuild_cell;
    end else if (push) begin
      ram_wr_addr = write_pointer[CELL_W-1:0];
      ram_wr_cell = push_cell;
    end else begin
      ram_wr_addr = fix_slot[CELL_W-1:0];
      ram_wr_cell = fix_cell;
    end
  end

  assign ram_rd_en   = fetch || walk_read;
  assign ram_rd_addr = fetch ? read_pointer[CELL_W-1:0] : walk_address[CELL_W-1:0];

  pc_secded_enc #(
      .DATA_W(CELL_W)
  ) u_enc (
      .data(ram_wr_cell),
      .code(ram_wr_data)
  );

  pc_ram_2p #(
      .DEPTH(CELLS),
      .WIDTH(CODE_W),
      .MACRO(MACRO)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  logic [CELL_W-1:0] read_cell;
  logic [CHECK_W-1:0] read_syndrome;
  logic read_single;
  logic read_double;

  pc_secded_dec #(
      .DATA_W(CELL_W)
  ) u_dec (
      .code(ram_rd_data),
      .data(read_cell),
      .syndrome(read_syndrome),
      .single_error(read_single),
      .double_error(read_double)
  );

  // PREFETCH
  logic [HELD-1:0][CELL_W-1:0] held_next;

  always_comb begin
    held_next = held;
    if (pop) held_next[0] = held[1];
    if (landing) held_next[1'(held_count-2'(pop))] = read_cell;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      landing <= 1'b0;
    end else begin
      held_count <= held_count - 2'(pop) + 2'(landing);
      landing <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    held <= held_next;
    landing_slot <= read_pointer[CELL_W-1:0];
  end

  assign pop_cell_valid = held_count != '0;
  assign pop_cell = held[0];

  // OWNERSHIP
  logic audit_pop;
  logic audit_push;
  logic [CELL_W-1:0] audit_pop_cell;
  logic [CELL_W-1:0] audit_push_cell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (push) owned[push_cell] <= 1'b0;
      if (pop) owned[pop_cell] <= 1'b1;
    end
  end

  // RESIDENCY
  // A cell is old once it has been owned, with no pop, since the previous age check. Checks are
  // at least the limit apart, so an old cell has been owned for longer than the limit.
  logic [RESIDENCY_UNIT_W-1:0] age_prescale;
  logic [RESIDENCY_W-1:0] age_units;
  logic age_due;
  logic age_check;
  logic [CELLS-1:0] aged;
  logic [CELLS-1:0] stale;
  logic stale_found;
  logic [CELL_W-1:0] stale_cell;

  assign age_check = age_due && (sweep_state == SWEEP_COMPARE);
  assign stale = owned & aged;

  always_ff @(posedge clk) begin
    if (!rst_n || residency == '0) begin
      age_prescale <= '0;
      age_units <= '0;
      age_due <= 1'b0;
    end else if (age_check) begin
      age_prescale <= '0;
      age_units <= '0;
      age_due <= 1'b0;
    end else begin
      age_prescale <= age_prescale + RESIDENCY_UNIT_W'(1);
      if (age_prescale == '1 && !age_due) age_units <= age_units + RESIDENCY_W'(1);
      if (age_units >= residency) age_due <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || residency == '0) begin
      aged <= '0;
    end else begin
      if (age_check) aged <= owned;
      if (pop) aged[pop_cell] <= 1'b0;
    end
  end

  assign {stale_found, stale_cell} = first_set(stale);

  // SWEEP
  // A mark says the cell was seen in the list since the sweep began: in the RAM by the walk,
  // held or landing, or pushed. At the end every cell must be marked or owned, not both.
  logic [CELLS-1:0] mark;
  logic [CELLS-1:0] mark_next;
  logic [CELLS-1:0] mismatch;
  logic lost_found;
  logic [CELL_W-1:0] lost_cell;

  always_comb begin
    mark_next = mark;
    if (sweep_state == SWEEP_START) begin
      mark_next = '0;
      for (int slot = 0; slot < HELD; slot++) begin
        if (2'(slot) < held_count) mark_next[held[slot]] = 1'b1;
      end
    end
    if (landing) mark_next[read_cell] = 1'b1;
    if (walk_landing) mark_next[read_cell] = 1'b1;
    if (push) mark_next[push_cell] = 1'b1;
    if (pop) mark_next[pop_cell] = 1'b0;
  end

  assign mismatch = ~(mark ^ owned);

  assign {lost_found, lost_cell} = first_set(mismatch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_state <= SWEEP_START;
      walk_landing <= 1'b0;
      fix_valid <= 1'b0;
    end else begin
      walk_landing <= walk_read;
      case (sweep_state)
        SWEEP_START: if (!rebuilding) sweep_state <= SWEEP_WALK;
        SWEEP_WALK: if (walk_done) sweep_state <= SWEEP_SETTLE;
        SWEEP_SETTLE: if (!walk_landing) sweep_state <= SWEEP_COMPARE;
        default: sweep_state <= SWEEP_START;
      endcase
      if (walk_landing && read_single && !read_double) begin
        fix_valid <= 1'b1;
      end else if (fix_valid && (fix_write || !fix_live)) begin
        fix_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    mark <= mark_next;
    if (sweep_state == SWEEP_START) begin
      walk_slot <= read_pointer;
      walk_end  <= write_pointer;
    end else if (walk_read) begin
      walk_slot <= walk_address + COUNT_W'(1);
    end
    walk_landing_slot <= walk_address;
    if (walk_landing) begin
      fix_slot <= walk_landing_slot;
      fix_cell <= read_cell;
    end
  end

  // ERRORS
  // One event per cycle, the fault first. Any fault raises the port's flush.
  logic read_checked;
  logic [CELL_W-1:0] read_slot;
  logic audit_lost;
  logic audit_age;
  logic [CELL_W-1:0] audit_lost_cell;
  logic [CELL_W-1:0] audit_age_cell;

  assign read_checked = landing || walk_landing;
  assign read_slot = landing ? landing_slot : walk_landing_slot[CELL_W-1:0];

  // The ownership checks raise the fault at once, but their events go out a cycle later, so
  // the bit searches end in registers rather than in the error path.
  logic pop_owned;
  logic push_free;
  logic lost_now;
  logic age_now;

  assign pop_owned = pop && owned[pop_cell];
  assign push_free = push && !owned[push_cell];
  assign lost_now = (sweep_state == SWEEP_COMPARE) && lost_found;
  assign age_now = age_check && stale_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      audit_pop <= 1'b0;
      audit_push <= 1'b0;
      audit_lost <= 1'b0;
      audit_age <= 1'b0;
    end else begin
      audit_pop <= pop_owned;
      audit_push <= push_free;
      audit_lost <= lost_now;
      audit_age <= age_now;
    end
  end

  always_ff @(posedge clk) begin
    audit_pop_cell <= pop_cell;
    audit_push_cell <= push_cell;
    audit_lost_cell <= lost_cell;
    audit_age_cell <= stale_cell;
  end

  assign fault = !rebuilding && ((read_checked && read_double) || pop_owned || push_free ||
                                 lost_now || age_now);

  err_event_t read_err;
  err_event_t audit_err;

  always_comb begin
    read_err = '0;
    if (read_checked && (read_single || read_double)) begin
      read_err.valid = 1'b1;
      read_err.code = read_double ? ERR_PTR_DBE : ERR_PTR_SBE;
      read_err.addr = {ERR_SPACE, (ERR_ADDR_W - 2)'(read_slot)};
      read_err.syndrome = ERR_SYND_W'(read_syndrome);
    end

    audit_err = '0;
    audit_err.valid = audit_pop || audit_push || audit_lost || audit_age;
    if (audit_pop) begin
      audit_err.code = ERR_AUDIT_POP;
      audit_err.addr = ERR_ADDR_W'(audit_pop_cell);
    end else if (audit_push) begin
      audit_err.code = ERR_AUDIT_PUSH;
      audit_err.addr = ERR_ADDR_W'(audit_push_cell);
    end else if (audit_lost) begin
      audit_err.code = ERR_AUDIT_LOST;
      audit_err.addr = ERR_ADDR_W'(audit_lost_cell);
    end else if (audit_age) begin
      audit_err.code = ERR_AUDIT_AGE;
      audit_err.addr = ERR_ADDR_W'(audit_age_cell);
    end
  end

  // An uncorrectable entry outranks the audit, which outranks a corrected one.
  always_comb begin
    if (rebuilding) err = '0;
    else if (read_checked && read_double) err = read_err;
    else if (audit_err.valid) err = audit_err;
    else err = read_err;
  end

endmodule
