// Ordering markers of the isolation queues at one end of a port.
module pc_marker
  import pc_pkg::*;
#(
    parameter  int NQ           = NIQ,          // queues counted
    parameter  int SAQ_BASE     = IQ_SAQ_BASE,  // queue number of entry 0
    parameter  int COUNT_W      = 10,           // packets per queue, modulo
    parameter  int TAG_DELAY    = 0,            // cycles from allocation to tag, at most 2
    parameter  bit HOLD_REACHED = 1'b1,         // a met tag stays met until the parent unblocks
    localparam int QW           = $clog2(NQ),
    localparam int IW           = $clog2(NSAQ)
) (
    input logic clk,
    input logic rst,

    // QUEUE EVENTS
    input logic               enq_valid,
    input logic [     QW-1:0] enq_q,
    input logic               cancel_valid,   // an earlier enqueue is taken back
    input logic [     QW-1:0] cancel_q,
    input logic [COUNT_W-1:0] cancel_behind,  // later enqueues to its queue not yet arrived
    input logic               deq_valid,
    input logic [     QW-1:0] deq_q,
    input logic               drop_valid,
    input logic [     QW-1:0] drop_q,
    input logic               drop_all,       // every queued packet leaves

    // ALLOCATION
    // The parent is the queue that the lookup gives for the new prefix without the new entry.
    // Below a delay of two it comes in on alloc_parent. With a delay of two it is found here
    // from the entries, and alloc_parent is not read. The entry being allocated must then show
    // its new prefix on entry in the allocation cycle.
    input logic               alloc_valid,
    input logic    [  IW-1:0] alloc_index,
    input logic    [  QW-1:0] alloc_parent,
    input logic    [  QW-1:0] base_parent,   // queue of the prefix when no entry is shorter
    input logic    [NSAQ-1:0] entry_live,
    input prefix_t [NSAQ-1:0] entry,

    output logic [NSAQ-1:0] blocked
);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [QW-1:0] queue_t;

  // Counts per queue
  count_t enq_count[NQ];
  count_t deq_count[NQ];
  count_t enq_next[NQ];

  // Marker table
  queue_t mark_parent[NSAQ];
  count_t mark_tag[NSAQ];
  logic [NSAQ-1:0] mark_blocked;
  logic [NSAQ-1:0] mark_seeking;  // parent still to be found
  logic [NSAQ-1:0] mark_pending;  // tag still to be taken
  logic [NSAQ-1:0] mark_reached;  // parent's dequeue count has met the tag

  // Allocation
  count_t parent_enq_next;
  logic parent_held;
  logic parent_idle;

  // Entries
  logic [NQ-1:0] queue_idle;  // every enqueue, this cycle's included, has been dequeued
  logic [NSAQ-1:0] shorter_q[NSAQ];  // entry j was a live shorter match of entry k
  turns_t [NSAQ-1:0] entry_len_q;
  queue_t [NSAQ-1:0] parent_of;
  count_t [NSAQ-1:0] mark_enq_next;
  count_t [NSAQ-1:0] mark_deq_count;
  logic [NSAQ-1:0] mark_parent_held;
  count_t cancel_enq_count;
  logic [NSAQ-1:0] reached_now;
  logic [NSAQ-1:0] unblock;
  logic [NSAQ-1:0] tag_cancelled;

  assign blocked = mark_blocked | mark_seeking | mark_pending;

  // QUEUE COUNTS
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      enq_next[q] = enq_count[q] + count_t'(enq_valid && enq_q == queue_t'(q))
          - count_t'(cancel_valid && cancel_q == queue_t'(q));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int q = 0; q < NQ; q++) begin
        enq_count[q] <= '0;
        deq_count[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NQ; q++) begin
        enq_count[q] <= enq_next[q];
        if (drop_all) begin
          deq_count[q] <= enq_count[q];
        end else begin
          deq_count[q] <= deq_count[q] + count_t'(deq_valid && deq_q == queue_t'(q))
              + count_t'(drop_valid && drop_q == queue_t'(q));
        end
      end
    end
  end

  // PARENT FROM THE ENTRIES
  // With a delay of two the parent is found in the cycle after allocation, which keeps the
  // allocation decision off this path. The prefix compares of every pair of entries are
  // registered in the allocation cycle, where the new entry already shows its prefix, so the
  // next cycle only picks the longest match among the entries still live. No other entry is
  // written in between. An entry freed in the allocation cycle was empty and past its own
  // marker, so the queue above it serves as well. Equal lengths go to the lower entry.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NSAQ; k++) begin
      entry_len_q[k] <= entry[k].len;
      for (int j = 0; j < NSAQ; j++) begin
        shorter_q[k][j] <= j != k && entry_live[j] && entry[j].len < entry[k].len
            && prefix_match(entry[k].prefix, entry[j]);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      logic [NSAQ-1:0] candidate;
      logic [NSAQ-1:0] longest;
      queue_t pick;
      candidate = shorter_q[k] & entry_live;
      pick = '0;
      for (int j = 0; j < NSAQ; j++) begin
        longest[j] = candidate[j];
        for (int i = 0; i < NSAQ; i++) begin
          if (i != j && candidate[i] && (entry_len_q[i] > entry_len_q[j]
              || (entry_len_q[i] == entry_len_q[j] && i < j))) begin
            longest[j] = 1'b0;
          end
        end
        if (longest[j]) pick |= queue_t'(SAQ_BASE + j);
      end
      parent_of[k] = (TAG_DELAY == 2 && longest != '0) ? pick : base_parent;
    end
  end

  // COUNT SELECTION
  // Queues are picked by comparison, so a number past the last queue reads nothing.
  always_comb begin
    parent_enq_next = '0;
    cancel_enq_count = '0;
    mark_enq_next = '0;
    mark_deq_count = '0;
    for (int q = 0; q < NQ; q++) begin
      if (alloc_parent == queue_t'(q)) begin
        parent_enq_next = enq_next[q];
      end
      if (cancel_q == queue_t'(q)) cancel_enq_count = enq_count[q];
      for (int k = 0; k < NSAQ; k++) begin
        if (mark_parent[k] == queue_t'(q)) begin
          mark_enq_next[k]  = enq_next[q];
          mark_deq_count[k] = deq_count[q];
        end
      end
    end
  end

  // NESTED PARENTS
  // A marker whose parent is an isolation queue also waits for the parent's own marker,
  // because older packets of the new prefix can still sit in the grandparent.
  always_comb begin
    parent_held = 1'b0;
    mark_parent_held = '0;
    for (int j = 0; j < NSAQ; j++) begin
      if (alloc_parent == queue_t'(SAQ_BASE + j)) parent_held = blocked[j];
      for (int k = 0; k < NSAQ; k++) begin
        if (mark_parent[k] == queue_t'(SAQ_BASE + j)) mark_parent_held[k] = blocked[j];
      end
    end
  end

  // TAG REACHED
  // The tag counts as reached up to half the count range past it. A parent head discarded for
  // a fenced output can pass the tag while the parent is blocked, so meeting the tag is also
  // remembered until the parent unblocks. A drop of every packet marks every tag as met.
  // The idle test is made for every queue ahead of the parent choice, which only selects.
  always_comb begin
    parent_idle = 1'b0;
    for (int q = 0; q < NQ; q++) begin
      count_t past_now;
      past_now = deq_count[q] - enq_next[q];
      queue_idle[q] = !past_now[COUNT_W-1];
      if (alloc_parent == queue_t'(q)) parent_idle = queue_idle[q];
    end
    parent_idle = parent_idle && !parent_held;
    for (int k = 0; k < NSAQ; k++) begin
      count_t past_tag;
      past_tag = mark_deq_count[k] - mark_tag[k];
      reached_now[k] = (HOLD_REACHED && mark_reached[k]) || !past_tag[COUNT_W-1];
      unblock[k] = mark_blocked[k] && !mark_seeking[k] && !mark_pending[k] && reached_now[k]
          && !mark_parent_held[k];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mark_blocked <= '0;
      mark_seeking <= '0;
      mark_pending <= '0;
      mark_reached <= '0;
    end else begin
      for (int k = 0; k < NSAQ; k++) begin
        mark_seeking[k] <= alloc_valid && alloc_index == IW'(k) && TAG_DELAY == 2;
        mark_pending[k] <= (alloc_valid && alloc_index == IW'(k) && TAG_DELAY == 1)
            || mark_seeking[k];

        if (alloc_valid && alloc_index == IW'(k)) begin
          mark_blocked[k] <= TAG_DELAY != 0 || !parent_idle;
          mark_reached[k] <= 1'b0;
        end else if (mark_seeking[k] || mark_pending[k]) begin
          mark_blocked[k] <= 1'b1;
        end else if (unblock[k]) begin
          mark_blocked[k] <= 1'b0;
        end else if (mark_blocked[k]) begin
          mark_reached[k] <= reached_now[k] || drop_all;
        end
      end
    end
  end

  // TAGS
  // A late tag lets an enqueue decided on the old entries in the allocation cycle still count
  // ahead of the marker. A cancelled enqueue that a tag counted takes one off the tag. Its place
  // is found from the enqueues to its queue that are still on their way.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      count_t ahead;
      ahead = mark_tag[k] - (cancel_enq_count - cancel_behind);
      tag_cancelled[k] = cancel_valid && mark_parent[k] == cancel_q && !ahead[COUNT_W-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NSAQ; k++) begin
      if (alloc_valid && alloc_index == IW'(k) && TAG_DELAY < 2) begin
        mark_parent[k] <= alloc_parent;
      end else if (mark_seeking[k]) begin
        mark_parent[k] <= parent_of[k];
      end

      if (alloc_valid && alloc_index == IW'(k) && TAG_DELAY == 0) begin
        mark_tag[k] <= parent_enq_next;
      end else if (mark_pending[k]) begin
        mark_tag[k] <= mark_enq_next[k];
      end else if (tag_cancelled[k]) begin
        mark_tag[k] <= mark_tag[k] - count_t'(1);
      end
    end
  end

endmodule
