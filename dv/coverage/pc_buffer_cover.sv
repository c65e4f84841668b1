// Cover points of the allocator, the CAMs and the cell buffers.
module pc_alloc_cover (
    input logic clk,
    input logic rst_n,
    input logic parked,
    input logic grant_discard
);

  c_alloc_parked :
  cover property (@(posedge clk) disable iff (!rst_n) parked);
  c_alloc_grant_discard :
  cover property (@(posedge clk) disable iff (!rst_n) grant_discard);

endmodule

module pc_cam_cover (
    input logic clk,
    input logic rst_n,
    input logic repair,
    input logic lost
);

  c_cam_repair :
  cover property (@(posedge clk) disable iff (!rst_n) repair);
  c_cam_lost :
  cover property (@(posedge clk) disable iff (!rst_n) lost);

endmodule

module pc_cbuf_cover (
    input logic clk,
    input logic rst_n,
    input logic fault,
    input logic free_link,
    input logic free_list_empty
);

  c_cbuf_fault :
  cover property (@(posedge clk) disable iff (!rst_n) fault);
  c_cbuf_free_link :
  cover property (@(posedge clk) disable iff (!rst_n) free_link);
  c_cbuf_free_list_empty :
  cover property (@(posedge clk) disable iff (!rst_n) free_list_empty);

endmodule

bind pc_alloc_input pc_alloc_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .parked       (|parked),
    .grant_discard(grant_discard)
);

bind pc_cam pc_cam_cover u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .repair(repair_valid),
    .lost  (lost_valid)
);

bind pc_cbuf pc_cbuf_cover u_cover (
    .clk            (clk),
    .rst_n          (reset_n),
    .fault          (fault),
    .free_link      (err.valid && err.code == ERR_FREE_LINK),
    .free_list_empty(ready && list_count == '0)
);
