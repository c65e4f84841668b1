// Records of queued input packets whose trailer arrived bad.
module pc_inq_bad
  import pc_pkg::*;
#(
    parameter int ENTRIES = 8
) (
    input logic clk,
    input logic flush,

    input logic enq_valid,
    input iq_t  enq_q,
    input logic deq_valid,
    input iq_t  deq_q,
    input logic end_valid,  // trailer of the packet committed last
    input logic end_bad,
    input iq_t  end_q,

    output logic [NIQ-1:0] head_bad
);

  localparam int INDEX_W = CELL_CNT_W;  // a queue holds at most IN_CELLS packets

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic   valid;
    iq_t    q;
    index_t index;
  } record_t;

  index_t  [    NIQ-1:0] enq_index;
  index_t  [    NIQ-1:0] deq_index;
  index_t  [    NIQ-1:0] deq_index_next;
  record_t [ENTRIES-1:0] record;
  record_t [ENTRIES-1:0] record_next;
  logic    [ENTRIES-1:0] record_head;  // the record names the head of its queue
  logic    [ENTRIES-1:0] record_match;
  logic    [    NIQ-1:0] deq_onehot;
  logic                  end_queued;
  index_t                end_index;
  logic                  slot_found;
  logic    [ENTRIES-1:0] slot;

  // PACKET NUMBERS
  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      deq_onehot[q] = deq_valid && deq_q == iq_t'(q);
      deq_index_next[q] = flush ? '0 : deq_index[q] + index_t'(deq_onehot[q]);
    end
  end

  always_ff @(posedge clk) begin
    deq_index <= deq_index_next;
    for (int q = 0; q < NIQ; q++) begin
      if (flush) enq_index[q] <= '0;
      else if (enq_valid && enq_q == iq_t'(q)) enq_index[q] <= enq_index[q] + index_t'(1);
    end
  end

  // HEAD LOOKUP
  // The heads are matched from registers alone. The dequeue, which comes late with a grant,
  // only selects the record to clear.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      record_head[i]  = 1'b0;
      record_match[i] = 1'b0;
      for (int q = 0; q < NIQ; q++) begin
        if (record[i].valid && record[i].q == iq_t'(q) && record[i].index == deq_index[q]) begin
          record_head[i] = 1'b1;
        end
      end
      for (int q = 0; q < NIQ; q++) begin
        if (record[i].q == iq_t'(q)) record_match[i] = record_head[i] && deq_onehot[q];
      end
    end
  end

  // NEW RECORD
  // The packet that ends is the newest of its queue. It is recorded only while it is still
  // queued after this cycle, because a grant in the same cycle takes it with its bad trailer.
  // With every record in use it is not recorded, and the output drops or nullifies it.
  // Both outcomes are formed from the packet numbers, and a dequeue of the same queue selects.
  always_comb begin
    index_t end_enq;
    index_t end_waiting;
    logic   end_deq;
    end_enq = '0;
    end_waiting = '0;
    end_deq = 1'b0;
    for (int q = 0; q < NIQ; q++) begin
      if (end_q == iq_t'(q)) begin
        end_enq = enq_index[q];
        end_waiting = enq_index[q] - deq_index[q];
        end_deq = deq_onehot[q];
      end
    end
    end_index  = end_enq - index_t'(1);
    end_queued = end_valid && end_bad
        && (end_deq ? end_waiting != index_t'(1) : end_waiting != '0);
  end

  always_comb begin
    slot_found = 1'b0;
    slot = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (!record[i].valid && !slot_found) begin
        slot_found = 1'b1;
        slot[i] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      record_next[i] = record[i];
      if (flush) begin
        record_next[i].valid = 1'b0;
      end else if (end_queued && slot[i]) begin
        record_next[i] = '{valid: 1'b1, q: end_q, index: end_index};
      end else if (record_match[i]) begin
        record_next[i].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) record <= record_next;

  // BAD HEADS
  // The bad-head flags are formed from the next records and packet numbers and registered, so
  // the eligibility of a head starts from a flop.
  logic [NIQ-1:0] head_bad_next;

  always_comb begin
    head_bad_next = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int q = 0; q < NIQ; q++) begin
        if (record_next[i].valid && record_next[i].q == iq_t'(q)
            && record_next[i].index == deq_index_next[q]) begin
          head_bad_next[q] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) head_bad <= head_bad_next;

endmodule
