// Cover points of the output queues.
module pc_outq_cover (
    input logic clk,
    input logic rst,
    input logic xoff_cam_full,
    input logic xoff_no_entry,
    input logic alloc_entry,
    input logic alloc_nested,
    input logic release_entry,
    input logic release_vs_grant,
    input logic release_vs_xoff,
    input logic xoff_aged
);

  // LINK XOFF AND ALLOCATION
  c_out_xoff_cam_full :
  cover property (@(posedge clk) disable iff (rst) xoff_cam_full);
  c_out_xoff_no_entry :
  cover property (@(posedge clk) disable iff (rst) xoff_no_entry);
  c_out_alloc :
  cover property (@(posedge clk) disable iff (rst) alloc_entry);
  c_out_alloc_nested :
  cover property (@(posedge clk) disable iff (rst) alloc_nested);
  c_out_xoff_aged :
  cover property (@(posedge clk) disable iff (rst) xoff_aged);

  // RELEASE
  c_out_release :
  cover property (@(posedge clk) disable iff (rst) release_entry);
  c_out_release_vs_grant :
  cover property (@(posedge clk) disable iff (rst) release_vs_grant);
  c_out_release_vs_xoff :
  cover property (@(posedge clk) disable iff (rst) release_vs_xoff);

endmodule

bind pc_outq_iso pc_outq_cover u_cover (
    .clk(clk),
    .rst(rst),
    .xoff_cam_full(xoff_event && event_len_ok && !cam_hit && !ovf_hit && &cam_valid),
    .xoff_no_entry(ovf_none),
    .alloc_entry(allocate),
    .alloc_nested(|(u_marker.mark_seeking & {
        u_marker.parent_of[3] != '0,
        u_marker.parent_of[2] != '0,
        u_marker.parent_of[1] != '0,
        u_marker.parent_of[0] != '0
    })),
    .release_entry(cam_free_valid),
    .release_vs_grant(grant_valid && grant_q != '0 && release_ok[grant_q-1] && !release_wait),
    .release_vs_xoff (xoff_event && |(cam_valid & ~xoff & ~marker_blocked & queue_empty[NSAQ:1]
        & ~notify_busy & cam_exact)),
    .xoff_aged       (refresh_tick && (xoff[0] && xoff_age[0] == 2'd2
        || xoff[1] && xoff_age[1] == 2'd2 || xoff[2] && xoff_age[2] == 2'd2
        || xoff[3] && xoff_age[3] == 2'd2))
);
