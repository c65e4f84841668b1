// Configuration and port control from the register block to every unit.
interface pc_cfg_if;
  import pc_pkg::*;

  logic iso_en;
  cell_cnt_t xoff_cells;
  cell_cnt_t xon_cells;
  cell_cnt_t out_xoff_cells;
  cell_cnt_t out_xon_cells;
  logic [7:0] credit_window;
  logic [15:0] refresh_cycles;
  logic [15:0] ack_timeout;
  logic [15:0] hol_timeout;
  logic [3:0] retrain_limit;
  logic [RESIDENCY_W-1:0] residency;  // units of 4,096 cycles, 0 for never
  logic [NPORT-1:0] port_rst;  // soft reset, held while set
  logic [NPORT-1:0] port_rst_next;  // port_rst of the next cycle
  logic [NPORT-1:0] port_fence;

  modport csr(
      output iso_en,
      output xoff_cells,
      output xon_cells,
      output out_xoff_cells,
      output out_xon_cells,
      output credit_window,
      output refresh_cycles,
      output ack_timeout,
      output hol_timeout,
      output retrain_limit,
      output residency,
      output port_rst,
      output port_rst_next,
      output port_fence
  );

  modport unit(
      input iso_en,
      input xoff_cells,
      input xon_cells,
      input out_xoff_cells,
      input out_xon_cells,
      input credit_window,
      input refresh_cycles,
      input ack_timeout,
      input hol_timeout,
      input retrain_limit,
      input residency,
      input port_rst,
      input port_rst_next,
      input port_fence
  );
endinterface
