// One cell buffer under random and directed traffic, checked against cbuf_tb_pkg.
module cbuf_unit
  import pc_pkg::*;
  import cbuf_tb_pkg::*;
#(
    parameter int CELLS = IN_CELLS,
    parameter int NQ = NIQ,
    parameter unit_e UNIT = UNIT_INQ,
    parameter int WRITE_GAP = 1,  // idle cycles between two rows at the writer
    parameter int RANDOM_CYCLES = 20000
) (
    input  logic clk,
    input  int   seed,
    output int   passed,
    output int   failed,
    output logic done
);

  localparam int CELL_W = $clog2(CELLS);
  localparam int QW = $clog2(NQ);
  localparam int HDR_CODE_W = 72;
  localparam int WORD_CODE_W = 72;
  localparam int LINK_CODE_W = CELL_W + pc_secded_pkg::check_bits(CELL_W);
  localparam int TRAILER_DATA_W = 42;
  localparam int TRAILER_CODE_W = 49;
  localparam int DATA_CODE_W = ROW_WORDS * WORD_CODE_W;
  localparam int HELD_PACKETS = 4;

  // DUT
  logic rst_n;
  logic srst;
  logic ready;
  logic enq_valid;
  logic [QW-1:0] enq_q;
  header_t enq_hdr;
  logic wr_valid;
  logic [ROW_W-1:0] wr_row;
  logic wr_end;
  logic wr_bad;
  logic [CRC32_W-1:0] wr_crc;
  logic [NQ-1:0] head_valid;
  header_t [NQ-1:0] head_hdr;
  cell_cnt_t [NQ-1:0] q_cells;
  cell_cnt_t [NQ-1:0] q_pkts;
  cell_cnt_t free_cells;
  logic release_valid;
  logic [QW-1:0] release_q;
  logic deq_valid;
  logic [QW-1:0] deq_q;
  logic [CELL_W-1:0] deq_cell;
  logic [NQ-1:0][CELL_W-1:0] head_cell;
  logic rd_start;
  logic [CELL_W-1:0] rd_cell;
  plen_t rd_len;
  logic rd_discard;
  logic [QW-1:0] rd_q;
  logic rd_start_ready;
  logic rd_valid;
  logic rd_ready;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_WORDS-1:0] rd_wmask;
  logic rd_last;
  logic rd_bad;
  logic [CRC32_W-1:0] rd_crc;
  err_event_t err;
  logic fault;
  logic [RESIDENCY_W-1:0] residency;

  pc_cbuf #(
      .CELLS(CELLS),
      .NQ(NQ),
      .UNIT(UNIT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .ready(ready),
      .enq_valid(enq_valid),
      .enq_q(enq_q),
      .enq_hdr(enq_hdr),
      .wr_valid(wr_valid),
      .wr_row(wr_row),
      .wr_end(wr_end),
      .wr_bad(wr_bad),
      .wr_crc(wr_crc),
      .head_valid(head_valid),
      .head_hdr(head_hdr),
      .q_cells(q_cells),
      .q_pkts(q_pkts),
      .free_cells(free_cells),
      .release_valid(release_valid),
      .release_q(release_q),
      .deq_valid(deq_valid),
      .deq_q(deq_q),
      .head_cell(head_cell),
      .rd_start(rd_start),
      .rd_cell(rd_cell),
      .rd_len(rd_len),
      .rd_discard(rd_discard),
      .rd_q(rd_q),
      .rd_start_ready(rd_start_ready),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_row(rd_row),
      .rd_wmask(rd_wmask),
      .rd_last(rd_last),
      .rd_bad(rd_bad),
      .rd_crc(rd_crc),
      .err(err),
      .fault(fault),
      .residency(residency)
  );

  assign deq_cell = head_cell[deq_q];

  // Any queue number will do, so a read names the one of its first cell.
  assign rd_q = QW'(rd_cell);

  // CHECKING
  cbuf_model model;
  int test_errors;
  string test_name;

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      test_errors++;
      if (test_errors <= 10) begin
        $display("ERROR t=%0t [%0d/%0d] %s: %s", $time, CELLS, NQ, test_name, message);
      end
    end
  endfunction

  plen_t discard_lengths[] = '{6'd1, 6'd12, 6'd32};

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = 0;
  endtask

  task automatic end_test();
    check(data_conflicts() == 0, $sformatf(
          "%0d data RAM accesses met a write of the same row", data_conflicts()));
    if (test_errors == 0) begin
      passed++;
      $display("PASS [%0d cells, %0d queues] %s", CELLS, NQ, test_name);
    end else begin
      failed++;
      $display("FAIL [%0d cells, %0d queues] %s (%0d errors)", CELLS, NQ, test_name, test_errors);
    end
  endtask

  // STIMULUS KNOBS (percent per cycle)
  int enqueue_rate;
  int dequeue_rate;
  int ready_rate;
  int abort_rate;
  int discard_rate;
  int inject_rate;
  int bad_rate;
  int long_rate;  // share of maximum-length packets
  int start_rate;
  int fixed_len;  // 0, or the length of every new packet
  bit gate_on_dut;  // enqueue by the buffer's free count instead of the model's
  int head_limit;  // cycles a non-empty queue may show no head
  bit enqueue_hold;  // stop new packets
  bit start_hold;  // stop new reads
  int only_queue;  // -1, or the one queue used
  int held_queue;  // -1, or a queue that is never dequeued, holding up to HELD_PACKETS
  int discard_queue;  // -1, or a queue whose packets are always discarded

  function automatic int chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // WRITER, READER AND FAULT STATE
  packet writing;
  packet driven_row_packet;  // its newest row reaches the RAM at the next clock edge
  int write_gap_left;
  int abort_at;
  int read_row;  // next row of model.reading[0]
  expected_error_t expected[$];
  int rewritten[$];  // link entries flipped inside a scrub's window, as error addresses
  int rewritten_flips;
  bit reported[logic [$bits(err_e)+ERR_ADDR_W-1:0]];
  int no_head[NQ];
  int observed_errors[64];  // by error code
  int cut_through_reads;
  int aborted_reads;
  int discards;
  int flushes;
  int faults;
  int pop_and_push;  // cycles with a pop and a push
  int discard_and_pop;  // cycles in which a discard frees a cell and a cell is taken
  int reserved_only;  // cycles with no free cell and cells reserved
  int fault_flushes;
  bit fault_now;  // fault is up in this cycle
  bit flush_due;  // fault was up in the last cycle, so this one flushes as the parent does
  err_event_t flush_err;  // event shown in the last flush cycle
  int sweep_limit;  // cycles within which the audit must visit every entry
  int scrub_limit;  // cycles within which the data scrub visits every row with no reads
  int scrub_reports;  // data errors reported by the data scrub
  int scrub_holds;  // cycles in which a row write held the data scrub's write-back
  int scrub_write_backs;

  int free_low_bound;
  int leaked_cells;  // frees suppressed by a test
  int cycle_count;
  int handshake_count;
  int dequeue_cycle[$];
  bit last_handshake_ready_ok;

  // RELEASE QUEUES
  // Every cell that a read frees joins the free count with the queue named at the start of its
  // read, in the order of the starts.
  int release_start_q[$];
  int release_start_cells[$];
  int releases_checked;

  always @(posedge clk) begin
    if (!rst_n || srst) begin
      release_start_q.delete();
      release_start_cells.delete();
    end else begin
      if (release_valid) begin
        if (release_start_q.size() == 0) begin
          check(1'b0, "a cell joins the free count with no read started");
        end else begin
          check(int'(release_q) == release_start_q[0], $sformatf(
                "released cell names queue %0d, its read queue %0d", release_q, release_start_q[0]
                ));
          releases_checked++;
          release_start_cells[0]--;
          if (release_start_cells[0] == 0) begin
            void'(release_start_q.pop_front());
            void'(release_start_cells.pop_front());
          end
        end
      end
      if (rd_start && rd_start_ready) begin
        release_start_q.push_back(int'(rd_q));
        release_start_cells.push_back(int'(cells_of(rd_len)));
      end
    end
  end

  // DATA SCRUB ACTIVITY
  // Counted at the clock edge, where inputs and state belong to the same cycle.
  always @(posedge clk) begin
    if (u_dut.u_data_scrub.report) scrub_reports++;
    if (u_dut.u_data_scrub.state == 2'd3 && u_dut.row_write) scrub_holds++;
    if (u_dut.data_scrub_wr_en) scrub_write_backs++;
  end

  function automatic bit due(input err_e code, input int addr);
    foreach (expected[i]) if (expected[i].code == code && expected[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // OBSERVE
  task automatic observe();
    // Error events
    if (err.valid) begin
      int found;
      found = -1;
      foreach (expected[i]) begin
        if (found < 0 && expected[i].code == err.code && expected[i].addr == int'(err.addr)) begin
          found = i;
        end
      end
      // An error can be reported twice, by a scrub and by the reader that uses it. A double
      // error in a link is reported again only in the flush cycle, by the one that read it
      // before the fault. A cell link with a double error is freed as it is read, so the
      // scrub can also find it as the link of a free cell.
      check(found >= 0 || (err.code inside {ERR_PTR_SBE, ERR_DESC_SBE, ERR_DATA_SBE, ERR_DATA_DBE} &&
                          reported.exists({err.code, err.addr})) ||
                (err.code == ERR_PTR_DBE && flush_due && reported.exists({err.code, err.addr})) ||
                (err.code == ERR_FREE_LINK && (reported.exists({ERR_PTR_DBE, err.addr}) ||
                                              due(ERR_PTR_DBE, int'(err.addr)))), $sformatf(
            "unexpected error event %s addr %h", err.code.name(), err.addr));
      check(err.unit == unit_e'(UNIT), "error event unit");
      if (found >= 0) expected.delete(found);
      reported[{err.code, err.addr}] = 1'b1;
      observed_errors[int'(err.code)]++;
    end
    if (u_dut.pop && u_dut.push) pop_and_push++;
    if (u_dut.u_read.step && u_dut.pop) discard_and_pop++;
    if (free_cells == '0 && u_dut.reserved_cells != '0) reserved_only++;
    if (fault === 1'b1) begin
      faults++;
      fault_now = 1'b1;
    end
    check_rewritten();

    // Counts
    for (int q = 0; q < NQ; q++) begin
      check(int'(q_pkts[q]) == model.queues[q].size(), $sformatf(
            "queue %0d packets %0d, expected %0d", q, q_pkts[q], model.queues[q].size()));
      check(int'(q_cells[q]) == model.queued_cells(q), $sformatf(
            "queue %0d cells %0d, expected %0d", q, q_cells[q], model.queued_cells(q)));
    end

    // A discard is over once the reader takes a new start again.
    if (model.discarding.size() > 0 && rd_start_ready) model.discarding.delete();

    // Released cells reach the free count RELEASE_LAG cycles late, and the reader holds each
    // one a cycle for its chain check, so those still on the way are added before the
    // comparison.
    free_low_bound = int'(free_cells) + $countones(u_dut.release_line) +
        int'(u_dut.free_count === 1'b1) + leaked_cells;
    check(free_low_bound >= model.free_low() && free_low_bound <= model.free_high(), $sformatf(
          "free cells %0d and %0d on the way, outside %0d..%0d", free_cells,
          free_low_bound - int'(free_cells), model.free_low(), model.free_high()));

    // Heads
    for (int q = 0; q < NQ; q++) begin
      if (model.queues[q].size() == 0) begin
        check(!head_valid[q], $sformatf("queue %0d shows a head while empty", q));
        no_head[q] = 0;
      end else if (head_valid[q]) begin
        check(head_hdr[q] == model.queues[q][0].hdr, $sformatf(
              "queue %0d head %h, expected %h", q, head_hdr[q], model.queues[q][0].hdr));
        no_head[q] = 0;
      end else begin
        no_head[q]++;
        check(no_head[q] <= head_limit, $sformatf(
              "queue %0d without head for %0d cycles", q, no_head[q]));
      end
    end
  endtask

  // FAULT INJECTION
  task automatic inject();
    int kind;
    bit double;
    packet p;
    int target;
    double = chance(40);
    kind = $urandom % 5;
    p = null;
    case (kind)
      0, 1, 2: begin
        // Data, trailer or cell link of a dequeued packet not yet started
        foreach (model.waiting[i]) begin
          packet c;
          c = model.waiting[i];
          if (p == null && c.ended && c.handle_known && !c.poisoned) begin
            if (kind == 0 && c.rows.size() > 0) p = c;
            if (kind == 1 && !(double && c.aborted())) p = c;
            if (kind == 2 && c.rows.size() >= 3) p = c;
          end
        end
        if (p == null) return;
        if (kind == 0 && scrub_holds_row()) return;
        if (kind == 0) begin
          int row;
          int word;
          int first;
          int second;
          row = (p.rows.size() > 1) ? $urandom % 2 : 0;
          word = $urandom % 2;
          first = $urandom % WORD_CODE_W;
          second = (first + 1 + $urandom % (WORD_CODE_W - 1)) % WORD_CODE_W;
          target = 2 * p.handle + row;
          void'(u_dut.u_data.u_fault.pc_ram_flip(target, word * WORD_CODE_W + first));
          if (double) void'(u_dut.u_data.u_fault.pc_ram_flip(target, word * WORD_CODE_W + second));
          expected.push_back('{double ? ERR_DATA_DBE : ERR_DATA_SBE, target});
          if (double) begin
            p.poisoned = 1'b1;
            p.damaged_row = row;
          end
        end else if (kind == 1) begin
          flip_pair(1, p.handle, TRAILER_CODE_W, TRAILER_DATA_W, double);
          expected.push_back('{double ? ERR_DESC_DBE : ERR_DESC_SBE, 'h4000 | p.handle});
          if (double) p.poisoned = 1'b1;
        end else begin
          flip_pair(2, p.handle, LINK_CODE_W, CELL_W, double);
          if (cell_scrub_rewrites(p.handle)) rewritten.push_back(p.handle);
          else expected.push_back('{double ? ERR_PTR_DBE : ERR_PTR_SBE, p.handle});
        end
        mark_injected(p);
      end
      default: begin
        // Header or packet link of a queued packet that no prefetch can have read yet
        for (int q = 0; q < NQ && p == null; q++) begin
          for (int i = 3; i < model.queues[q].size() && p == null; i++) begin
            if (kind == 3 || i + 1 < model.queues[q].size()) p = model.queues[q][i];
          end
        end
        if (p == null) return;
        if (kind == 3) begin
          flip_pair(3, p.first_cell, HDR_CODE_W, 64, double);
          expected.push_back('{double ? ERR_DESC_DBE : ERR_DESC_SBE, p.first_cell});
        end else begin
          flip_pair(4, p.first_cell, LINK_CODE_W, CELL_W, double);
          if (packet_scrub_rewrites(p.first_cell)) rewritten.push_back('h4000 | p.first_cell);
          else expected.push_back('{double ? ERR_PTR_DBE : ERR_PTR_SBE, 'h4000 | p.first_cell});
        end
      end
    endcase
  endtask

  bit injected_ids[int];

  function automatic void mark_injected(packet p);
    injected_ids[p.id] = 1'b1;
  endfunction

  // One bit anywhere, or two check bits so that the data stays intact.
  task automatic flip_pair(input int ram, input int address, input int code_w, input int data_w,
                           input bit double);
    int checks;
    int offset;
    int bit_index[2];
    checks = code_w - data_w;
    offset = int'($urandom % checks);
    if (double) begin
      bit_index[0] = data_w + offset;
      bit_index[1] = data_w + (offset + 1) % checks;
    end else begin
      bit_index[0] = int'($urandom % code_w);
      bit_index[1] = -1;
    end
    for (int n = 0; n < 2; n++) begin
      if (bit_index[n] >= 0) begin
        case (ram)
          1: void'(u_dut.u_trailer.u_fault.pc_ram_flip(address, bit_index[n]));
          5: void'(u_dut.u_free.u_ram.u_fault.pc_ram_flip(address, bit_index[n]));
          2: void'(u_dut.u_link.u_fault.pc_ram_flip(address, bit_index[n]));
          3: void'(u_dut.u_queue.u_hdr_ram.u_fault.pc_ram_flip(address, bit_index[n]));
          default: void'(u_dut.u_queue.u_link_ram.u_fault.pc_ram_flip(address, bit_index[n]));
        endcase
      end
    end
  endtask

  // ONE CYCLE
  // Inputs are driven after the falling edge and the model follows the actions then,
  // so each observation compares against the state after the rising edge.
  // Callers hand the cycle to one process, so that its body is compiled once and not at every
  // call site, which kept the generated C++ of this testbench near 160 MB.
  event cycle_request;
  event cycle_done;

  task automatic step_cycle();
    ->cycle_request;
    @(cycle_done);
  endtask

  always begin
    @(cycle_request);
    cycle_body();
    ->cycle_done;
  end

  task automatic cycle_body();
    bit do_enqueue;
    bit do_dequeue;
    int queue_pick;
    packet p;

    @(negedge clk);
    cycle_count++;
    fault_now = 1'b0;
    observe();

    // A fault is answered as the parent answers it. The fault cycle takes nothing new, and the
    // flush follows in the next cycle, in which the audit events of the fault go out.
    if (flush_due) begin
      flush_due = 1'b0;
      flush_err = err;
      idle_inputs();
      srst = 1'b1;
      @(negedge clk);
      srst = 1'b0;
      fault_flushes++;
      flush_model();
      wait_ready(1'b0);
      return;
    end
    if (fault_now) begin
      flush_due = 1'b1;
      idle_inputs();
      return;
    end

    enq_valid = 1'b0;
    wr_valid = 1'b0;
    wr_end = 1'b0;
    wr_bad = 1'b0;
    deq_valid = 1'b0;
    rd_start = 1'b0;
    rd_discard = 1'b0;
    rd_ready = chance(ready_rate);

    if (expected.size() == 0 && rewritten.size() == 0 && chance(inject_rate)) inject();

    // Writer
    if (writing != null && !writing.ended) begin
      int after;
      if (write_gap_left > 0) begin
        write_gap_left--;
      end else if (writing.rows.size() < writing.total_rows &&
                   (abort_at < 0 || writing.rows.size() < abort_at)) begin
        wr_valid = 1'b1;
        wr_row = {$urandom, $urandom, $urandom, $urandom};
        write_gap_left = WRITE_GAP + (chance(10) ? $urandom % 3 : 0);
      end
      after = writing.rows.size() + int'(wr_valid);
      if ((after == writing.total_rows || (abort_at >= 0 && after >= abort_at)) &&
          (!wr_valid || chance(
              50
          ))) begin
        wr_end = 1'b1;
        wr_bad = (abort_at >= 0) ? chance(90) : chance(bad_rate);
        wr_crc = $urandom;
      end
    end

    // Enqueue, possibly in the cycle that ends the previous packet
    do_enqueue = ready && !enqueue_hold && (writing == null || writing.ended || wr_end) &&
        chance(enqueue_rate);
    if (do_enqueue) begin
      header_t hdr;
      hdr = {$urandom, $urandom};
      hdr.len = chance(long_rate) ? plen_t'(MAX_PLEN) : plen_t'(1 + $urandom % MAX_PLEN);
      if (fixed_len != 0) hdr.len = plen_t'(fixed_len);
      if (int'(free_cells) >= int'(cells_of(hdr.len)) &&
          (gate_on_dut || model.free_low() >= int'(cells_of(hdr.len)))) begin
        enq_valid = 1'b1;
        enq_q = (only_queue >= 0) ? QW'(only_queue) : QW'($urandom % NQ);
        if (int'(enq_q) == held_queue && model.queues[held_queue].size() >= HELD_PACKETS) begin
          enq_q = QW'((held_queue + 1) % NQ);
        end
        enq_hdr = hdr;
      end
    end

    // Dequeue
    do_dequeue = chance(dequeue_rate);
    if (do_dequeue) begin
      queue_pick = -1;
      for (int n = 0, q = $urandom % NQ; n < NQ; n++, q = (q + 1) % NQ) begin
        if (queue_pick < 0 && head_valid[q] && model.queues[q].size() > 0 && q != held_queue) begin
          queue_pick = q;
        end
      end
      if (queue_pick >= 0) begin
        deq_valid = 1'b1;
        deq_q = QW'(queue_pick);
      end
    end

    #1;

    // Read start, possibly of the packet dequeued in this cycle
    if (rd_start_ready && !start_hold) begin
      packet next;
      next = null;
      if (model.waiting.size() > 0) next = model.waiting[0];
      if (next == null && deq_valid) next = model.queues[deq_q][0];
      if (next != null && chance(start_rate)) begin
        rd_start = 1'b1;
        rd_cell = (next == model.waiting[0]) ? CELL_W'(next.handle) : deq_cell;
        rd_len = next.hdr.len;
        rd_discard = next.queue == discard_queue ||
            (!injected_ids.exists(next.id) && chance(discard_rate));
      end
    end

    #1;

    // Model: writer
    driven_row_packet = null;
    if (writing != null && !writing.ended) begin
      if (wr_valid) driven_row_packet = writing;
      if (wr_valid) writing.rows.push_back(wr_row);
      if (wr_end) begin
        writing.ended = 1'b1;
        writing.bad_in = wr_bad;
        writing.crc = wr_crc;
      end
    end

    // Model: enqueue
    if (enq_valid) begin
      p = model.enqueue(int'(enq_q), enq_hdr);
      p.first_cell = first_cell_taken();
      writing = p;
      write_gap_left = 0;
      abort_at = chance(abort_rate) ? $urandom % p.total_rows : -1;
    end

    // Model: dequeue
    if (deq_valid) begin
      p = model.dequeue(int'(deq_q));
      p.handle = int'(deq_cell);
      p.handle_known = 1'b1;
      foreach (model.waiting[i]) begin
        if (model.waiting[i] != p) check(model.waiting[i].handle != p.handle, "handle in use");
      end
      dequeue_cycle.push_back(cycle_count);
    end

    // Model: output row
    if (rd_valid && rd_ready) begin
      check(model.reading.size() > 0, "row with no packet started");
      if (model.reading.size() > 0) begin
        logic [ROW_W-1:0] want;
        p = model.reading[0];
        want = model.expected_row(p, read_row);
        if (model.row_defined(p, read_row)) begin
          check(
              rd_row == want || (read_row == p.total_rows - 1 && p.hdr.len[0] &&
                                   rd_row[WORD_W-1:0] == want[WORD_W-1:0]),
              $sformatf("packet %0d row %0d data %h, expected %h", p.id, read_row, rd_row, want));
        end
        check(rd_wmask == model.expected_wmask(p, read_row), $sformatf(
              "packet %0d row %0d wmask %b", p.id, read_row, rd_wmask));
        check(rd_last == (read_row == p.total_rows - 1), $sformatf(
              "packet %0d row %0d last %b", p.id, read_row, rd_last));
        handshake_count++;
        if (rd_last) begin
          check(rd_bad == p.expect_bad(), $sformatf(
                "packet %0d bad %b, expected %b", p.id, rd_bad, p.expect_bad()));
          check(rd_bad || rd_crc == p.crc, $sformatf("packet %0d crc %h", p.id, rd_crc));
          check(rd_start_ready || model.reading.size() > 1 || model.discarding.size() > 0,
                "no new start taken in the last-row cycle");
          if (p.aborted()) aborted_reads++;
          void'(model.reading.pop_front());
          read_row = 0;
        end else begin
          read_row++;
        end
      end
    end

    // Model: read start
    if (rd_start) begin
      if (model.waiting.size() > 0 && model.waiting[0].handle == int'(rd_cell)) begin
        p = model.waiting.pop_front();
      end else begin
        p = model.waiting.pop_back();
      end
      if (!p.ended) cut_through_reads++;
      if (rd_discard) discards++;
      if (rd_discard) model.discarding.push_back(p);
      else model.reading.push_back(p);
    end
  endtask

  task automatic idle_inputs();
    enq_valid = 1'b0;
    wr_valid = 1'b0;
    wr_end = 1'b0;
    deq_valid = 1'b0;
    rd_start = 1'b0;
    rd_discard = 1'b0;
    rd_ready = 1'b0;
  endtask

  // RESETS
  task automatic flush_model();
    model.flush();
    leaked_cells = 0;
    writing = null;
    expected.delete();
    rewritten.delete();
    reported.delete();
    read_row = 0;
    foreach (no_head[q]) no_head[q] = 0;
  endtask

  task automatic wait_ready(input bit first_cycle_enqueue);
    int waited;
    enq_valid = 1'b0;
    wr_valid = 1'b0;
    wr_end = 1'b0;
    deq_valid = 1'b0;
    rd_start = 1'b0;
    rd_discard = 1'b0;
    rd_ready = 1'b0;
    waited = 0;
    do begin
      @(negedge clk);
      check(!rd_valid && head_valid == '0 && !err.valid, "activity while the free list rebuilds");
      waited++;
    end while (!ready && waited < 4 * CELLS);
    check(ready, "ready never rose");
    check(int'(free_cells) == CELLS, $sformatf("free cells %0d after rebuild", free_cells));
    if (first_cycle_enqueue) begin
      packet p;
      enq_valid = 1'b1;
      enq_q = '0;
      enq_hdr = {$urandom, $urandom};
      enq_hdr.len = 6'd3;
      #1;
      p = model.enqueue(0, enq_hdr);
      p.first_cell = first_cell_taken();
      writing = p;
      write_gap_left = 0;
      abort_at = -1;
      @(negedge clk);
      enq_valid = 1'b0;
      check(head_valid[0] && head_hdr[0] == p.hdr, "enqueue in the first ready cycle");
    end
  endtask

  task automatic drain();
    int guard;
    enqueue_hold = 1'b1;
    guard = 0;
    while ((writing != null && !writing.ended) || model.all_queued_cells() != 0 ||
           model.waiting.size() != 0 || model.reading.size() != 0 ||
           model.discarding.size() != 0 || expected.size() != 0 || rewritten.size() != 0) begin
      step_cycle();
      guard++;
      if (guard > 20000) begin
        check(0, $sformatf(
              "traffic did not drain: writer %0d, queued %0d, waiting %0d, reading %0d, discarding %0d, errors due %0d, head %b, start ready %b",
              writing != null && !writing.ended,
              model.all_queued_cells(),
              model.waiting.size(),
              model.reading.size(),
              model.discarding.size(),
              expected.size(),
              head_valid,
              rd_start_ready
              ));
        foreach (expected[i])
        $display("  due: %s at %h", expected[i].code.name(), expected[i].addr);
        break;
      end
    end
    repeat (6) step_cycle();
    check(int'(free_cells) == CELLS, $sformatf("free cells %0d after drain", free_cells));
    enqueue_hold = 1'b0;
  endtask

  task automatic default_knobs();
    enqueue_rate = 30;
    dequeue_rate = 30;
    ready_rate = 80;
    abort_rate = 5;
    discard_rate = 8;
    inject_rate = 5;
    bad_rate = 5;
    long_rate = 20;
    start_rate = 80;
    fixed_len = 0;
    gate_on_dut = 1'b0;
    head_limit = NQ + 2;
    enqueue_hold = 1'b0;
    start_hold = 1'b0;
    only_queue = -1;
    held_queue = -1;
  endtask

  // DIRECTED: DATA SCRUB
  // Rows of queued packets are checked with nothing read. A single error is written back and
  // the reader then finds the row clean. A double error is reported once, left in place and
  // poisons the packet when it is read. A flip in a free cell is ignored.
  task automatic data_scrub_test();
    packet p;
    int row;
    int word;
    int first;
    int reports_before;
    int sbe_before;
    int free_cell;
    begin_test("data scrub finds errors in queued rows before they are read");
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    discard_rate = 0;
    bad_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    only_queue = 0;
    fixed_len = MAX_PLEN;
    enqueue_rate = 100;
    while (model.queues[0].size() < 2) step_cycle();
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();

    // One bit in a row of the first packet
    p = model.queues[0][0];
    mark_injected(p);
    row = 2 * p.first_cell + $urandom % 2;
    void'(u_dut.u_data.u_fault.pc_ram_flip(row, $urandom % DATA_CODE_W));
    reports_before = scrub_reports;
    expected.push_back('{ERR_DATA_SBE, row});
    wait_events(scrub_limit);
    check(scrub_reports == reports_before + 1, "single error not reported by the scrub");
    repeat (4) step_cycle();
    check(row_clean(row), $sformatf("row %0d not written back", row));

    // Two bits in one word of a row of the second packet
    p = model.queues[0][1];
    mark_injected(p);
    p.damaged_row = $urandom % 2;
    p.poisoned = 1'b1;
    row = 2 * p.first_cell + p.damaged_row;
    word = $urandom % ROW_WORDS;
    first = $urandom % WORD_CODE_W;
    void'(u_dut.u_data.u_fault.pc_ram_flip(row, word * WORD_CODE_W + first));
    void'(u_dut.u_data.u_fault.pc_ram_flip(row, word * WORD_CODE_W +
                                   (first + 1 + $urandom % (WORD_CODE_W - 1)) % WORD_CODE_W));
    reports_before = scrub_reports;
    expected.push_back('{ERR_DATA_DBE, row});
    wait_events(scrub_limit);
    repeat (2 * scrub_limit) step_cycle();
    check(scrub_reports == reports_before + 1, $sformatf(
          "double error reported %0d times by the scrub before the read", scrub_reports -
          reports_before));
    check(!row_clean(row), "row with a double error rewritten");

    // One bit in a row of a free cell
    free_cell = -1;
    for (int c = 0; c < CELLS; c++) if (free_cell < 0 && !u_dut.u_free.owned[c]) free_cell = c;
    reports_before = scrub_reports;
    void'(u_dut.u_data.u_fault.pc_ram_flip(2 * free_cell + $urandom % 2, $urandom % DATA_CODE_W));
    repeat (scrub_limit) step_cycle();
    check(scrub_reports == reports_before, "error in a free cell reported");

    // Read both packets
    sbe_before = observed_errors[int'(ERR_DATA_SBE)];
    default_knobs();
    inject_rate = 0;
    drain();
    check(observed_errors[int'(ERR_DATA_SBE)] == sbe_before,
          "the row written back was reported again when read");
    end_test();
  endtask

  // DIRECTED: DATA SCRUB WRITE-BACK RACES
  // A single error is planted and the test waits for the scrub to report it. The scrub learns
  // a cycle later that its event went out and writes back in the cycle after that. In the
  // write-back cycle either the writer writes a row, which holds the write-back, or the packet
  // is discarded, which frees the cell so that the write-back is dropped.
  task automatic wait_scrub_check(input int row);
    wait_scrub_state(row, 2'd2);
  endtask

  // The cycle after the report, the last one before the write-back
  task automatic wait_scrub_accepted(input int row);
    wait_scrub_check(row);
    while (!u_dut.u_data_scrub.accepted && int'(u_dut.u_data_scrub.state) == 2) step_cycle();
    check(u_dut.u_data_scrub.accepted, $sformatf("report of row %0d not taken", row));
  endtask

  task automatic wait_scrub_state(input int row, input logic [1:0] state);
    int waited;
    waited = 0;
    while (!(u_dut.u_data_scrub.state == state && int'(u_dut.u_data_scrub.row) == row) &&
           waited < scrub_limit) begin
      step_cycle();
      waited++;
    end
    check(waited < scrub_limit, $sformatf("scrub did not check row %0d", row));
  endtask

  task automatic data_scrub_race_test();
    packet held;
    packet stream;
    int row;
    int holds_before;
    int write_backs_before;
    begin_test("data scrub write-back held by the writer and dropped for a freed cell");
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    discard_rate = 0;
    bad_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    only_queue = 0;
    fixed_len = CELL_WORDS;
    enqueue_rate = 100;
    while (model.queues[0].size() < 1) step_cycle();
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();
    held = model.queues[0][0];

    // Write-back cycle in which the cell is freed by a discard. The free reaches the list a
    // cycle after the discard starts, so the start goes in the cycle after the report.
    row = 2 * held.first_cell;
    void'(u_dut.u_data.u_fault.pc_ram_flip(row, $urandom % DATA_CODE_W));
    expected.push_back('{ERR_DATA_SBE, row});
    wait_scrub_check(row);
    write_backs_before = scrub_write_backs;
    dequeue_rate = 100;
    start_hold = 1'b0;
    start_rate = 100;
    discard_rate = 100;
    step_cycle();
    dequeue_rate = 0;
    start_hold = 1'b1;
    repeat (2) step_cycle();
    check(!u_dut.u_free.owned[held.first_cell], "packet not discarded in the write-back cycle");
    repeat (8) step_cycle();
    check(expected.size() == 0, "single error not reported");
    check(scrub_write_backs == write_backs_before, "write-back made into a freed cell");
    check(!row_clean(row), "freed row rewritten");

    // A packet of one cell, then a long one whose rows wait
    discard_rate = 0;
    enqueue_hold = 1'b0;
    while (model.queues[0].size() < 1) step_cycle();
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();
    held = model.queues[0][0];
    only_queue = 1;
    fixed_len = MAX_PLEN;
    enqueue_hold = 1'b0;
    while (model.queues[1].size() < 1) step_cycle();
    enqueue_hold = 1'b1;
    stream = model.queues[1][0];
    write_gap_left = 1 << 30;

    // Write-back cycle taken by a row write
    row = 2 * held.first_cell + 1;
    void'(u_dut.u_data.u_fault.pc_ram_flip(row, $urandom % DATA_CODE_W));
    expected.push_back('{ERR_DATA_SBE, row});
    wait_scrub_accepted(row);
    holds_before = scrub_holds;
    write_gap_left = 0;
    while (!stream.ended) step_cycle();
    repeat (4) step_cycle();
    check(expected.size() == 0, "single error not reported");
    check(scrub_holds > holds_before, "no write-back held by a row write");
    check(row_clean(row), $sformatf("row %0d not written back after the writer", row));
    $display("  write-back held for %0d cycles by the writer", scrub_holds - holds_before);
    default_knobs();
    inject_rate = 0;
    drain();
    end_test();
  endtask

  // DIRECTED: DATA SCRUB UNDER FULL-RATE TRAFFIC
  // The writer runs at its full rate and the reader takes every row offered (at an output, a
  // row every other cycle on average, as the link does). One queue is never dequeued, as if
  // in Xoff, and single errors are planted in its packets one at a time. The scrub must find
  // each within the period of the specification while the traffic around it is unchanged.
  task automatic data_scrub_rate_test();
    int flips;
    int flip_cycle;
    int slowest;
    int write_backs_before;
    int reads;
    int writes;
    int cycles;
    begin_test("data scrub under full-rate traffic");
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    discard_rate = 0;
    bad_rate = 0;
    enqueue_rate = 100;
    dequeue_rate = 100;
    start_rate = 100;
    ready_rate = (WRITE_GAP == 0) ? 50 : 100;
    held_queue = NQ - 1;
    flips = 0;
    slowest = 0;
    reads = 0;
    writes = 0;
    cycles = 40 * CELLS;
    write_backs_before = scrub_write_backs;
    for (int c = 0; c < cycles; c++) begin
      if (expected.size() == 0) begin
        if (flips > 0 && cycle_count - flip_cycle > slowest) slowest = cycle_count - flip_cycle;
        if (model.queues[held_queue].size() > 0 && !scrub_holds_row()) begin
          packet target;
          int row;
          target = model.queues[held_queue][$urandom % model.queues[held_queue].size()];
          if (target.ended && target.rows.size() > 0 && target != driven_row_packet) begin
            row = 2 * target.first_cell + $urandom % ((target.rows.size() > 1) ? 2 : 1);
            void'(u_dut.u_data.u_fault.pc_ram_flip(row, $urandom % DATA_CODE_W));
            expected.push_back('{ERR_DATA_SBE, row});
            flip_cycle = cycle_count;
            flips++;
          end
        end
      end
      step_cycle();
      if (u_dut.data_rd_en) reads++;
      if (u_dut.row_write) writes++;
    end
    wait_events(16 * CELLS);
    if (flips > 0 && cycle_count - flip_cycle > slowest) slowest = cycle_count - flip_cycle;
    for (int c = 0; c < 16 * CELLS && scrub_holds_row(); c++) step_cycle();
    $display("  %0d flips found, the slowest after %0d cycles, %0d write-backs, reader read %0d and writer wrote %0d rows in %0d cycles",
             flips, slowest, scrub_write_backs - write_backs_before, reads, writes, cycles);
    check(flips >= 4, "fewer than four errors planted");
    check(slowest <= 16 * CELLS, $sformatf("an error took %0d cycles to find", slowest));
    check(scrub_write_backs - write_backs_before == flips, "a planted error was not written back");
    default_knobs();
    inject_rate = 0;
    drain();
    end_test();
  endtask

  // DIRECTED: ROW RATE
  task automatic read_rate_test();
    int first;
    int rows;
    int packets;
    begin_test("read rate, one row per cycle over back-to-back packets");
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    discard_rate = 0;
    dequeue_rate = 0;
    ready_rate = 100;
    start_rate = 100;
    long_rate = 100;
    only_queue = 0;
    start_hold = 1'b1;
    enqueue_rate = 100;
    packets = (CELLS / MAX_PKT_CELLS < 8) ? CELLS / MAX_PKT_CELLS : 8;
    while (model.queues[0].size() < packets) step_cycle();
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();
    dequeue_rate = 100;
    while (model.queues[0].size() != 0) step_cycle();
    dequeue_rate = 0;
    start_hold = 1'b0;
    handshake_count = 0;
    while (handshake_count == 0) step_cycle();
    first = cycle_count;
    while (model.reading.size() != 0 || model.waiting.size() != 0) step_cycle();
    rows = packets * MAX_PLEN / ROW_WORDS;
    $display("  read rate: %0d rows in %0d cycles", handshake_count, cycle_count - first + 1);
    check(handshake_count == rows && cycle_count - first + 1 == rows,
          "rows did not leave one per cycle");
    drain();
    end_test();
  endtask

  // DIRECTED: DEQUEUE RATE
  task automatic dequeue_rate_test();
    int gap;
    int packets;
    begin_test("dequeue every two cycles from one queue");
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    discard_rate = 100;
    dequeue_rate = 0;
    long_rate = 0;
    only_queue = NQ - 1;
    enqueue_rate = 100;
    packets = 16;
    while (model.queues[NQ-1].size() < packets) step_cycle();
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();
    repeat (8) step_cycle();
    head_limit   = 1;
    dequeue_rate = 100;
    dequeue_cycle.delete();
    while (model.queues[NQ-1].size() != 0) step_cycle();
    gap = 0;
    for (int i = 1; i < dequeue_cycle.size(); i++) begin
      if (dequeue_cycle[i] - dequeue_cycle[i-1] > gap) gap = dequeue_cycle[i] - dequeue_cycle[i-1];
    end
    $display("  dequeue rate: %0d packets, widest gap %0d cycles", dequeue_cycle.size(), gap);
    check(dequeue_cycle.size() == packets && gap <= 2, "dequeues slower than one per two cycles");
    head_limit = NQ + 2;
    drain();
    end_test();
  endtask

  // BACKDOOR
  function automatic int data_conflicts();
    return int'(u_dut.u_data.g_column[0].g_used.g_sram.u_sram.u_core.conflicts) +
        int'(u_dut.u_data.g_column[1].g_used.g_sram.u_sram.u_core.conflicts) +
        int'(u_dut.u_data.g_column[2].g_used.g_sram.u_sram.u_core.conflicts) +
        int'(u_dut.u_data.g_column[3].g_used.g_sram.u_sram.u_core.conflicts) +
        int'(u_dut.u_data.g_column[4].g_used.g_sram.u_sram.u_core.conflicts);
  endfunction

  function automatic logic [DATA_CODE_W-1:0] data_row(input int row);
    return {
      u_dut.u_data.g_column[4].g_used.g_sram.u_sram.u_core.memory[row][15:0],
      u_dut.u_data.g_column[3].g_used.g_sram.u_sram.u_core.memory[row],
      u_dut.u_data.g_column[2].g_used.g_sram.u_sram.u_core.memory[row],
      u_dut.u_data.g_column[1].g_used.g_sram.u_sram.u_core.memory[row],
      u_dut.u_data.g_column[0].g_used.g_sram.u_sram.u_core.memory[row]
    };
  endfunction

  // Extended Hamming code of a payload word, built like link_encode below
  function automatic logic [WORD_CODE_W-1:0] word_encode(input logic [WORD_W-1:0] data);
    localparam int HAMMING_W = WORD_CODE_W - WORD_W - 1;
    logic [HAMMING_W-1:0] hamming;
    for (int c = 0; c < HAMMING_W; c++) begin
      hamming[c] = ^(data & WORD_W'(pc_secded_pkg::check_mask(WORD_W, c)));
    end
    return {^{hamming, data}, hamming, data};
  endfunction

  // A flip between the scrub's read and its write-back is overwritten unreported.
  function automatic bit scrub_holds_row();
    return u_dut.u_data_scrub.state inside {2'd2, 2'd3};
  endfunction

  // A link entry flipped after its scrub read and before the write-back is overwritten
  // unreported. The window opens when the read lands with an error and closes with the write,
  // or early with an owner's write, which drops the write-back.
  function automatic bit scrub_window(input int index, input bit landing, input int cursor,
                                      input logic [LINK_CODE_W-1:0] landed, input bit found,
                                      input bit report_valid, input bit fix_valid,
                                      input bit wrote, input bit entry_hit, input int entry);
    if (landing && cursor == index && !link_valid(landed)) return 1'b1;
    if (entry != index) return 1'b0;
    return found || (!entry_hit && (report_valid || (fix_valid && !wrote)));
  endfunction

  function automatic bit cell_scrub_rewrites(input int index);
    return scrub_window(index, u_dut.u_scrub.landing, int'(u_dut.u_scrub.cursor),
                        u_dut.u_scrub.rd_data, u_dut.u_scrub.found, u_dut.u_scrub.report_valid,
                        u_dut.u_scrub.fix_valid, u_dut.u_scrub.wrote, u_dut.u_scrub.entry_hit,
                        int'(u_dut.u_scrub.entry));
  endfunction

  function automatic bit packet_scrub_rewrites(input int index);
    return scrub_window(index, u_dut.u_queue.u_scrub.landing, int'(u_dut.u_queue.u_scrub.cursor),
                        u_dut.u_queue.u_scrub.rd_data, u_dut.u_queue.u_scrub.found,
                        u_dut.u_queue.u_scrub.report_valid, u_dut.u_queue.u_scrub.fix_valid,
                        u_dut.u_queue.u_scrub.wrote, u_dut.u_queue.u_scrub.entry_hit,
                        int'(u_dut.u_queue.u_scrub.entry));
  endfunction

  // Once the window has closed, the entry holds the write-back or an owner's write. After a
  // fault the flush rewrites every entry.
  task automatic check_rewritten();
    if (fault_now || flush_due) return;
    for (int i = rewritten.size() - 1; i >= 0; i--) begin
      int index;
      bit packet_link;
      index = rewritten[i] & 'h3fff;
      packet_link = rewritten[i][14];
      if (packet_link ? !packet_scrub_rewrites(index) : !cell_scrub_rewrites(index)) begin
        check(link_valid(packet_link ? packet_link_entry(index) : cell_link_entry(index)),
              $sformatf("link entry %h flipped in the scrub's window not rewritten", rewritten[i]));
        rewritten.delete(i);
        rewritten_flips++;
      end
    end
  endtask

  function automatic bit row_clean(input int row);
    logic [DATA_CODE_W-1:0] code;
    code = data_row(row);
    for (int w = 0; w < ROW_WORDS; w++) begin
      logic [WORD_CODE_W-1:0] word;
      word = code[w*WORD_CODE_W+:WORD_CODE_W];
      if (word !== word_encode(word[WORD_W-1:0])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int first_cell_taken();
    return int'(u_dut.u_free.pop_cell);
  endfunction

  function automatic logic [LINK_CODE_W-1:0] cell_link_entry(input int index);
    return LINK_CODE_W'(u_dut.u_link.g_column[0].g_used.g_sram.u_sram.u_core.memory[index]);
  endfunction

  function automatic logic [LINK_CODE_W-1:0] packet_link_entry(input int index);
    return LINK_CODE_W'(u_dut.u_queue.u_link_ram.g_column[0].g_used.g_sram.u_sram.u_core.memory[index]);
  endfunction

  // Extended Hamming code of a cell index, data low, checks above, overall parity on top
  function automatic logic [LINK_CODE_W-1:0] link_encode(input logic [CELL_W-1:0] data);
    localparam int HAMMING_W = LINK_CODE_W - CELL_W - 1;
    logic [HAMMING_W-1:0] hamming;
    for (int c = 0; c < HAMMING_W; c++) begin
      hamming[c] = ^(data & CELL_W'(pc_secded_pkg::check_mask(CELL_W, c)));
    end
    return {^{hamming, data}, hamming, data};
  endfunction

  function automatic bit link_valid(input logic [LINK_CODE_W-1:0] code);
    return code === link_encode(code[CELL_W-1:0]);
  endfunction

  task automatic wait_events(input int limit);
    int waited;
    waited = 0;
    while (expected.size() != 0 && waited < limit) begin
      step_cycle();
      waited++;
    end
    foreach (expected[i]) begin
      check(0, $sformatf("%s at %h not reported within %0d cycles", expected[i].code.name(),
                         expected[i].addr, limit));
    end
    expected.delete();
  endtask

  // DIRECTED: C1
  // The buffer is filled, packet A is read slowly, and packet B commits as soon as A's
  // first cell is counted free. B must take that cell, and A's END must still carry A's
  // trailer.
  task automatic c1_test();
    packet first;
    packet second;
    begin_test("C1: first cell reused while its packet is read");
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    discard_rate = 0;
    bad_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    only_queue = 0;
    enqueue_rate = 100;
    fixed_len = MAX_PLEN;
    while (model.free_low() >= MAX_PKT_CELLS) step_cycle();
    fixed_len = CELL_WORDS;
    while (model.free_low() > 0) step_cycle();
    reserved_only = 0;
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();
    check(int'(free_cells) == 0, $sformatf("buffer not full: %0d free cells", free_cells));
    check(reserved_only > 0, "no cycle with cells reserved and none free");
    dequeue_rate = 100;
    while (model.waiting.size() == 0) step_cycle();
    dequeue_rate = 0;
    first = model.waiting[0];
    start_hold = 1'b0;
    start_rate = 100;
    ready_rate = 20;
    enqueue_hold = 1'b0;
    gate_on_dut = 1'b1;
    only_queue = 1;
    while (model.queues[1].size() == 0 && model.reading.size() + model.waiting.size() != 0) begin
      step_cycle();
    end
    enqueue_hold = 1'b1;
    check(model.queues[1].size() == 1, "no packet committed while the first was read");
    if (model.queues[1].size() == 1) begin
      second = model.queues[1][0];
      check(second.first_cell == first.handle, $sformatf(
            "second packet took cell %0d, not the first cell %0d of the packet being read",
            second.first_cell, first.handle));
      while (!second.ended) step_cycle();
    end
    while (model.reading.size() + model.waiting.size() != 0) step_cycle();
    default_knobs();
    inject_rate = 0;
    drain();
    end_test();
  endtask

  // DIRECTED: C4
  task automatic c4_test();
    int bad_entries;
    int target;
    begin_test("C4: link entries valid after a flush, free cell's double error rewritten");
    default_knobs();
    inject_rate = 0;
    faults = 0;
    srst = 1'b1;
    @(negedge clk);
    srst = 1'b0;
    flush_model();
    wait_ready(1'b0);
    bad_entries = 0;
    for (int c = 0; c < CELLS; c++) begin
      if (!link_valid(cell_link_entry(c))) bad_entries++;
      if (!link_valid(packet_link_entry(c))) bad_entries++;
    end
    check(bad_entries == 0, $sformatf("%0d link entries hold no valid codeword after the rebuild",
                                      bad_entries));
    enqueue_hold = 1'b1;
    target = $urandom % CELLS;
    flip_pair(2, target, LINK_CODE_W, CELL_W, 1'b1);
    expected.push_back('{ERR_FREE_LINK, target});
    wait_events(sweep_limit);
    repeat (4) step_cycle();
    check(link_valid(cell_link_entry(target)), "cell link entry not rewritten");
    target = $urandom % CELLS;
    flip_pair(4, target, LINK_CODE_W, CELL_W, 1'b1);
    expected.push_back('{ERR_FREE_LINK, 'h4000 | target});
    wait_events(sweep_limit);
    repeat (4) step_cycle();
    check(link_valid(packet_link_entry(target)), "packet link entry not rewritten");
    check(faults == 0, $sformatf("%0d faults raised for free cells", faults));
    default_knobs();
    drain();
    end_test();
  endtask

  // DIRECTED: IDLE LATENCY
  task automatic latency_test();
    packet p;
    int head_cycles;
    int row_cycles;
    begin_test("idle latency, enqueue to head and read start to first row");
    default_knobs();
    inject_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    enqueue_hold = 1'b1;
    repeat (4) step_cycle();
    enq_valid = 1'b1;
    enq_q = '0;
    enq_hdr = {$urandom, $urandom};
    enq_hdr.len = 6'd2;
    #1;
    p = model.enqueue(0, enq_hdr);
    p.first_cell = first_cell_taken();
    writing = p;
    write_gap_left = 0;
    abort_at = -1;
    head_cycles = 0;
    do begin
      @(negedge clk);
      enq_valid = 1'b0;
      head_cycles++;
    end while (!head_valid[0] && head_cycles < 20);
    cycle_count += head_cycles;
    while (!writing.ended) step_cycle();
    repeat (4) step_cycle();
    deq_valid = 1'b1;
    deq_q = '0;
    #1;
    p = model.dequeue(0);
    p.handle = int'(deq_cell);
    p.handle_known = 1'b1;
    rd_start = 1'b1;
    rd_cell = deq_cell;
    rd_len = p.hdr.len;
    rd_discard = 1'b0;
    rd_ready = 1'b0;
    void'(model.waiting.pop_back());
    model.reading.push_back(p);
    row_cycles = 0;
    do begin
      @(negedge clk);
      deq_valid = 1'b0;
      rd_start  = 1'b0;
      row_cycles++;
    end while (!rd_valid && row_cycles < 20);
    cycle_count += row_cycles;
    $display("  idle latency: head %0d cycles after enqueue, first row %0d cycles after start",
             head_cycles, row_cycles);
    check(head_cycles <= 1 && row_cycles <= 2, "idle path longer than one and two cycles");
    ready_rate = 100;
    start_hold = 1'b0;
    drain();
    end_test();
  endtask

  // DIRECTED: DISCARD TIME
  // A discard of a whole packet frees its first cell in the start cycle and one cell per cycle
  // once the trailer is back, so the buffer takes the next start after at most cells + 1 cycles.
  task automatic discard_time_test();
    packet p;
    int busy_cycles;
    int cells;
    begin_test("discard of a whole packet, cycles until the next start");
    default_knobs();
    inject_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    enqueue_hold = 1'b1;
    foreach (discard_lengths[i]) begin
      repeat (4) step_cycle();
      enq_valid = 1'b1;
      enq_q = '0;
      enq_hdr = {$urandom, $urandom};
      enq_hdr.len = discard_lengths[i];
      #1;
      p = model.enqueue(0, enq_hdr);
      p.first_cell = first_cell_taken();
      writing = p;
      write_gap_left = 0;
      abort_at = -1;
      @(negedge clk);
      enq_valid = 1'b0;
      cycle_count++;
      while (!writing.ended) step_cycle();
      repeat (4) step_cycle();
      deq_valid = 1'b1;
      deq_q = '0;
      #1;
      p = model.dequeue(0);
      p.handle = int'(deq_cell);
      p.handle_known = 1'b1;
      check(rd_start_ready, "no read or discard busy before the discard");
      rd_start = 1'b1;
      rd_cell = deq_cell;
      rd_len = p.hdr.len;
      rd_discard = 1'b1;
      void'(model.waiting.pop_back());
      model.discarding.push_back(p);
      discards++;
      busy_cycles = 0;
      do begin
        @(negedge clk);
        deq_valid  = 1'b0;
        rd_start   = 1'b0;
        rd_discard = 1'b0;
        busy_cycles++;
      end while (!rd_start_ready && busy_cycles < 40);
      cycle_count += busy_cycles;
      cells = int'(cells_of(p.hdr.len));
      $display("  discard of %0d cells: next start taken after %0d cycles", cells, busy_cycles);
      check(busy_cycles <= ((cells == 1) ? 1 : cells + 1), $sformatf(
            "discard of %0d cells took %0d cycles", cells, busy_cycles));
      model.discarding.delete();
    end
    start_hold = 1'b0;
    drain();
    end_test();
  endtask

  // DIRECTED: AUDIT
  function automatic int list_slot(input int ahead);
    return (int'(u_dut.u_free.read_pointer) + ahead) % CELLS;
  endfunction

  function automatic logic [LINK_CODE_W-1:0] list_entry(input int slot);
    return LINK_CODE_W'(u_dut.u_free.u_ram.g_column[0].g_used.g_sram.u_sram.u_core.memory[slot]);
  endfunction

  // Turns a stored codeword into the codeword of another cell.
  task automatic rewrite_entry(input int ram, input int address, input logic [LINK_CODE_W-1:0] old_code,
                               input int new_cell);
    logic [LINK_CODE_W-1:0] difference;
    difference = old_code ^ link_encode(CELL_W'(new_cell));
    for (int b = 0; b < LINK_CODE_W; b++) begin
      if (difference[b]) begin
        case (ram)
          0: void'(u_dut.u_free.u_ram.u_fault.pc_ram_flip(address, b));
          default: void'(u_dut.u_link.u_fault.pc_ram_flip(address, b));
        endcase
      end
    end
  endtask

  task automatic wait_any_event(input int limit);
    int queued;
    int waited;
    queued = expected.size();
    waited = 0;
    while (expected.size() == queued && waited < limit) begin
      step_cycle();
      waited++;
    end
    check(expected.size() < queued, $sformatf("no audit event within %0d cycles", limit));
    expected.delete();
  endtask

  // The audit events leave a cycle after their fault, in the cycle of the flush.
  function automatic bit flush_event_is(input err_e code, input int addr);
    return flush_err.valid === 1'b1 && flush_err.code == code && int'(flush_err.addr) == addr;
  endfunction

  task automatic check_flush_event(input bit found, input string what);
    check(found, $sformatf("%s: flush cycle shows %s at %h", what,
                           flush_err.valid ? flush_err.code.name() : "no event", flush_err.addr));
  endtask

  task automatic audit_test();
    int slot;
    int lost;
    int spare;
    int faults_before;
    packet p;
    begin_test("audit finds each planted fault");
    default_knobs();
    inject_rate = 0;
    enqueue_hold = 1'b1;
    repeat (8) step_cycle();

    // Free-list entry, one bit
    slot = list_slot(8);
    void'(u_dut.u_free.u_ram.u_fault.pc_ram_flip(slot, $urandom % LINK_CODE_W));
    expected.push_back('{ERR_PTR_SBE, 'h8000 | slot});
    wait_events(sweep_limit);
    repeat (4) step_cycle();
    check(link_valid(list_entry(slot)), "free-list entry not written back");

    // Free-list entry, two bits
    faults_before = faults;
    slot = list_slot(8);
    flip_pair(5, slot, LINK_CODE_W, CELL_W, 1'b1);
    expected.push_back('{ERR_PTR_DBE, 'h8000 | slot});
    wait_events(sweep_limit);
    check(faults == faults_before + 1, "no fault for a free-list double error");
    repeat (4) step_cycle();

    // Free-list entry naming another free cell, so one cell is neither free nor owned
    faults_before = faults;
    slot = list_slot(8);
    lost = int'(list_entry(slot)) % CELLS;
    spare = (lost + 1) % CELLS;
    rewrite_entry(0, slot, list_entry(slot), spare);
    expected.push_back('{ERR_AUDIT_LOST, lost});
    wait_events(sweep_limit);
    check(faults == faults_before + 1, "no fault for a lost cell");
    check_flush_event(flush_event_is(ERR_AUDIT_LOST, lost), "lost cell");
    repeat (4) step_cycle();

    // Cell link naming a free cell, found when the discard follows it. The packet must be
    // whole, so that the link of its first cell is followed.
    faults_before = faults;
    abort_rate = 0;
    enqueue_hold = 1'b0;
    only_queue = 0;
    fixed_len = MAX_PLEN;
    enqueue_rate = 100;
    dequeue_rate = 0;
    start_hold = 1'b1;
    while (model.queues[0].size() == 0) step_cycle();
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();
    p = model.queues[0][0];
    spare = -1;
    for (int c = 0; c < CELLS; c++) if (spare < 0 && !u_dut.u_free.owned[c]) spare = c;
    rewrite_entry(1, p.first_cell, cell_link_entry(p.first_cell), spare);
    mark_injected(p);
    expected.push_back('{ERR_AUDIT_LINK, p.first_cell});
    dequeue_rate = 100;
    start_hold = 1'b0;
    start_rate = 100;
    discard_rate = 100;
    wait_events(sweep_limit);
    check(faults == faults_before + 1, "no fault for a link to a free cell");
    check(discards > 0 || faults > faults_before, "the packet was not discarded");

    // Free-list entry naming an owned cell, found by the pop or by the sweep
    default_knobs();
    inject_rate = 0;
    only_queue = 0;
    fixed_len = MAX_PLEN;
    dequeue_rate = 0;
    start_hold = 1'b1;
    enqueue_rate = 100;
    while (model.queues[0].size() == 0) step_cycle();
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();
    p = model.queues[0][0];
    faults_before = faults;
    slot = list_slot(4);
    lost = int'(list_entry(slot)) % CELLS;
    rewrite_entry(0, slot, list_entry(slot), p.first_cell);
    expected.push_back('{ERR_AUDIT_POP, p.first_cell});
    expected.push_back('{ERR_AUDIT_LOST, lost});
    expected.push_back('{ERR_AUDIT_LOST, p.first_cell});
    enqueue_hold = 1'b0;
    only_queue = -1;
    fixed_len = 0;
    wait_any_event(sweep_limit);
    check(faults == faults_before + 1, "no fault for a pop of an owned cell");
    check_flush_event(flush_event_is(ERR_AUDIT_POP, p.first_cell) ||
                      flush_event_is(ERR_AUDIT_LOST, lost) ||
                      flush_event_is(ERR_AUDIT_LOST, p.first_cell), "pop of an owned cell");
    default_knobs();
    drain();
    end_test();
  endtask

  // DIRECTED: SWEEP AFTER A CORRECTED PREFETCH
  // The prefetch takes an entry with a single error while the buffer is otherwise idle, so the
  // RAM output keeps that entry until the next read. The sweep must still visit every entry
  // within its bound and find a second error deeper in the list. The phase against the sweep
  // changes from round to round.
  task automatic sweep_after_prefetch_test();
    int slot;
    begin_test("sweep finds a free-list error after a corrected prefetch");
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    bad_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    enqueue_hold = 1'b1;
    for (int round = 0; round < 8; round++) begin
      repeat (1 + round) step_cycle();

      // Entry of the next prefetch, taken by a one-cell packet
      slot = list_slot(0);
      void'(u_dut.u_free.u_ram.u_fault.pc_ram_flip(slot, $urandom % LINK_CODE_W));
      expected.push_back('{ERR_PTR_SBE, 'h8000 | slot});
      fill_queue(0, round + 1, 1);
      wait_events(sweep_limit);

      // Entry left in the list
      slot = list_slot(8);
      void'(u_dut.u_free.u_ram.u_fault.pc_ram_flip(slot, $urandom % LINK_CODE_W));
      expected.push_back('{ERR_PTR_SBE, 'h8000 | slot});
      wait_events(sweep_limit);
      repeat (4) step_cycle();
      check(link_valid(list_entry(slot)), $sformatf("free-list entry %0d not written back", slot));
    end
    default_knobs();
    drain();
    end_test();
  endtask

  // DIRECTED: CHAIN CHECK
  // A cell link of a queued packet is rewritten to the valid codeword of another cell. The
  // buffer must report AUDIT_LINK at that link and free no cell outside the packet's true
  // chain before the flush, whether the packet is read or discarded.
  int push_log[$];
  bit push_logging;

  always @(posedge clk) begin
    if (push_logging && u_dut.push === 1'b1) push_log.push_back(int'(u_dut.push_cell));
  end

  function automatic int link_target(input int index);
    return int'(cell_link_entry(index)) % CELLS;
  endfunction

  task automatic fill_queue(input int queue, input int packets, input int length);
    enqueue_hold = 1'b0;
    only_queue = queue;
    fixed_len = length;
    enqueue_rate = 100;
    while (model.queues[queue].size() < packets) step_cycle();
    enqueue_hold = 1'b1;
    while (!writing.ended) step_cycle();
  endtask

  task automatic chain_case(input int kind, input bit discard);
    packet p;
    packet other;
    int chain[$];
    int target;
    int waited;
    bit wrong_free;
    string what;
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    bad_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    fill_queue(0, 2, MAX_PLEN);
    p = model.queues[0][0];
    other = model.queues[0][1];
    chain.push_back(p.first_cell);
    for (int c = 1; c < MAX_PKT_CELLS; c++) chain.push_back(link_target(chain[c-1]));
    case (kind)
      0: begin
        target = link_target(other.first_cell);
        what = "a cell of another packet";
      end
      1: begin
        target = -1;
        for (int c = 0; c < CELLS; c++) if (target < 0 && !u_dut.u_free.owned[c]) target = c;
        what = "a free cell";
      end
      default: begin
        target = chain[2];
        what = "a later cell of the same packet";
      end
    endcase
    rewrite_entry(1, chain[0], cell_link_entry(chain[0]), target);
    mark_injected(p);
    expected.push_back('{ERR_AUDIT_LINK, chain[0]});
    push_log.delete();
    push_logging = 1'b1;
    fault_flushes = 0;
    dequeue_rate = 100;
    start_hold = 1'b0;
    start_rate = 100;
    ready_rate = discard ? 100 : 50;
    discard_rate = discard ? 100 : 0;
    waited = 0;
    while (fault_flushes == 0 && waited < 200) begin
      step_cycle();
      waited++;
    end
    push_logging = 1'b0;
    wrong_free = 1'b0;
    foreach (push_log[i]) if (push_log[i] != chain[0]) wrong_free = 1'b1;
    $display("  link of cell %0d rewritten to %s (%0d), %s: flush after %0d cycles, %0d cells freed",
             chain[0], what, target, discard ? "discarded" : "read", waited, push_log.size());
    check(fault_flushes == 1, $sformatf("no flush after a link to %s", what));
    check(expected.size() == 0, $sformatf("AUDIT_LINK not reported for a link to %s", what));
    check(!wrong_free, $sformatf("a cell other than %0d freed after the link to %s", chain[0], what));
    check(int'(free_cells) == CELLS, $sformatf("free cells %0d after the rebuild", free_cells));
    expected.delete();
  endtask

  task automatic chain_test();
    begin_test("chain check: rewritten cell links found before a wrong free");
    for (int kind = 0; kind < 3; kind++) begin
      chain_case(kind, 1'b1);
      chain_case(kind, 1'b0);
    end
    default_knobs();
    drain();
    end_test();
  endtask

  // DIRECTED: CHAIN TAG ERRORS
  // Expected outcomes, from the cell buffer checks of the specification: one flipped bit in the
  // tag of a cell in use gives PTR_SBE on RAM 3 at that cell, no flush and the packet intact.
  // With the link that names the cell also rewritten, only AUDIT_LINK is reported and the
  // buffer is flushed with no wrong free. Two flipped bits in a good tag give AUDIT_LINK.
  expected_error_t event_log[$];
  bit event_logging;

  always @(posedge clk) begin
    if (event_logging && err.valid === 1'b1) event_log.push_back('{err.code, int'(err.addr)});
  end

  function automatic logic [LINK_CODE_W-1:0] tag_entry(input int index);
    return LINK_CODE_W'(u_dut.u_tag.g_flop.memory[index]);
  endfunction

  function automatic bit logged(input err_e code, input int addr);
    foreach (event_log[i]) if (event_log[i].code == code && event_log[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  task automatic tag_single_case(input int round, input bit discard);
    packet p;
    int chain[$];
    int target;
    int bit_index;
    int faults_before;
    int waited;
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    bad_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    fill_queue(0, 1, MAX_PLEN);
    p = model.queues[0][0];
    chain.push_back(p.first_cell);
    for (int c = 1; c < MAX_PKT_CELLS; c++) chain.push_back(link_target(chain[c-1]));
    target = chain[1 + $urandom % (MAX_PKT_CELLS - 1)];

    // Data bits and check bits in turn
    if (round % 2 == 0) bit_index = $urandom % CELL_W;
    else bit_index = CELL_W + $urandom % (LINK_CODE_W - CELL_W);
    void'(u_dut.u_tag.u_fault.pc_ram_flip(target, bit_index));
    mark_injected(p);
    expected.push_back('{ERR_PTR_SBE, 'hC000 | target});
    event_log.delete();
    event_logging = 1'b1;
    faults_before = faults;
    fault_flushes = 0;
    dequeue_rate = 100;
    start_hold = 1'b0;
    start_rate = 100;
    ready_rate = 50;
    discard_queue = discard ? 0 : -1;
    waited = 0;
    while ((model.queues[0].size() != 0 || model.waiting.size() != 0 ||
            model.reading.size() != 0 || model.discarding.size() != 0) && waited < 400) begin
      step_cycle();
      waited++;
    end
    repeat (8) step_cycle();
    event_logging = 1'b0;
    discard_queue = -1;
    $display("  tag of cell %0d, bit %0d flipped, %s: %0d events, %0d flushes, %0d cycles",
             target, bit_index, discard ? "discarded" : "read", event_log.size(), fault_flushes,
             waited);
    check(logged(ERR_PTR_SBE, 'hC000 | target), $sformatf(
          "PTR_SBE not reported for the tag of cell %0d", target));
    check(event_log.size() == 1, $sformatf("%0d events for one tag error", event_log.size()));
    check(faults == faults_before && fault_flushes == 0, "a single tag error flushed the buffer");
    check(model.reading.size() == 0 && model.discarding.size() == 0 && model.waiting.size() == 0,
          "packet not finished");
    check(int'(free_cells) == CELLS, $sformatf("free cells %0d after the packet", free_cells));
    expected.delete();
  endtask

  // The tag of the cell that the rewritten link names takes one flip, on a data bit in which
  // it differs from the cell left where there is one, so the raw tag comes closer to passing.
  task automatic tag_bad_link_case(input int kind, input bit discard, input bit good_link);
    packet p;
    packet other;
    int chain[$];
    int target;
    int from;
    int bit_index[2];
    int waited;
    bit wrong_free;
    bit raw_equal;
    logic [LINK_CODE_W-1:0] tag;
    logic [CELL_W-1:0] difference;
    string what;
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    bad_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    fill_queue(0, 2, MAX_PLEN);
    p = model.queues[0][0];
    other = model.queues[0][1];
    chain.push_back(p.first_cell);
    for (int c = 1; c < MAX_PKT_CELLS; c++) chain.push_back(link_target(chain[c-1]));
    from = chain[0];
    if (good_link) begin
      target = chain[1];
      bit_index[0] = $urandom % LINK_CODE_W;
      bit_index[1] = (bit_index[0] + 1 + $urandom % (LINK_CODE_W - 1)) % LINK_CODE_W;
      what = "its own next cell, tag with two flips";
    end else begin
      target = (kind == 0) ? link_target(other.first_cell) : chain[2];
      what = (kind == 0) ? "a cell of another packet" : "a later cell of the same packet";
      tag = tag_entry(target);
      difference = tag[CELL_W-1:0] ^ CELL_W'(from);
      bit_index[0] = $urandom % LINK_CODE_W;
      for (int b = CELL_W - 1; b >= 0; b--) if (difference[b]) bit_index[0] = b;
      bit_index[1] = -1;
      rewrite_entry(1, from, cell_link_entry(from), target);
    end
    foreach (bit_index[n]) if (bit_index[n] >= 0) void'(u_dut.u_tag.u_fault.pc_ram_flip(target, bit_index[n]));
    tag = tag_entry(target);
    raw_equal = tag[CELL_W-1:0] == CELL_W'(from);
    mark_injected(p);
    expected.push_back('{ERR_AUDIT_LINK, from});
    event_log.delete();
    event_logging = 1'b1;
    push_log.delete();
    push_logging = 1'b1;
    fault_flushes = 0;
    dequeue_rate = 100;
    start_hold = 1'b0;
    start_rate = 100;
    ready_rate = discard ? 100 : 50;
    discard_queue = discard ? 0 : -1;
    waited = 0;
    while (fault_flushes == 0 && waited < 200) begin
      step_cycle();
      waited++;
    end
    push_logging = 1'b0;
    event_logging = 1'b0;
    discard_queue = -1;
    wrong_free = 1'b0;
    foreach (push_log[i]) if (push_log[i] != from) wrong_free = 1'b1;
    $display("  link of cell %0d to %s (%0d), tag bits %0d %0d flipped, raw tag data %s, %s: flush after %0d cycles, %0d cells freed",
             from, what, target, bit_index[0], bit_index[1],
             raw_equal ? "equal to the cell left" : "not equal",
             discard ? "discarded" : "read", waited, push_log.size());
    check(fault_flushes == 1, $sformatf("no flush after a link to %s", what));
    check(logged(ERR_AUDIT_LINK, from), $sformatf("AUDIT_LINK not reported for a link to %s", what));
    check(!logged(ERR_PTR_SBE, 'hC000 | target), "PTR_SBE reported for the tag of a failed check");
    check(!wrong_free, $sformatf("a cell other than %0d freed after the link to %s", from, what));
    check(int'(free_cells) == CELLS, $sformatf("free cells %0d after the rebuild", free_cells));
    expected.delete();
  endtask

  task automatic tag_test();
    begin_test("chain tag: one flip corrected and reported, a bad link still found");
    for (int round = 0; round < 4; round++) begin
      tag_single_case(round, round >= 2);
    end
    for (int kind = 0; kind < 2; kind++) begin
      tag_bad_link_case(kind, 1'b0, 1'b0);
      tag_bad_link_case(kind, 1'b1, 1'b0);
    end
    tag_bad_link_case(0, 1'b0, 1'b1);
    default_knobs();
    drain();
    end_test();
  endtask

  // DIRECTED: RESIDENCY
  localparam realtime CLOCK_PERIOD = 10;
  realtime age_report_time;

  always @(posedge clk) begin
    if (err.valid === 1'b1 && err.code == ERR_AUDIT_AGE) age_report_time = $realtime;
  end

  // The free of one cell is suppressed, so it stays owned with no packet. With the limit at one
  // unit the sweep must report it after more than one unit and within two units and a sweep.
  task automatic residency_test();
    int unit_cycles;
    packet p;
    int target;
    realtime taken_at;
    int flushes_before;
    int age_cycles;
    begin_test("residency check finds a cell whose free was lost");
    unit_cycles = 1 << RESIDENCY_UNIT_W;
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    residency = RESIDENCY_W'(1);
    fill_queue(0, 1, CELL_WORDS);
    p = model.queues[0][0];
    target = p.first_cell;
    taken_at = $realtime;
    mark_injected(p);
    dequeue_rate = 100;
    discard_rate = 100;
    start_rate = 100;
    start_hold = 1'b0;
    while (!(u_dut.free_valid === 1'b1 && int'(u_dut.free_cell) == target)) step_cycle();
    force u_dut.free_valid = 1'b0;
    force u_dut.free_count = 1'b0;
    leaked_cells = 1;
    step_cycle();
    release u_dut.free_valid;
    release u_dut.free_count;
    check(u_dut.u_free.owned[target], "cell not left owned");
    expected.push_back('{ERR_AUDIT_AGE, target});
    flushes_before = fault_flushes;
    age_report_time = 0;
    while (fault_flushes == flushes_before && ($realtime - taken_at) / CLOCK_PERIOD < 3 * unit_cycles + sweep_limit) begin
      step_cycle();
    end
    age_cycles = int'((age_report_time - taken_at) / CLOCK_PERIOD);
    if (age_report_time == 0) $display("  residency: cell %0d not reported", target);
    else
      $display("  residency: cell %0d reported %0d cycles after its packet was taken (unit %0d cycles)",
               target, age_cycles, unit_cycles);
    check(expected.size() == 0, "AUDIT_AGE not reported");
    check(age_report_time != 0, "no AUDIT_AGE event seen");
    check_flush_event(flush_event_is(ERR_AUDIT_AGE, target), "residency");
    check(age_report_time == 0 || age_cycles > unit_cycles, "reported before the limit");
    check(age_cycles <= 2 * unit_cycles + sweep_limit, "reported later than two units and a sweep");
    expected.delete();
    residency = RESIDENCY_W'(DEF_RESIDENCY);
    default_knobs();
    drain();
    end_test();
  endtask

  // DIRECTED: DISCARDS BESIDE A READ STREAM
  // Reads start first, and a discard of a timed-out head takes the reader only when no read
  // waits. The worst case puts one discard of a whole packet in front of every read start.
  task automatic dequeue_one(input int queue);
    packet p;
    while (!head_valid[queue]) step_cycle();
    @(negedge clk);
    cycle_count++;
    observe();
    enq_valid = 1'b0;
    wr_valid = 1'b0;
    wr_end = 1'b0;
    rd_start = 1'b0;
    rd_discard = 1'b0;
    deq_valid = 1'b1;
    deq_q = QW'(queue);
    #1;
    p = model.dequeue(queue);
    p.handle = int'(deq_cell);
    p.handle_known = 1'b1;
    @(negedge clk);
    cycle_count++;
    deq_valid = 1'b0;
  endtask

  task automatic discard_share_test(input int read_len);
    int packets;
    int start;
    int cycles;
    int words;
    begin_test($sformatf("reads of %0d words with a discard of 8 cells before each", read_len));
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    discard_rate = 0;
    bad_rate = 0;
    dequeue_rate = 0;
    start_hold = 1'b1;
    packets = 6;
    fill_queue(0, packets, read_len);
    fill_queue(1, packets, MAX_PLEN);
    for (int n = 0; n < packets; n++) begin
      dequeue_one(1);
      dequeue_one(0);
    end
    discard_queue = 1;
    ready_rate = 100;
    start_rate = 100;
    handshake_count = 0;
    start = cycle_count;
    start_hold = 1'b0;
    while (model.waiting.size() != 0 || model.reading.size() != 0) step_cycle();
    cycles = cycle_count - start;
    words = packets * read_len;
    $display("  %0d-word reads behind 8-cell discards: %0d rows (%0d words) in %0d cycles, %0d words per 100 cycles",
             read_len, handshake_count, words, cycles, 100 * words / cycles);
    check(handshake_count == packets * ((read_len + 1) / 2), "rows missing");
    if (read_len == MAX_PLEN) check(words >= cycles, "reader below one word per cycle");
    discard_queue = -1;
    drain();
    end_test();
  endtask

  // RANDOM TRAFFIC
  task automatic random_test(input int cycles, input int resets);
    int reset_at[$];
    begin_test(resets > 0 ? "random traffic with flushes" : "random traffic");
    default_knobs();
    foreach (observed_errors[i]) observed_errors[i] = 0;
    cut_through_reads = 0;
    aborted_reads = 0;
    discards = 0;
    flushes = 0;
    fault_flushes = 0;
    pop_and_push = 0;
    discard_and_pop = 0;
    rewritten_flips = 0;
    for (int i = 0; i < resets; i++) reset_at.push_back(1000 + $urandom % (cycles - 2000));
    for (int c = 0; c < cycles; c++) begin
      if (c % 3000 == 0) begin
        enqueue_rate = 10 + $urandom % 60;
        dequeue_rate = 10 + $urandom % 60;
        ready_rate   = 30 + $urandom % 71;
      end
      foreach (reset_at[i]) begin
        if (reset_at[i] == c) begin
          srst = 1'b1;
          repeat (1 + $urandom % 3) @(negedge clk);
          srst = 1'b0;
          flushes++;
          flush_model();
          wait_ready(1'b1);
        end
      end
      step_cycle();
    end
    drain();
    $display("  errors seen: data %0d/%0d desc %0d/%0d ptr %0d/%0d (single/double)",
             observed_errors[int'(ERR_DATA_SBE)], observed_errors[int'(ERR_DATA_DBE)],
             observed_errors[int'(ERR_DESC_SBE)], observed_errors[int'(ERR_DESC_DBE)],
             observed_errors[int'(ERR_PTR_SBE)], observed_errors[int'(ERR_PTR_DBE)]);
    $display("  cut-through reads %0d, aborted packets read %0d, discards %0d, flushes %0d and %0d after faults",
             cut_through_reads, aborted_reads, discards, flushes, fault_flushes);
    $display("  cycles with a pop and a push %0d, with a discard step and a pop %0d",
             pop_and_push, discard_and_pop);
    $display("  link flips overwritten by a scrub write-back %0d", rewritten_flips);
    check(cut_through_reads > 0 && aborted_reads > 0 && discards > 0 && flushes == resets &&
              pop_and_push > 0 && discard_and_pop > 0, "traffic missed a case");
    end_test();
  endtask

  // DIRECTED: ENQUEUE BESIDE THE LAST FETCH
  // A queue holds three one-cell packets, so both header slots are loaded and one packet waits.
  // A dequeue frees a slot, and a new packet is enqueued to the same queue some cycles later.
  // With no gap the enqueue falls in the cycle that fetches the waiting packet, and the new
  // packet must still be the next one fetched. Every head is compared with the model.
  task automatic fetch_enqueue_test();
    int together;
    begin_test("enqueue in the cycle that fetches the last waiting packet");
    default_knobs();
    inject_rate = 0;
    abort_rate = 0;
    discard_rate = 0;
    bad_rate = 0;
    start_rate = 100;
    ready_rate = 100;
    together = 0;
    for (int gap = 0; gap < 4; gap++) begin
      for (int round = 0; round < 2; round++) begin
        dequeue_rate = 0;
        fill_queue(0, 3, 1);
        repeat (4) step_cycle();

        dequeue_rate = 100;
        step_cycle();
        dequeue_rate = 0;
        repeat (gap) step_cycle();

        enqueue_hold = 1'b0;
        enqueue_rate = 100;
        step_cycle();
        if (u_dut.u_queue.fetch_grant[0] && u_dut.u_queue.unloaded[0] == cell_cnt_t'(1) &&
            enq_valid && enq_q == '0) begin
          together++;
        end
        enqueue_hold = 1'b1;
        while (!writing.ended) step_cycle();

        dequeue_rate = 100;
        drain();
      end
    end
    check(together > 0, "no enqueue in a cycle that fetched the last waiting packet");
    default_knobs();
    end_test();
  endtask

  // DIRECTED: LOST CELL ADDRESS
  // A free-list entry is rewritten to name another free cell, so one cell is neither free nor
  // owned, and the sweep must report AUDIT_LOST with that cell. The event leaves a cycle after
  // the fault. The cycle body above flushes in the fault cycle itself, which resets the event
  // away, so this test runs its own cycles with the inputs idle and flushes in the cycle after
  // the fault, as the parent does.
  task automatic check_lost_event(input int lost);
    check(err.code == ERR_AUDIT_LOST && int'(err.addr) == lost, $sformatf(
          "event %s at %h, expected AUDIT_LOST at %h", err.code.name(), err.addr, lost));
  endtask

  task automatic lost_address_test();
    int slot;
    int lost;
    int waited;
    bit seen;
    bit flushed;
    begin_test("lost cell reported with its address");
    default_knobs();
    inject_rate = 0;
    enqueue_hold = 1'b1;
    start_hold = 1'b1;
    repeat (8) step_cycle();
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      enq_valid = 1'b0;
      wr_valid = 1'b0;
      wr_end = 1'b0;
      deq_valid = 1'b0;
      rd_start = 1'b0;
      rd_discard = 1'b0;
      rd_ready = 1'b0;
      slot = list_slot(8 + 5 * round);
      lost = int'(list_entry(slot)) % CELLS;
      rewrite_entry(0, slot, list_entry(slot), (lost + 1) % CELLS);

      seen = 1'b0;
      flushed = 1'b0;
      waited = 0;
      while (!flushed && waited < sweep_limit) begin
        @(negedge clk);
        waited++;
        if (err.valid === 1'b1) begin
          check_lost_event(lost);
          seen = 1'b1;
        end
        if (fault === 1'b1) begin
          @(negedge clk);
          if (err.valid === 1'b1) begin
            check_lost_event(lost);
            seen = 1'b1;
          end
          srst = 1'b1;
          @(negedge clk);
          srst = 1'b0;
          flushed = 1'b1;
        end
      end
      check(flushed, $sformatf("no fault within %0d cycles for lost cell %0d", sweep_limit, lost));
      check(seen, $sformatf("no error event for lost cell %0d", lost));
      flush_model();
      wait_ready(1'b0);
    end
    default_knobs();
    end_test();
  endtask

  string only;

  initial begin
    passed = 0;
    failed = 0;
    done = 1'b0;
    model = new(CELLS, NQ);
    rst_n = 1'b0;
    srst = 1'b0;
    enq_valid = 1'b0;
    wr_valid = 1'b0;
    wr_end = 1'b0;
    deq_valid = 1'b0;
    rd_start = 1'b0;
    rd_ready = 1'b0;
    rd_discard = 1'b0;
    wr_bad = 1'b0;
    cycle_count = 0;
    read_row = 0;
    faults = 0;
    flush_due = 1'b0;
    residency = RESIDENCY_W'(DEF_RESIDENCY);
    push_logging = 1'b0;
    event_logging = 1'b0;
    leaked_cells = 0;
    releases_checked = 0;
    discard_queue = -1;
    sweep_limit = 4 * CELLS + 64;
    scrub_limit = 6 * CELLS + 64;
    default_knobs();
    #1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    begin_test("reset and rebuild");
    wait_ready(1'b0);
    end_test();

    // +only=NAME runs one group of directed tests after the reset
    if (!$value$plusargs("only=%s", only)) only = "";
    if (only == "") begin
      latency_test();
      discard_time_test();
      c1_test();
      c4_test();
      audit_test();
      data_scrub_test();
      data_scrub_race_test();
      data_scrub_rate_test();
      read_rate_test();
      dequeue_rate_test();
    end
    if (only == "sweep") sweep_after_prefetch_test();
    if (only == "refill") fetch_enqueue_test();
    if (only == "lost") lost_address_test();
    if (only inside {"", "chain"}) chain_test();
    if (only inside {"", "tag"}) tag_test();
    if (only inside {"", "residency"}) residency_test();
    if (only inside {"", "discard"}) begin
      discard_share_test(MAX_PLEN);
      discard_share_test(1);
    end
    if (only == "") begin
      random_test(RANDOM_CYCLES, 0);
      random_test(RANDOM_CYCLES / 2, 3);
    end
    $display("  release queues: %0d cells checked [%0d cells, %0d queues]", releases_checked,
             CELLS, NQ);
    done = 1'b1;
  end

endmodule
