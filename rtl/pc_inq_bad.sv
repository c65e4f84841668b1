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
  index_t  [    NIQ-1:0] waiting;  // enqueued minus dequeued
  logic    [    NIQ-1:0] waiting_one;
  logic    [    NIQ-1:0] waiting_two;
  record_t [ENTRIES-1:0] record;
  record_t [ENTRIES-1:0] record_next;
  logic    [ENTRIES-1:0] record_head;  // the record names the head of its queue
  logic    [ENTRIES-1:0] record_second;  // the record names the packet behind the head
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
      deq_index_next[q] = flush ? '0 : (deq_onehot[q] ? deq_index[q] + index_t'(1) : deq_index[q]);
    end
  end

  always_ff @(posedge clk) begin
    deq_index <= deq_index_next;
    for (int q = 0; q < NIQ; q++) begin
      if (flush) enq_index[q] <= '0;
      else if (enq_valid && enq_q == iq_t'(q)) enq_index[q] <= enq_index[q] + index_t'(1);
    end
  end

  // The dequeue comes late with a grant, so it only selects between two counts.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NIQ; q++) begin
      index_t waiting_enq;
      waiting_enq = waiting[q] + index_t'(enq_valid && enq_q == iq_t'(q));
      if (flush) waiting[q] <= '0;
      else if (deq_onehot[q]) waiting[q] <= waiting_enq - index_t'(1);
      else waiting[q] <= waiting_enq;
    end
  end

  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      waiting_one[q] = waiting[q] == index_t'(1);
      waiting_two[q] = waiting[q] == index_t'(2);
    end
  end

  // HEAD LOOKUP
  // The heads are matched from registers alone. The dequeue, which comes late with a grant,
  // only selects the record to clear.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic   known_q;
      index_t head_index;
      known_q = 1'b0;
      head_index = '0;
      for (int q = 0; q < NIQ; q++) begin
        if (record[i].q == iq_t'(q)) begin
          known_q = 1'b1;
          head_index = deq_index[q];
        end
      end
      record_head[i]   = record[i].valid && known_q && record[i].index == head_index;
      record_second[i] = record[i].valid && known_q && record[i].index == head_index + index_t'(1);
      record_match[i]  = 1'b0;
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
    logic   end_deq;
    logic   end_none;
    logic   end_one;
    end_enq  = '0;
    end_deq  = 1'b0;
    end_none = 1'b1;
    end_one  = 1'b0;
    for (int q = 0; q < NIQ; q++) begin
      if (end_q == iq_t'(q)) begin
        end_enq  = enq_index[q];
        end_deq  = deq_onehot[q];
        end_none = waiting[q] == '0;
        end_one  = waiting_one[q];
      end
    end
    end_index  = end_enq - index_t'(1);
    end_queued = end_valid && end_bad && (end_deq ? !end_one : !end_none);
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

  // The queue and number are written into the free record whether or not the packet stays
  // queued, because only the valid bit, which waits for the dequeue, tells. A record that is
  // not valid is never read.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      record_next[i] = record[i];
      if (end_valid && end_bad && slot[i]) begin
        record_next[i].q = end_q;
        record_next[i].index = end_index;
      end
      if (flush) begin
        record_next[i].valid = 1'b0;
      end else if (end_queued && slot[i]) begin
        record_next[i].valid = 1'b1;
      end else if (record_match[i]) begin
        record_next[i].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) record <= record_next;

  // BAD HEADS
  // The bad-head flags of the next cycle are registered, so the eligibility of a head starts
  // from a flop. A record names the next head if it names the head and its queue is not
  // dequeued, or the packet behind the head and it is. The packet that ends now is the newest
  // of its queue, so it is the next head if exactly one packet waits after the dequeue. Every
  // term but the dequeue is formed from registers, and the dequeue, which comes late with a
  // grant, only selects.
  logic [NIQ-1:0] head_bad_next;
  logic end_recorded;
  logic [NIQ-1:0] end_onehot;

  assign end_recorded = end_valid && end_bad && slot_found;

  always_comb begin
    for (int q = 0; q < NIQ; q++) end_onehot[q] = end_q == iq_t'(q);
    head_bad_next = '0;
    for (int q = 0; q < NIQ; q++) begin
      if (end_recorded && end_onehot[q] && (deq_onehot[q] ? waiting_two[q] : waiting_one[q])) begin
        head_bad_next[q] = 1'b1;
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if (record[i].q == iq_t'(q) && (deq_onehot[q] ? record_second[i] : record_head[i])) begin
          head_bad_next[q] = 1'b1;
        end
      end
    end
    if (flush) head_bad_next = '0;
  end

  always_ff @(posedge clk) head_bad <= head_bad_next;

endmodule
