// Cover points of the link layer and its flow control.
module pc_ltx_cover (
    input logic clk,
    input logic srst,
    input logic null_after_start,
    input logic replay_nak,
    input logic replay_timeout,
    input logic retrain_request
);

  c_ltx_null_after_start :
  cover property (@(posedge clk) disable iff (srst) null_after_start);
  c_ltx_replay_nak :
  cover property (@(posedge clk) disable iff (srst) replay_nak);
  c_ltx_replay_timeout :
  cover property (@(posedge clk) disable iff (srst) replay_timeout);
  c_ltx_retrain_request :
  cover property (@(posedge clk) disable iff (srst) retrain_request);

endmodule

module pc_fc_cover (
    input logic clk,
    input logic srst,
    input logic up_resume,
    input logic up_restart
);

  c_fc_link_resume :
  cover property (@(posedge clk) disable iff (srst) up_resume);
  c_fc_link_restart :
  cover property (@(posedge clk) disable iff (srst) up_restart);

endmodule

bind pc_ltx pc_ltx_cover u_cover (
    .clk             (clk),
    .srst            (srst),
    .null_after_start(end_null),
    .replay_nak      (nak_apply && replay_due),
    .replay_timeout  (ack_timeout),
    .retrain_request (retrain_req)
);

bind pc_fc pc_fc_cover u_cover (
    .clk       (clk),
    .srst      (srst),
    .up_resume (go_up && up_resume),
    .up_restart(up_restart)
);
