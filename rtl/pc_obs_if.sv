// Queue, CAM and marker state of one port, for the testbench monitors.
interface pc_obs_if;
  import pc_pkg::*;

  // INPUT EVENTS
  logic in_commit;  // a header committed to in_commit_q
  iq_t in_commit_q;
  route_t in_commit_route;  // as received, the input CAM key
  logic [FSEQ_W-1:0] in_commit_fseq;
  plen_t in_commit_len;
  logic in_refuse;  // a header refused at its commit stage
  logic in_drop;  // a committed packet dropped without transfer
  iq_t in_drop_q;
  route_t in_drop_route;  // as received
  logic [FSEQ_W-1:0] in_drop_fseq;

  // INPUT STATE, flop outputs
  logic [NSAQ-1:0] in_valid;
  prefix_t [NSAQ-1:0] in_prefix;
  logic [NSAQ-1:0] in_blocked;
  logic [NSAQ-1:0] in_xoff;
  logic [NSAQ-1:0] in_lost;  // both CAM copies failed
  cell_cnt_t [NIQ-1:0] in_q_cells;  // committed cells per queue
  cell_cnt_t in_reserved;  // cells reserved for SAQs and not used

  // OUTPUT EVENTS
  logic out_drop;  // a granted packet dropped at the output
  oq_t out_drop_q;
  route_t out_drop_route;  // output key
  logic [FSEQ_W-1:0] out_drop_fseq;

  // OUTPUT STATE, flop outputs
  logic [NSAQ-1:0] out_valid;
  prefix_t [NSAQ-1:0] out_prefix;
  logic [NSAQ-1:0] out_blocked;
  logic [NSAQ-1:0] out_xoff;
  logic [NSAQ-1:0] out_lost;
  logic [NOVF-1:0] ovf_valid;
  prefix_t [NOVF-1:0] ovf_prefix;
  cell_cnt_t [NOQ-1:0] out_q_cells;  // granted cells per queue not yet freed

  modport inq(
      output in_commit,
      output in_commit_q,
      output in_commit_route,
      output in_commit_fseq,
      output in_commit_len,
      output in_refuse,
      output in_drop,
      output in_drop_q,
      output in_drop_route,
      output in_drop_fseq,
      output in_valid,
      output in_prefix,
      output in_blocked,
      output in_xoff,
      output in_lost,
      output in_q_cells,
      output in_reserved
  );

  modport outq(
      output out_drop,
      output out_drop_q,
      output out_drop_route,
      output out_drop_fseq,
      output out_valid,
      output out_prefix,
      output out_blocked,
      output out_xoff,
      output out_lost,
      output ovf_valid,
      output ovf_prefix,
      output out_q_cells
  );

  modport mon(
      input in_commit,
      input in_commit_q,
      input in_commit_route,
      input in_commit_fseq,
      input in_commit_len,
      input in_refuse,
      input in_drop,
      input in_drop_q,
      input in_drop_route,
      input in_drop_fseq,
      input in_valid,
      input in_prefix,
      input in_blocked,
      input in_xoff,
      input in_lost,
      input in_q_cells,
      input in_reserved,
      input out_drop,
      input out_drop_q,
      input out_drop_route,
      input out_drop_fseq,
      input out_valid,
      input out_prefix,
      input out_blocked,
      input out_xoff,
      input out_lost,
      input ovf_valid,
      input ovf_prefix,
      input out_q_cells
  );
endinterface
