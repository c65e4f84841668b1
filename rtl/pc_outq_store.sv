// Arrivals, cell buffer and per-packet flags of the output queues.
module pc_outq_store
  import pc_pkg::*;
#(
    parameter  int ORDER_W  = 8,
    localparam int CELL_W   = $clog2(OUT_CELLS),
    localparam int RECORD_W = ROUTE_W + FSEQ_W    // route, then flow sequence
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst,
    input logic stream_rst,
    input logic port_reset,
    input logic flush_now,
    input logic [RESIDENCY_W-1:0] residency,

    // GRANTS AND BEATS
    input logic grant_valid,
    input oq_t grant_q,
    input port_t grant_src,
    input pkt_cells_t grant_cells,
    input logic beat_valid,
    input logic beat_sop,
    input logic beat_eop,
    input oq_t beat_oq,
    input logic [ROW_W-1:0] beat_data,
    input logic beat_bad,
    input logic [CRC32_W-1:0] beat_crc,
    input header_t beat_hdr,
    output oq_t grant_head_q,
    output pkt_cells_t grant_head_cells,
    output logic [ORDER_W-1:0] cancel_behind,
    output logic header_beat,
    output logic absorb,
    output logic absorb_counted,
    output logic cancel_valid,

    // HEADS AND READS
    output logic cbuf_ready,
    output logic [NOQ-1:0] head_valid,
    output header_t [NOQ-1:0] head_hdr,
    input logic deq_valid,
    input oq_t deq_q,
    output logic [CELL_W-1:0] deq_cell,
    input logic rd_start,
    input logic [CELL_W-1:0] rd_cell,
    input plen_t rd_len,
    input logic rd_discard,
    input oq_t rd_q,
    output logic rd_start_ready,
    output logic rd_valid,
    input logic rd_ready,
    output logic [ROW_W-1:0] rd_row,
    output logic rd_bad,
    output logic [CRC32_W-1:0] rd_crc,
    output logic release_valid,  // a cell of the read named release_q is counted free
    output oq_t release_q,
    output err_event_t cbuf_err,
    output logic cbuf_fault,

    // FLAGS AND RECORDS
    input logic purge_pop,
    input oq_t purge_q,
    output logic [NOQ-1:0] head_bad,
    output logic [NOQ-1:0] head_ended,
    output logic [NOQ-1:0][RECORD_W-1:0] head_record,
    output logic [NOQ-1:0] record_left  // queue records not yet sent or purged
);

  localparam int GRANT_CNT_W = 4;  // grants in flight, up to eight
  localparam int NQ_FLAG_DEPTH = OUT_NQ_ALLOW_CELLS;  // a packet has at least one cell
  localparam int SAQ_FLAG_DEPTH = OUT_SAQ_ALLOW_CELLS;
  localparam int FLAG_CNT_W = $clog2(NQ_FLAG_DEPTH + 1);

  // GRANTS AND ARRIVALS
  // verilator lint_off UNUSEDSIGNAL
  // The grant order state is read by the bound checker only.
  port_t grant_head_src;
  logic grant_full;
  logic grant_empty;
  logic [GRANT_CNT_W-1:0] stale_count;
  logic [NOQ-1:0][GRANT_CNT_W-1:0] queue_pending;
  logic in_packet;
  // verilator lint_on UNUSEDSIGNAL
  logic enq_valid;
  logic wr_valid;
  logic wr_end;
  logic writing;
  oq_t writing_q;

  pc_outq_arrive #(
      .ORDER_W(ORDER_W)
  ) u_arrive (
      .clk             (clk),
      .rst_n           (rst_n),
      .unit_rst        (unit_rst),
      .stream_rst      (stream_rst),
      .port_reset      (port_reset),
      .flush_now       (flush_now),
      .grant_valid     (grant_valid),
      .grant_q         (grant_q),
      .grant_src       (grant_src),
      .grant_cells     (grant_cells),
      .grant_full      (grant_full),
      .grant_empty     (grant_empty),
      .grant_head_q    (grant_head_q),
      .grant_head_src  (grant_head_src),
      .grant_head_cells(grant_head_cells),
      .stale_count     (stale_count),
      .queue_pending   (queue_pending),
      .cancel_behind   (cancel_behind),
      .beat_valid      (beat_valid),
      .beat_sop        (beat_sop),
      .beat_eop        (beat_eop),
      .beat_oq         (beat_oq),
      .header_beat     (header_beat),
      .absorb          (absorb),
      .absorb_counted  (absorb_counted),
      .enq_valid       (enq_valid),
      .cancel_valid    (cancel_valid),
      .wr_valid        (wr_valid),
      .wr_end          (wr_end),
      .in_packet       (in_packet),
      .writing         (writing),
      .writing_q       (writing_q)
  );

  // BUFFER
  // verilator lint_off UNUSEDSIGNAL
  // Buffer counts, the row mask and the last flag are read by the bound checker only.
  cell_cnt_t [NOQ-1:0] queue_cells;
  cell_cnt_t [NOQ-1:0] queue_pkts;
  cell_cnt_t buffer_free_cells;
  logic [ROW_WORDS-1:0] rd_wmask;
  logic rd_last;
  // verilator lint_on UNUSEDSIGNAL
  logic [NOQ-1:0][CELL_W-1:0] head_cell;


  pc_cbuf #(
      .CELLS(OUT_CELLS),
      .NQ   (NOQ),
      .UNIT (UNIT_OUTQ)
  ) u_cbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (flush_now),
      .ready         (cbuf_ready),
      .enq_valid     (enq_valid),
      .enq_q         (beat_oq),
      .enq_hdr       (beat_hdr),
      .wr_valid      (wr_valid),
      .wr_row        (beat_data),
      .wr_end        (wr_end),
      .wr_bad        (beat_bad),
      .wr_crc        (beat_crc),
      .head_valid    (head_valid),
      .head_hdr      (head_hdr),
      .q_cells       (queue_cells),
      .q_pkts        (queue_pkts),
      .free_cells    (buffer_free_cells),
      .release_valid (release_valid),
      .release_q     (release_q),
      .deq_valid     (deq_valid),
      .deq_q         (deq_q),
      .head_cell     (head_cell),
      .rd_start      (rd_start),
      .rd_cell       (rd_cell),
      .rd_len        (rd_len),
      .rd_discard    (rd_discard),
      .rd_q          (rd_q),
      .rd_start_ready(rd_start_ready),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_row        (rd_row),
      .rd_wmask      (rd_wmask),
      .rd_last       (rd_last),
      .rd_bad        (rd_bad),
      .rd_crc        (rd_crc),
      .err           (cbuf_err),
      .fault         (cbuf_fault),
      .residency     (residency)
  );

  always_comb begin
    deq_cell = '0;
    for (int q = 0; q < NOQ; q++) if (deq_q == oq_t'(q)) deq_cell = head_cell[q];
  end

  // BAD FLAGS AND RECORDS PER QUEUED PACKET
  // The records outlive a flush of the buffer, so that every packet lost in it is reported.
  logic [FLAG_CNT_W-1:0] flag_count[NOQ];

  for (genvar q = 0; q < NOQ; q++) begin : g_flags
    localparam int DEPTH = (q == 0) ? NQ_FLAG_DEPTH : SAQ_FLAG_DEPTH;
    logic [$clog2(DEPTH+1)-1:0] count;

    pc_outq_flags #(
        .DEPTH (DEPTH),
        .DATA_W(RECORD_W)
    ) u_flags (
        .clk      (clk),
        .rst      (!rst_n),
        .push     (enq_valid && (beat_oq == oq_t'(q))),
        .push_data({beat_hdr.route, beat_hdr.fseq}),
        .mark     (wr_end && (writing_q == oq_t'(q))),
        .mark_bad (beat_bad),
        .pop      ((deq_valid && (deq_q == oq_t'(q))) || (purge_pop && (purge_q == oq_t'(q)))),
        .head_bad (head_bad[q]),
        .head_data(head_record[q]),
        .count    (count)
    );

    assign flag_count[q] = FLAG_CNT_W'(count);
    assign head_ended[q] = !(writing && (writing_q == oq_t'(q)) && (count == 1));
  end

  always_comb begin
    for (int q = 0; q < NOQ; q++) record_left[q] = flag_count[q] != '0;
  end

endmodule
