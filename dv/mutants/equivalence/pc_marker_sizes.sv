// The marker unit with the parameters of the output and the input queues, side by side.
module pc_marker_sizes
  import pc_pkg::*;
(
    input  logic               clk,
    input  logic               rst,
    input  logic               enq_valid,
    input  logic    [     3:0] enq_q,
    input  logic               cancel_valid,
    input  logic    [     3:0] cancel_q,
    input  logic    [     9:0] cancel_behind,
    input  logic               deq_valid,
    input  logic    [     3:0] deq_q,
    input  logic               drop_valid,
    input  logic    [     3:0] drop_q,
    input  logic               drop_all,
    input  logic               alloc_valid,
    input  logic    [     1:0] alloc_index,
    input  logic    [     3:0] alloc_parent,
    input  logic    [     3:0] base_parent,
    input  logic    [NSAQ-1:0] entry_live,
    input  prefix_t [NSAQ-1:0] entry,
    output logic    [NSAQ-1:0] output_blocked,
    output logic    [NSAQ-1:0] input_blocked
);

  pc_marker #(
      .NQ          (NOQ),
      .SAQ_BASE    (1),
      .COUNT_W     (8),
      .TAG_DELAY   (2),
      .HOLD_REACHED(1'b0)
  ) u_output (
      .clk          (clk),
      .rst          (rst),
      .enq_valid    (enq_valid),
      .enq_q        (enq_q[2:0]),
      .cancel_valid (cancel_valid),
      .cancel_q     (cancel_q[2:0]),
      .cancel_behind(cancel_behind[7:0]),
      .deq_valid    (deq_valid),
      .deq_q        (deq_q[2:0]),
      .drop_valid   (drop_valid),
      .drop_q       (drop_q[2:0]),
      .drop_all     (drop_all),
      .alloc_valid  (alloc_valid),
      .alloc_index  (alloc_index),
      .alloc_parent (alloc_parent[2:0]),
      .base_parent  (base_parent[2:0]),
      .entry_live   (entry_live),
      .entry        (entry),
      .blocked      (output_blocked)
  );

  pc_marker #(
      .NQ       (NIQ),
      .SAQ_BASE (IQ_SAQ_BASE),
      .COUNT_W  (10),
      .TAG_DELAY(0)
  ) u_input (
      .clk          (clk),
      .rst          (rst),
      .enq_valid    (enq_valid),
      .enq_q        (enq_q),
      .cancel_valid (cancel_valid),
      .cancel_q     (cancel_q),
      .cancel_behind(cancel_behind),
      .deq_valid    (deq_valid),
      .deq_q        (deq_q),
      .drop_valid   (drop_valid),
      .drop_q       (drop_q),
      .drop_all     (drop_all),
      .alloc_valid  (alloc_valid),
      .alloc_index  (alloc_index),
      .alloc_parent (alloc_parent),
      .base_parent  (base_parent),
      .entry_live   (entry_live),
      .entry        (entry),
      .blocked      (input_blocked)
  );

endmodule
