// Cover points of the input queues.
module pc_inq_cover (
    input logic clk,
    input logic flush,
    input logic alloc_detect,
    input logic alloc_notify,
    input logic alloc_nested,
    input logic alloc_commit,
    input logic alloc_refused,
    input logic release_entry,
    input logic release_vs_packet,
    input logic release_vs_xoff,
    input logic xoff_resend_header,
    input logic iso_off_live
);

  // ALLOCATION
  c_in_alloc_detect :
  cover property (@(posedge clk) disable iff (flush) alloc_detect);
  c_in_alloc_notify :
  cover property (@(posedge clk) disable iff (flush) alloc_notify);
  c_in_alloc_nested :
  cover property (@(posedge clk) disable iff (flush) alloc_nested);
  c_in_alloc_commit_cycle :
  cover property (@(posedge clk) disable iff (flush) alloc_commit);
  c_in_alloc_refused :
  cover property (@(posedge clk) disable iff (flush) alloc_refused);

  // RELEASE
  c_in_release :
  cover property (@(posedge clk) disable iff (flush) release_entry);
  c_in_release_vs_packet :
  cover property (@(posedge clk) disable iff (flush) release_vs_packet);
  c_in_release_vs_xoff :
  cover property (@(posedge clk) disable iff (flush) release_vs_xoff);

  // LINK XOFF AND ISOLATION ENABLE
  c_in_xoff_resend_header :
  cover property (@(posedge clk) disable iff (flush) xoff_resend_header);
  c_in_iso_off_live :
  cover property (@(posedge clk) disable iff (flush) iso_off_live);

endmodule

module pc_inq_head_cover (
    input logic clk,
    input logic flush,
    input logic timeout_busy,
    input logic fence_busy,
    input logic timeout_discard
);

  c_in_timeout_waits_request :
  cover property (@(posedge clk) disable iff (flush) timeout_busy);
  c_in_fence_waits_request :
  cover property (@(posedge clk) disable iff (flush) fence_busy);
  c_in_timeout_discard :
  cover property (@(posedge clk) disable iff (flush) timeout_discard);

endmodule

module pc_inq_reset_cover (
    input logic clk,
    input logic reset_markers
);

  c_in_port_reset_markers :
  cover property (@(posedge clk) reset_markers);

endmodule

// The release terms repeat the design's own condition without the term under test, so each
// point shows the entry would have gone in that cycle.
bind pc_inq_iso pc_inq_cover u_cover (
    .clk(clk),
    .flush(flush),
    .alloc_detect(allocate && !alloc_from_notify),
    .alloc_notify(allocate && alloc_from_notify),
    .alloc_nested(allocate && |(parent_onehot & ~saq_empty)),
    .alloc_commit(allocate && enq_valid && enq_q == parent_q),
    .alloc_refused(alloc_refused),
    .release_entry(cam_free_valid),
    .release_vs_packet (|(cam_valid & saq_empty & ~blocked & ~xoff & ~link_xoff & ~xon_owed
        & ~xoff_owed & (commit_hit | lookup_hold))),
    .release_vs_xoff   (notify_valid && !notify_xon && |(cam_valid & saq_empty & ~blocked
        & ~xoff & ~link_xoff & ~xon_owed & ~xoff_owed & notify_exact)),
    .xoff_resend_header(|(resend & commit_hit)),
    .iso_off_live(!iso_en && |cam_valid)
);

bind pc_inq_head pc_inq_head_cover u_cover (
    .clk            (clk),
    .flush          (flush),
    .timeout_busy   (|(expired & head_present & head_busy)),
    .fence_busy     (|(head_fenced & head_present & head_busy)),
    .timeout_discard(discard_valid && discard_timeout)
);

bind pc_inq pc_inq_reset_cover u_reset_cover (
    .clk          (clk),
    .reset_markers(rst_n_q && |cfg.port_rst && |u_iso.blocked)
);
