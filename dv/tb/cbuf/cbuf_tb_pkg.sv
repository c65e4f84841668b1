// Reference model of the cell buffer for its unit testbench.
package cbuf_tb_pkg;
  import pc_pkg::*;

  class packet;
    int id;
    int queue;
    header_t hdr;
    int cells;
    int total_rows;
    logic [ROW_W-1:0] rows[$];  // rows written, in order
    bit ended;
    bit bad_in;
    logic [CRC32_W-1:0] crc;
    bit poisoned;  // an uncorrectable error was injected into a written row or its trailer
    int first_cell;  // taken at enqueue, used only to aim fault injection
    int handle;  // deq_cell
    bit handle_known;
    int damaged_row = -1;  // holds an uncorrectable error

    function bit aborted();
      return ended && rows.size() < total_rows;
    endfunction

    function bit expect_bad();
      return bad_in || aborted() || poisoned;
    endfunction
  endclass

  typedef struct {
    err_e code;
    int   addr;
  } expected_error_t;

  class cbuf_model;
    int cells;
    int nq;
    packet queues[][$];
    packet waiting[$];  // dequeued, not started
    packet reading[$];  // started, rows still due at the output
    packet discarding[$];  // discard started, cells not yet known free
    int next_id;

    function new(int cells, int nq);
      this.cells = cells;
      this.nq = nq;
      queues = new[nq];
      next_id = 0;
    endfunction

    function void flush();
      foreach (queues[q]) queues[q].delete();
      waiting.delete();
      reading.delete();
      discarding.delete();
    endfunction

    function int queued_cells(int q);
      int sum = 0;
      for (int i = 0; i < queues[q].size(); i++) sum += queues[q][i].cells;
      return sum;
    endfunction

    function int all_queued_cells();
      int sum = 0;
      for (int q = 0; q < nq; q++) sum += queued_cells(q);
      return sum;
    endfunction

    function int waiting_cells();
      int sum = 0;
      foreach (waiting[i]) sum += waiting[i].cells;
      return sum;
    endfunction

    function int active_cells();
      int sum = 0;
      foreach (reading[i]) sum += reading[i].cells;
      foreach (discarding[i]) sum += discarding[i].cells;
      return sum;
    endfunction

    // Free cells when every started packet still holds all of its cells
    function int free_low();
      return cells - all_queued_cells() - waiting_cells() - active_cells();
    endfunction

    function int free_high();
      return cells - all_queued_cells() - waiting_cells();
    endfunction

    function packet enqueue(int q, header_t hdr);
      packet p = new();
      p.id = next_id++;
      p.queue = q;
      p.hdr = hdr;
      p.cells = int'(cells_of(hdr.len));
      p.total_rows = (int'(hdr.len) + 1) / 2;
      queues[q].push_back(p);
      return p;
    endfunction

    function packet dequeue(int q);
      packet p = queues[q].pop_front();
      waiting.push_back(p);
      return p;
    endfunction

    // Rows never written and rows with an uncorrectable error have no defined data.
    function bit row_defined(packet p, int r);
      return r < p.rows.size() && r != p.damaged_row;
    endfunction

    function logic [ROW_W-1:0] expected_row(packet p, int r);
      return row_defined(p, r) ? p.rows[r] : '0;
    endfunction

    function logic [ROW_WORDS-1:0] expected_wmask(packet p, int r);
      if (r == p.total_rows - 1 && p.hdr.len[0]) return 2'b01;
      return 2'b11;
    endfunction
  endclass

endpackage
