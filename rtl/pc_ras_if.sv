// First-error capture, error counts and fencing between the RAS block and the register block.
interface pc_ras_if;
  import pc_pkg::*;

  localparam int RAS_COUNTS = 5;  // timeouts, CAM repairs, CAM entries lost, flushes, audits

  logic cap_valid;
  err_e cap_code;
  unit_e cap_unit;
  port_t cap_port;
  logic [ERR_ADDR_W-1:0] cap_addr;
  logic [ERR_SYND_W-1:0] cap_syndrome;
  logic cap_clear;  // from the register block
  logic [NPORT-1:0][15:0] err_count;  // saturating
  logic [NPORT-1:0] err_count_clear;  // from the register block
  logic err_pulse;  // any error event this cycle
  logic [NPORT-1:0] fence_req;  // one cycle per failed retrain
  logic [NPORT-1:0][RAS_COUNTS-1:0][15:0] event_count;  // saturating, by RAS event kind
  logic [NPORT-1:0][RAS_COUNTS-1:0] event_count_clear;  // from the register block

  modport ras(
      output cap_valid,
      output cap_code,
      output cap_unit,
      output cap_port,
      output cap_addr,
      output cap_syndrome,
      input cap_clear,
      output err_count,
      input err_count_clear,
      output err_pulse,
      output fence_req,
      output event_count,
      input event_count_clear
  );

  modport csr(
      input cap_valid,
      input cap_code,
      input cap_unit,
      input cap_port,
      input cap_addr,
      input cap_syndrome,
      output cap_clear,
      input err_count,
      output err_count_clear,
      input err_pulse,
      input fence_req,
      input event_count,
      output event_count_clear
  );
endinterface
