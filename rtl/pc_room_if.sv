// Output queue state offered to the allocator and the grants made into it.
interface pc_room_if;
  import pc_pkg::*;

  logic ready;  // the output buffer can take grants
  logic [NSAQ-1:0] cam_valid;
  prefix_t [NSAQ-1:0] cam_entry;  // entry k is output queue k+1
  logic cam_change;  // an entry is freed this cycle or was set last cycle, no grant now
  logic free_valid;  // a packet's cells left the output buffer
  oq_t free_q;
  pkt_cells_t free_cells;
  logic grant_valid;  // from the allocator, in grant order
  oq_t grant_q;
  port_t grant_src;
  pkt_cells_t grant_cells;

  modport outq(
      output ready,
      output cam_valid,
      output cam_entry,
      output cam_change,
      output free_valid,
      output free_q,
      output free_cells,
      input grant_valid,
      input grant_q,
      input grant_src,
      input grant_cells
  );

  modport alloc(
      input ready,
      input cam_valid,
      input cam_entry,
      input cam_change,
      input free_valid,
      input free_q,
      input free_cells,
      output grant_valid,
      output grant_q,
      output grant_src,
      output grant_cells
  );
endinterface
