// Conservation, handshake and FIFO checks for pc_cbuf.
module pc_cbuf_chk
  import pc_pkg::*;
#(
    parameter int CELLS = IN_CELLS,
    parameter int NQ = NIQ,
    parameter unit_e UNIT = UNIT_INQ,
    localparam int CELL_W = $clog2(CELLS),
    localparam int QW = $clog2(NQ),
    localparam int ROWS_W = $clog2(MAX_PKT_CELLS * CELL_ROWS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic ready,
    input logic enq_valid,
    input pkt_cells_t enq_cells,
    input logic wr_valid,
    input logic wr_end,
    input logic [NQ-1:0] head_valid,
    input header_t [NQ-1:0] head_hdr,
    input logic [NQ-1:0][CELL_W-1:0] head_cell,
    input logic [NQ-1:0] head_slot,
    input logic [NQ-1:0][1:0] slot_loaded,
    input header_t [NQ-1:0][1:0] slot_hdr,
    input logic [NQ-1:0][1:0][CELL_W-1:0] slot_cell,
    input cell_cnt_t [NQ-1:0] q_cells,
    input cell_cnt_t [NQ-1:0] q_pkts,
    input cell_cnt_t [NQ-1:0] pkts_above,
    input cell_cnt_t [NQ-1:0] pkts_below,
    input cell_cnt_t free_cells,
    input logic deq_valid,
    input logic [QW-1:0] deq_q,
    input pkt_cells_t deq_cells,
    input logic rd_start,
    input logic rd_discard,
    input logic rd_start_ready,
    input logic rd_valid,
    input logic rd_ready,
    input logic [ROW_W-1:0] rd_row,
    input logic [ROW_WORDS-1:0] rd_wmask,
    input logic rd_last,
    input logic rd_bad,
    input logic [CRC32_W-1:0] rd_crc,
    input logic read_landing,
    input logic read_pop,
    input logic [1:0] read_fifo_count,
    input logic err_valid,
    input unit_e err_unit,
    input logic write_active,
    input logic [ROWS_W-1:0] write_rows,
    input logic [ROWS_W-1:0] write_total_rows,
    input logic [CELL_W:0] list_count,
    input logic free_count,
    input logic free_valid,
    input logic [2:0] release_line,
    input cell_cnt_t reserved_cells,
    input logic [CELLS-1:0] owned,
    input logic pop,
    input logic pop_cell_valid,
    input logic push,
    input logic enq_pop,
    input logic pop_ahead,
    input logic row_write,
    input logic [CELL_W:0] row_addr,
    input logic data_rd_en,
    input logic [CELL_W:0] data_rd_addr,
    input logic data_scrub_rd_en,
    input logic [CELL_W:0] data_scrub_rd_addr,
    input logic data_scrub_wr_en,
    input logic [CELL_W:0] data_scrub_wr_addr,
    input logic fault
);

  localparam int READ_DEPTH = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || srst);

  // CELL ACCOUNTS
  // In flight: dequeued and not yet released by the reader. Releases reach free_cells a few
  // cycles late, so the undelayed free count adds those still in the line.
  cell_cnt_t in_flight;
  int queued;
  int free_now;
  int owned_count;

  always_ff @(posedge clk) begin
    if (!rst_n || srst) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + (deq_valid ? cell_cnt_t'(deq_cells) : '0) - cell_cnt_t'(free_count);
    end
  end

  always_comb begin
    queued = 0;
    for (int q = 0; q < NQ; q++) queued += int'(q_cells[q]);
    free_now = int'(free_cells) + int'(release_line[0]) + int'(release_line[1]) +
        int'(release_line[2]);
    owned_count = $countones(owned);
  end

  // Free, reserved and in-use cells make up the buffer every cycle. A fault reports accounts
  // that no longer add up, and the parent flushes at the earliest in the next cycle, so the
  // sums are not checked from the fault until the flush.
  logic faulted;
  logic accounted;

  always_ff @(posedge clk) begin
    if (!rst_n || srst) faulted <= 1'b0;
    else if (fault) faulted <= 1'b1;
  end

  assign accounted = ready && !fault && !faulted;

  a_free_reserved_owned :
  assert property (accounted |-> free_now + int'(reserved_cells) + owned_count == CELLS);
  a_list_matches :
  assert property (accounted |-> int'(list_count) + owned_count == CELLS);
  a_cells_conserved :
  assert property (accounted |-> free_now + queued + int'(in_flight) == CELLS);
  a_list_bound :
  assert property (int'(list_count) <= CELLS);
  // Each release reaches free_cells, which a rebuild would pass by.
  a_release_counted :
  assert property (release_line[2] |-> ready);

  // FREE LIST HANDSHAKE
  a_pop_has_cell :
  assert property (pop |-> pop_cell_valid);
  a_one_pop :
  assert property (!(enq_pop && pop_ahead));
  a_push_in_list_room :
  assert property (push |-> int'(list_count) < CELLS);
  a_push_is_release :
  assert property (push |-> free_valid && free_count);
  a_no_fault_at_rest :
  assert property (!ready |-> !fault);

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    a_counts_agree :
    assert property ((q_pkts[q] == '0) == (q_cells[q] == '0));
    a_head_has_packet :
    assert property (head_valid[q] |-> q_pkts[q] != '0);
    a_count_neighbours :
    assert property (pkts_above[q] == q_pkts[q] + cell_cnt_t'(1) &&
                     pkts_below[q] == q_pkts[q] - cell_cnt_t'(1));

    // Head flops against the slot they copy
    a_head_valid_copy :
    assert property (head_valid[q] == slot_loaded[q][head_slot[q]]);
    a_head_copy :
    assert property (head_valid[q] |-> head_hdr[q] == slot_hdr[q][head_slot[q]] &&
                     head_cell[q] == slot_cell[q][head_slot[q]]);
  end

  // CALLER RULES
  a_enqueue_ready :
  assert property (enq_valid |-> ready);
  a_enqueue_room :
  assert property (enq_valid |-> free_cells >= cell_cnt_t'(enq_cells));
  a_enqueue_writer_done :
  assert property (enq_valid |-> !write_active || wr_end);
  a_row_expected :
  assert property (wr_valid |-> write_active && write_rows < write_total_rows);
  a_end_expected :
  assert property (wr_end |-> write_active);
  a_dequeue_head :
  assert property (deq_valid |-> head_valid[deq_q]);
  a_start_ready :
  assert property (rd_start |-> rd_start_ready);
  a_discard_start :
  assert property (rd_discard |-> rd_start);

  // READ HANDSHAKE
  // A row is still offered in the flush cycle and gone after it. The disable condition is
  // evaluated on current values, and by the time an attempt that started in the flush cycle
  // is evaluated a one-cycle flush or reset has already ended, so the antecedent excludes
  // those cycles.
  a_row_held :
  assert property (rst_n && rd_valid && !rd_ready && !srst |=> rd_valid && $stable(
      rd_row
  ) && $stable(
      rd_wmask
  ) && $stable(
      rd_last
  ));
  a_trailer_held :
  assert property (rst_n && rd_valid && rd_last && !rd_ready && !srst |=> $stable(
      rd_bad
  ) && $stable(
      rd_crc
  ));
  a_read_count_valid :
  assert property (rd_valid == (read_fifo_count != '0));
  a_read_slot_free :
  assert property (read_landing |-> int'(read_fifo_count) - int'(read_pop) < READ_DEPTH);
  a_read_pop_shown :
  assert property (read_pop |-> rd_valid && rd_ready);
  a_wmask_shape :
  assert property (rd_valid |-> rd_wmask == 2'b11 || (rd_wmask == 2'b01 && rd_last));

  // DATA SCRUB
  // The scrub only takes slots that the writer and the reader leave, and never meets them on
  // one row, because the macros return random data then.
  a_scrub_read_idle :
  assert property (data_scrub_rd_en |-> !data_rd_en);
  a_scrub_read_not_written :
  assert property (data_scrub_rd_en && row_write |-> data_scrub_rd_addr != row_addr);
  a_scrub_write_idle :
  assert property (data_scrub_wr_en |-> !row_write);
  a_scrub_write_not_read :
  assert property (data_scrub_wr_en && data_rd_en |-> data_scrub_wr_addr != data_rd_addr);

  // ERRORS
  a_error_unit :
  assert property (err_valid |-> err_unit == UNIT);

  // FLUSH
  a_rebuild_after_flush :
  assert property (disable iff (!rst_n) $fell(srst) |-> !ready);

endmodule

bind pc_cbuf pc_cbuf_chk #(
    .CELLS(CELLS),
    .NQ(NQ),
    .UNIT(UNIT)
) u_pc_cbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .srst(srst),
    .ready(ready),
    .enq_valid(enq_valid),
    .enq_cells(enq_cells),
    .wr_valid(wr_valid),
    .wr_end(wr_end),
    .head_valid(head_valid),
    .head_hdr(head_hdr),
    .head_cell(head_cell),
    .head_slot(u_queue.head_slot),
    .slot_loaded(u_queue.loaded),
    .slot_hdr(u_queue.slot_hdr),
    .slot_cell(u_queue.slot_cell),
    .q_cells(q_cells),
    .q_pkts(q_pkts),
    .pkts_above(u_queue.pkts_above),
    .pkts_below(u_queue.pkts_below),
    .free_cells(free_cells),
    .deq_valid(deq_valid),
    .deq_q(deq_q),
    .deq_cells(deq_cells),
    .rd_start(rd_start),
    .rd_discard(rd_discard),
    .rd_start_ready(rd_start_ready),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_row(rd_row),
    .rd_wmask(rd_wmask),
    .rd_last(rd_last),
    .rd_bad(rd_bad),
    .rd_crc(rd_crc),
    .read_landing(u_read.stage1_valid),
    .read_pop(u_read.pop),
    .read_fifo_count(u_read.fifo_count),
    .err_valid(err.valid),
    .err_unit(err.unit),
    .write_active(write_active),
    .write_rows(write_rows),
    .write_total_rows(write_total_rows),
    .list_count(list_count),
    .free_count(free_count),
    .free_valid(free_valid),
    .release_line(release_line),
    .reserved_cells(reserved_cells),
    .owned(owned),
    .pop(pop),
    .pop_cell_valid(pop_cell_valid),
    .push(push),
    .enq_pop(enq_valid),
    .pop_ahead(pop_ahead),
    .row_write(row_write),
    .row_addr(row_addr),
    .data_rd_en(data_rd_en),
    .data_rd_addr(data_rd_addr),
    .data_scrub_rd_en(data_scrub_rd_en),
    .data_scrub_rd_addr(data_scrub_rd_addr),
    .data_scrub_wr_en(data_scrub_wr_en),
    .data_scrub_wr_addr(data_scrub_wr_addr),
    .fault(fault)
);
