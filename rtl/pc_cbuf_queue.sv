// Packet lists of pc_cbuf with the head and next header of every queue held in flops.
module pc_cbuf_queue
  import pc_pkg::*;
#(
    parameter int CELLS = IN_CELLS,
    parameter int NQ = NIQ,
    parameter bit MACRO = 1'b1,  // packet links on a macro
    localparam int CELL_W = $clog2(CELLS),
    localparam int QW = $clog2(NQ)
) (
    input logic clk,
    input logic rst_n,
    // ENQUEUE
    input logic enq_valid,
    input logic [QW-1:0] enq_q,
    input header_t enq_hdr,
    input logic [CELL_W-1:0] enq_cell,
    input pkt_cells_t enq_cells,
    // DEQUEUE
    input logic deq_valid,
    input logic [QW-1:0] deq_q,
    output pkt_cells_t deq_cells,
    // QUEUE STATE
    output logic [NQ-1:0] head_valid,
    output header_t [NQ-1:0] head_hdr,
    output logic [NQ-1:0][CELL_W-1:0] head_cell,
    output cell_cnt_t [NQ-1:0] q_cells,
    output cell_cnt_t [NQ-1:0] q_pkts,
    output err_event_t link_err,
    output err_event_t hdr_err,
    // REBUILD AND SCRUB OF THE PACKET LINKS
    input logic rebuild_valid,
    input logic [CELL_W-1:0] rebuild_cell,
    input logic [CELLS-1:0] owned,
    input logic scrub_ready,  // scrub_err goes out this cycle
    output err_event_t scrub_err,
    output logic scrub_fault
);

  localparam int HDR_W = $bits(header_t);
  localparam int HDR_CHECK_W = pc_secded_pkg::check_bits(HDR_W);
  localparam int HDR_CODE_W = HDR_W + HDR_CHECK_W;
  localparam int LINK_CHECK_W = pc_secded_pkg::check_bits(CELL_W);
  localparam int LINK_CODE_W = CELL_W + LINK_CHECK_W;
  localparam int SLOTS = 2;
  localparam logic [1:0] ERR_SPACE_HEADER = 2'b00;
  localparam logic [1:0] ERR_SPACE_LINK = 2'b01;

  // Per queue: two header slots used as a ring from head_slot. A slot counts in
  // reserved from the cycle its header is fetched or bypassed until its dequeue.
  logic [NQ-1:0][1:0] reserved;
  logic [NQ-1:0] head_slot;
  logic [NQ-1:0][SLOTS-1:0] loaded;
  header_t [NQ-1:0][SLOTS-1:0] slot_hdr;
  logic [NQ-1:0][SLOTS-1:0][CELL_W-1:0] slot_cell;
  logic [NQ-1:0][CELL_W-1:0] tail_cell;
  logic [NQ-1:0][CELL_W-1:0] next_cell;  // first packet not yet in a slot
  logic [NQ-1:0] next_wait;  // next_cell is being read from the link RAM
  cell_cnt_t [NQ-1:0] pkts_above;  // q_pkts + 1
  cell_cnt_t [NQ-1:0] pkts_below;  // q_pkts - 1
  cell_cnt_t [NQ-1:0] unloaded;  // packets behind the slots

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      unloaded[q] = q_pkts[q] - cell_cnt_t'(reserved[q]);
    end
  end

  // FETCH ARBITRATION
  logic [NQ-1:0] fetch_request;
  logic fetch_valid;
  logic [NQ-1:0] fetch_grant;
  logic [QW-1:0] fetch_q;

  // A dequeue frees its slot for a fetch only from the next cycle, which keeps the dequeue
  // out of the path to the RAM addresses. The other slot already holds the next head.
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      fetch_request[q] = (unloaded[q] != '0) && !next_wait[q] && (reserved[q] < 2'd2);
    end
  end

  // SELECTED QUEUES
  // Each queue is picked by comparison, so a number past NQ reads nothing.
  plen_t deq_len;
  logic [CELL_W-1:0] enq_tail;
  cell_cnt_t enq_pkts;
  logic [CELL_W-1:0] fetch_cell;
  logic fetch_slot;
  logic fetch_link;

  always_comb begin
    deq_len = '0;
    enq_tail = '0;
    enq_pkts = '0;
    fetch_cell = '0;
    fetch_slot = 1'b0;
    fetch_link = 1'b0;
    for (int q = 0; q < NQ; q++) begin
      if (deq_q == QW'(q)) begin
        deq_len = head_hdr[q].len;
      end
      if (enq_q == QW'(q)) begin
        enq_tail = tail_cell[q];
        enq_pkts = q_pkts[q];
      end
      if (fetch_q == QW'(q)) begin
        fetch_cell = next_cell[q];
        fetch_slot = head_slot[q] ^ reserved[q][0];
        fetch_link = unloaded[q] > cell_cnt_t'(1);
      end
    end
  end

  assign deq_cells = cells_of(deq_len);

  pc_rr_arb #(
      .N(NQ)
  ) u_fetch_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(fetch_request),
      .advance(1'b1),
      .grant_valid(fetch_valid),
      .grant(fetch_grant),
      .grant_index(fetch_q)
  );

  // HEADER AND LINK RAMS
  logic [HDR_CODE_W-1:0] hdr_write_code;
  logic [HDR_CODE_W-1:0] hdr_read_code;
  logic link_write;
  logic [LINK_CODE_W-1:0] link_read_code;

  pc_secded_enc #(
      .DATA_W(HDR_W)
  ) u_hdr_enc (
      .data(enq_hdr),
      .code(hdr_write_code)
  );

  pc_ram_2p #(
      .DEPTH(CELLS),
      .WIDTH(HDR_CODE_W)
  ) u_hdr_ram (
      .clk(clk),
      .wr_en(enq_valid),
      .wr_addr(enq_cell),
      .wr_data(hdr_write_code),
      .rd_en(fetch_valid),
      .rd_addr(fetch_cell),
      .rd_data(hdr_read_code)
  );

  // The link is written only behind a valid tail, never at a stale address.
  assign link_write = enq_valid && (enq_pkts != '0);

  // The rebuild has the ports first, then enqueue and fetch. The scrub takes the rest.
  logic scrub_rd_en;
  logic [CELL_W-1:0] scrub_rd_addr;
  logic scrub_wr_en;
  logic [CELL_W-1:0] scrub_wr_addr;
  logic [LINK_CODE_W-1:0] scrub_wr_data;
  logic link_taken;
  logic [CELL_W-1:0] link_taken_addr;
  logic link_ram_wr_en;
  logic [CELL_W-1:0] link_ram_wr_addr;
  logic [LINK_CODE_W-1:0] link_ram_wr_data;

  pc_cbuf_link_write #(
      .CELLS(CELLS)
  ) u_link_write (
      .rebuild_valid(rebuild_valid),
      .rebuild_cell(rebuild_cell),
      .owner_valid(link_write),
      .owner_addr(enq_tail),
      .owner_cell(enq_cell),
      .scrub_valid(scrub_wr_en),
      .scrub_addr(scrub_wr_addr),
      .scrub_code(scrub_wr_data),
      .taken(link_taken),
      .taken_addr(link_taken_addr),
      .wr_en(link_ram_wr_en),
      .wr_addr(link_ram_wr_addr),
      .wr_data(link_ram_wr_data)
  );

  pc_ram_2p #(
      .DEPTH(CELLS),
      .WIDTH(LINK_CODE_W),
      .MACRO(MACRO)
  ) u_link_ram (
      .clk(clk),
      .wr_en(link_ram_wr_en),
      .wr_addr(link_ram_wr_addr),
      .wr_data(link_ram_wr_data),
      .rd_en(fetch_valid || scrub_rd_en),
      .rd_addr(fetch_valid ? fetch_cell : scrub_rd_addr),
      .rd_data(link_read_code)
  );

  pc_cbuf_scrub #(
      .CELLS(CELLS),
      .SPACE(ERR_SPACE_LINK)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .enable(!rebuild_valid),
      .user_rd_en(fetch_valid),
      .user_rd_addr(fetch_cell),
      .user_rd_linked(1'b1),
      .user_wr_en(link_taken),
      .user_wr_addr(link_taken_addr),
      .rd_en(scrub_rd_en),
      .rd_addr(scrub_rd_addr),
      .rd_data(link_read_code),
      .wr_en(scrub_wr_en),
      .wr_addr(scrub_wr_addr),
      .wr_data(scrub_wr_data),
      .owned(owned),
      .report_ready(scrub_ready),
      .err(scrub_err),
      .fault(scrub_fault)
  );

  // FETCH PIPELINE
  // Stage 1 takes the macro output and corrects it into the slot. The fetch is requested a
  // cycle after the dequeue, so this stage has no hold register, which keeps a new head within
  // two cycles of a dequeue.
  logic stage1_valid;
  logic [QW-1:0] stage1_q;
  logic stage1_slot;
  logic [CELL_W-1:0] stage1_cell;
  logic stage1_link;  // a later packet exists, so the link read is real

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_q <= fetch_q;
    stage1_slot <= fetch_slot;
    stage1_cell <= fetch_cell;
    stage1_link <= fetch_link;
  end

  header_t fetched_hdr;
  logic [HDR_CHECK_W-1:0] hdr_syndrome;
  logic hdr_single;
  logic hdr_double;
  logic [CELL_W-1:0] link_cell;
  logic [LINK_CHECK_W-1:0] link_syndrome;
  logic link_single;
  logic link_double;

  pc_secded_dec #(
      .DATA_W(HDR_W)
  ) u_hdr_dec (
      .code(hdr_read_code),
      .data(fetched_hdr),
      .syndrome(hdr_syndrome),
      .single_error(hdr_single),
      .double_error(hdr_double)
  );

  pc_secded_dec #(
      .DATA_W(CELL_W)
  ) u_link_dec (
      .code(link_read_code),
      .data(link_cell),
      .syndrome(link_syndrome),
      .single_error(link_single),
      .double_error(link_double)
  );

  // QUEUE UPDATE
  // The head outputs are flops loaded with the next value of the head slot, so that no slot
  // multiplexer sits between a flop and the ports. They follow every slot write below.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      logic dequeue;
      logic enqueue;
      cell_cnt_t cells_left;
      logic fetch;
      logic bypass;
      logic [1:0] reserved_next;
      logic new_slot;
      logic next_head;  // head slot after this cycle, reset left out for timing
      logic land_head;
      logic bypass_head;
      logic fetch_head;
      dequeue = deq_valid && (deq_q == QW'(q));
      enqueue = enq_valid && (enq_q == QW'(q));
      fetch = fetch_grant[q];
      bypass = enqueue && (unloaded[q] == '0) && (reserved[q] < 2'd2 || dequeue);
      new_slot = head_slot[q] ^ reserved[q][0];
      next_head = head_slot[q] ^ dequeue;
      land_head = stage1_valid && stage1_q == QW'(q) && stage1_slot == next_head;
      bypass_head = bypass && new_slot == next_head;
      fetch_head = fetch && new_slot == next_head;

      if (!rst_n) begin
        q_pkts[q] <= '0;
        pkts_above[q] <= cell_cnt_t'(1);
        pkts_below[q] <= '1;
        q_cells[q] <= '0;
        reserved[q] <= '0;
        head_slot[q] <= 1'b0;
        loaded[q] <= '0;
        next_wait[q] <= 1'b0;
        head_valid[q] <= 1'b0;
      end else begin
        // The counts one above and one below are kept in flops, so that the late enqueue and
        // dequeue only select and no adder follows enq_q or deq_q.
        if (enqueue && !dequeue) begin
          q_pkts[q] <= pkts_above[q];
          pkts_above[q] <= pkts_above[q] + cell_cnt_t'(1);
          pkts_below[q] <= q_pkts[q];
        end else if (dequeue && !enqueue) begin
          q_pkts[q] <= pkts_below[q];
          pkts_above[q] <= q_pkts[q];
          pkts_below[q] <= pkts_below[q] - cell_cnt_t'(1);
        end
        cells_left = q_cells[q] - (dequeue ? cell_cnt_t'(cells_of(head_hdr[q].len)) : '0);
        q_cells[q] <= enqueue ? cells_left + cell_cnt_t'(enq_cells) : cells_left;
        reserved_next = reserved[q] - 2'(dequeue) + 2'(bypass) + 2'(fetch);
        reserved[q] <= reserved_next;

        if (dequeue) begin
          loaded[q][head_slot[q]] <= 1'b0;
          head_slot[q] <= !head_slot[q];
        end
        if (bypass) loaded[q][new_slot] <= 1'b1;
        if (stage1_valid && stage1_q == QW'(q)) loaded[q][stage1_slot] <= 1'b1;

        if (fetch) next_wait[q] <= unloaded[q] > cell_cnt_t'(1);
        else if (stage1_valid && stage1_q == QW'(q)) next_wait[q] <= 1'b0;

        head_valid[q] <= loaded[q][next_head] || land_head || bypass_head;
      end

      // Slot contents
      if (bypass) begin
        slot_hdr[q][new_slot]  <= enq_hdr;
        slot_cell[q][new_slot] <= enq_cell;
      end
      if (fetch) slot_cell[q][new_slot] <= next_cell[q];
      if (stage1_valid && stage1_q == QW'(q)) slot_hdr[q][stage1_slot] <= fetched_hdr;
      if (enqueue) tail_cell[q] <= enq_cell;

      // Head copy
      if (land_head) head_hdr[q] <= fetched_hdr;
      else if (bypass_head) head_hdr[q] <= enq_hdr;
      else head_hdr[q] <= slot_hdr[q][next_head];
      if (fetch_head) head_cell[q] <= next_cell[q];
      else if (bypass_head) head_cell[q] <= enq_cell;
      else head_cell[q] <= slot_cell[q][next_head];

      // Next packet to fetch
      if (fetch && unloaded[q] == cell_cnt_t'(1) && enqueue) begin
        next_cell[q] <= enq_cell;
      end else if (enqueue && !bypass && unloaded[q] == '0) begin
        next_cell[q] <= enq_cell;
      end else if (stage1_valid && stage1_q == QW'(q) && stage1_link) begin
        next_cell[q] <= link_cell;
      end
    end
  end

  // ERRORS
  always_comb begin
    link_err = '0;
    if (stage1_valid && stage1_link && (link_single || link_double)) begin
      link_err.valid = 1'b1;
      link_err.code = link_double ? ERR_PTR_DBE : ERR_PTR_SBE;
      link_err.addr = {ERR_SPACE_LINK, (ERR_ADDR_W - 2)'(stage1_cell)};
      link_err.syndrome = ERR_SYND_W'(link_syndrome);
    end
    hdr_err = '0;
    if (stage1_valid && (hdr_single || hdr_double)) begin
      hdr_err.valid = 1'b1;
      hdr_err.code = hdr_double ? ERR_DESC_DBE : ERR_DESC_SBE;
      hdr_err.addr = {ERR_SPACE_HEADER, (ERR_ADDR_W - 2)'(stage1_cell)};
      hdr_err.syndrome = ERR_SYND_W'(hdr_syndrome);
    end
  end

endmodule
