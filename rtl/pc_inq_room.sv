// Cell accounting of the input queues: SAQ counts and reserves, bound check and available room.
module pc_inq_room
  import pc_pkg::*;
(
    input logic clk,
    input logic flush,
    input logic buf_flush,
    input logic buf_ready,
    input logic side_busy,
    input logic hdr_valid,
    input plen_t hdr_len,
    input logic stage_valid,
    input logic [NSAQ-1:0] enq_saq,  // enq_valid into each SAQ
    input pkt_cells_t enq_cells,
    input logic deq_valid,
    input iq_t deq_q,
    input plen_t [NSAQ-1:0] head_len,  // head of each SAQ
    input cell_cnt_t [NSAQ-1:0] saq_pkts,
    input cell_cnt_t free_cells,
    input logic release_valid,  // a cell joins free_cells at the end of the cycle
    input iq_t release_q,
    input logic [NSAQ-1:0] saq_valid,
    input logic saq_set_valid,
    input logic alloc_next,
    output cell_cnt_t [NSAQ-1:0] saq_cells,  // queued and granted, not yet freed
    output logic [NSAQ-1:0] saq_empty,
    output logic [NSAQ-1:0] entry_full,
    output cell_cnt_t reserved_cells,
    output cell_cnt_t avail_cells,  // registered, used for every decision
    output cell_cnt_t avail_shown  // registered, what flow control may promise
);

  cell_cnt_t [NSAQ-1:0] granted_cells;  // granted or discarded, not yet freed
  cell_cnt_t [NSAQ-1:0] saq_cells_next;
  cell_cnt_t [NSAQ-1:0][1:0] saq_cells_case;  // by commit into the SAQ
  cell_cnt_t [NSAQ-1:0][1:0] reserve_case;
  logic [NSAQ-1:0] saq_release;
  cell_cnt_t [NSAQ-1:0] reserve_base;  // reserve of the SAQ if its entry is valid
  cell_cnt_t [NSAQ-1:0] reserve_left;
  cell_cnt_t [NSAQ-1:0] reserve_base_next;
  logic [NSAQ-1:0] reserve_short;  // reserve base below the cells in lookup stage 2

  // SAQ CELLS
  // A SAQ keeps the cells of its granted packets until they are freed, so its reserve covers
  // them and they are not counted twice in the available cells. A cell counts as freed in the
  // cycle in which it joins the buffer's free count, which the room is taken from. A reserve
  // refilled any earlier would hold a cell that the free count still lacks, and the room would
  // fall below the cells already promised upstream.
  //
  // The cells of each head are formed ahead of the grant, which arrives late.
  pkt_cells_t [NSAQ-1:0] head_cells;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      head_cells[k]  = cells_of(head_len[k]);
      saq_release[k] = release_valid && release_q == iq_t'(IQ_SAQ_BASE + k);
    end
  end

  // Both outcomes are formed from registers, and the grant, which comes late, only selects.
  cell_cnt_t [NSAQ-1:0] granted_kept;
  cell_cnt_t [NSAQ-1:0] granted_taken;
  logic [NSAQ-1:0] saq_deq;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      granted_kept[k] = granted_cells[k] - cell_cnt_t'(saq_release[k]);
      granted_taken[k] = granted_kept[k] + cell_cnt_t'(head_cells[k]);
      saq_deq[k] = deq_valid && deq_q == iq_t'(IQ_SAQ_BASE + k);
    end
  end

  always_ff @(posedge clk) begin
    if (flush || buf_flush) begin
      granted_cells <= '0;
    end else begin
      for (int k = 0; k < NSAQ; k++) begin
        granted_cells[k] <= saq_deq[k] ? granted_taken[k] : granted_kept[k];
      end
    end
  end

  // The SAQ counts and reserves are kept in registers of their own, equal to the queued plus
  // granted cells, so that no adder of the counts sits on the path into the available cells.
  // A commit into the SAQ comes late, so both outcomes are formed and it only selects.
  function automatic cell_cnt_t reserve_of(input cell_cnt_t cells);
    return (cells < cell_cnt_t'(SAQ_BOUND_CELLS)) ? cell_cnt_t'(SAQ_BOUND_CELLS) - cells : '0;
  endfunction

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      for (int e = 0; e < 2; e++) begin
        saq_cells_case[k][e] = saq_cells[k] + ((e == 1) ? cell_cnt_t'(enq_cells) : '0)
            - cell_cnt_t'(saq_release[k]);
        reserve_case[k][e] = reserve_of(saq_cells_case[k][e]);
      end
      saq_cells_next[k] = saq_cells_case[k][enq_saq[k]];
    end
  end

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      if (flush || buf_flush) begin
        reserve_base_next[k] = cell_cnt_t'(SAQ_BOUND_CELLS);
      end else begin
        reserve_base_next[k] = reserve_case[k][enq_saq[k]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NSAQ; k++) begin
      saq_cells[k] <= (flush || buf_flush) ? '0 : saq_cells_next[k];
    end
    reserve_base <= reserve_base_next;
  end

  // BOUND CHECK
  // Each reserve is compared with the cells of the header that enters lookup stage 2 a cycle
  // ahead, so the bound refusal of the header starts from flops. An entry that is not valid
  // has no reserve.
  pkt_cells_t stage_cells_next;

  assign stage_cells_next = hdr_valid ? cells_of(hdr_len) : enq_cells;

  // The header in stage 2 has cells, registered with it, to keep the compare off the refusal.
  logic stage_has_cells;

  always_ff @(posedge clk) stage_has_cells <= stage_cells_next != '0;

  // A reserve is below the header's cells exactly when the header has cells and the SAQ's
  // cells and the header's together pass the bound, which takes one sum and no subtraction.
  function automatic logic short_of(input cell_cnt_t cells, input pkt_cells_t header);
    return header != '0
        && ({1'b0, cells} + (CELL_CNT_W + 1)'(header)) > (CELL_CNT_W + 1)'(SAQ_BOUND_CELLS);
  endfunction

  logic [NSAQ-1:0][1:0] short_case;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      for (int e = 0; e < 2; e++) begin
        short_case[k][e] = short_of(saq_cells_case[k][e], stage_cells_next);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NSAQ; k++) begin
      if (flush || buf_flush) begin
        reserve_short[k] <= cell_cnt_t'(SAQ_BOUND_CELLS) < cell_cnt_t'(stage_cells_next);
      end else begin
        reserve_short[k] <= short_case[k][enq_saq[k]];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      entry_full[k] = saq_valid[k] ? reserve_short[k] : stage_has_cells;
    end
  end

  always_comb begin
    reserved_cells = '0;
    for (int k = 0; k < NSAQ; k++) begin
      saq_empty[k] = saq_pkts[k] == '0 && granted_cells[k] == '0;
      reserve_left[k] = saq_valid[k] ? reserve_base[k] : '0;
      reserved_cells = reserved_cells + reserve_left[k];
    end
  end

  // AVAILABLE CELLS REGISTER
  // Flow control raises its received count in the cycle after a header, so the register takes
  // the cells of a header in either lookup stage and a new SAQ's reserve off at once, until the
  // commit reaches the counts. Otherwise the limit would run ahead of the buffer. A refused
  // header is taken off too and comes back two cycles later.
  //
  // Every result is formed ahead of the allocation decisions, which come late through the
  // CAM and only select. The room left after zero, one or two reserves is one sum each, of
  // registers and the cells of a header in stage 1, which arrive from the port. A sum below
  // zero leaves no room. A flush and an unready buffer likewise only clear the registers,
  // because the buffer's ready falls in the cycle of a flush.
  typedef logic signed [CELL_CNT_W+1:0] room_t;

  room_t stage_held;
  room_t header_cells;
  room_t room_none;
  room_t room_one;
  room_t room_two;
  cell_cnt_t avail_kept;
  cell_cnt_t avail_reserved;
  cell_cnt_t shown_kept;
  cell_cnt_t shown_reserved;

  function automatic cell_cnt_t room_left(input room_t room);
    return room[CELL_CNT_W+1] ? '0 : cell_cnt_t'(room);
  endfunction

  room_t [NSAQ-1:0] reserve_held;
  room_t room_base;  // registers only

  always_comb begin
    stage_held = stage_valid ? room_t'(enq_cells) : '0;
    header_cells = hdr_valid ? room_t'(cells_of(hdr_len)) : '0;
    room_base = room_t'(free_cells) - stage_held;
    for (int k = 0; k < NSAQ; k++) begin
      reserve_held[k] = saq_valid[k] ? room_t'(reserve_base[k]) : '0;
      room_base -= reserve_held[k];
    end
    room_none = room_base - header_cells;
    room_one = room_base - header_cells - room_t'(SAQ_BOUND_CELLS);
    room_two = room_base - header_cells - room_t'(2 * SAQ_BOUND_CELLS);
    avail_kept = room_left(room_none);
    avail_reserved = room_left(room_one);
    shown_kept = avail_reserved;
    shown_reserved = room_left(room_two);
  end

  always_ff @(posedge clk) begin
    if (flush || !buf_ready || side_busy) begin
      avail_cells <= '0;
    end else begin
      avail_cells <= saq_set_valid ? avail_reserved : avail_kept;
    end
  end

  // SHOWN TO FLOW CONTROL
  // A request in the second allocation stage may take a reserve, so flow control is shown 40
  // cells fewer in that cycle and cannot promise them at the same time.
  always_ff @(posedge clk) begin
    if (flush || !buf_ready || side_busy) begin
      avail_shown <= '0;
    end else begin
      avail_shown <= alloc_next ? (saq_set_valid ? shown_reserved : shown_kept)
          : (saq_set_valid ? avail_reserved : avail_kept);
    end
  end

endmodule
