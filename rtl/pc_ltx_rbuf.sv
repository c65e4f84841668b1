// Replay word store of the link transmitter, with a prefetch queue for replays.
module pc_ltx_rbuf
  import pc_pkg::*;
#(
    localparam int CHECK_W = pc_secded_pkg::check_bits(WORD_W),
    localparam int CODE_W  = WORD_W + CHECK_W
) (
    input logic clk,
    input logic srst,

    // WRITE, words as they are first sent
    input logic wr_valid,
    input logic [REPLAY_W-1:0] wr_addr,
    input logic [WORD_W-1:0] wr_data,

    // REPLAY READ
    input logic flush,  // drop reads in flight and queued words
    input logic rd_valid,
    input logic [REPLAY_W-1:0] rd_addr,
    output logic rd_ready,  // room for one more read
    output logic head_valid,
    output logic [WORD_W-1:0] head_data,
    output logic head_dbe,
    input logic pop,

    // ERRORS
    output logic err_sbe,
    output logic err_dbe,
    output logic [REPLAY_W-1:0] err_addr,
    output logic [CHECK_W-1:0] err_syndrome
);

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_CW = $clog2(QUEUE_DEPTH + 1);

  // WRITE STAGE
  logic write_valid;
  logic [REPLAY_W-1:0] write_addr;
  logic [WORD_W-1:0] write_data;
  logic [CODE_W-1:0] write_code;

  always_ff @(posedge clk) begin
    if (srst) write_valid <= 1'b0;
    else write_valid <= wr_valid;
  end

  always_ff @(posedge clk) begin
    write_addr <= wr_addr;
    write_data <= wr_data;
  end

  pc_secded_enc #(
      .DATA_W(WORD_W)
  ) u_enc (
      .data(write_data),
      .code(write_code)
  );

  // STORAGE
  logic [CODE_W-1:0] read_code;

  pc_ram_2p #(
      .DEPTH(REPLAY_WORDS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_addr),
      .wr_data(write_code),
      .rd_en  (rd_valid),
      .rd_addr(rd_addr),
      .rd_data(read_code)
  );

  // READ PIPELINE
  // The RAM output is registered before SECDED correction to keep the
  // macro access and the decoder in separate cycles.
  logic fetch_valid;
  logic [REPLAY_W-1:0] fetch_addr;
  logic code_valid;
  logic [REPLAY_W-1:0] code_addr;
  logic [CODE_W-1:0] code;

  always_ff @(posedge clk) begin
    if (srst) begin
      fetch_valid <= 1'b0;
      code_valid  <= 1'b0;
    end else begin
      fetch_valid <= rd_valid && !flush;
      code_valid  <= fetch_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    fetch_addr <= rd_addr;
    code_addr <= fetch_addr;
    code <= read_code;
  end

  logic [WORD_W-1:0] fixed_data;
  logic [CHECK_W-1:0] syndrome;
  logic single_error;
  logic double_error;

  pc_secded_dec #(
      .DATA_W(WORD_W)
  ) u_dec (
      .code        (code),
      .data        (fixed_data),
      .syndrome    (syndrome),
      .single_error(single_error),
      .double_error(double_error)
  );

  // PREFETCH QUEUE
  logic push;
  logic queue_full;
  logic queue_empty;
  logic [QUEUE_CW-1:0] queue_count;

  assign push = code_valid && !flush;

  pc_fifo #(
      .WIDTH(WORD_W + 1),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (!srst),
      .clear    (flush),
      .push     (push),
      .push_data({double_error, fixed_data}),
      .full     (queue_full),
      .pop      (pop),
      .pop_data ({head_dbe, head_data}),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign head_valid = !queue_empty;
  assign rd_ready = !queue_full &&
      ((32'(queue_count) + 32'(fetch_valid) + 32'(code_valid)) < QUEUE_DEPTH);

  // ERRORS
  assign err_sbe = push && single_error;
  assign err_dbe = push && double_error;
  assign err_addr = code_addr;
  assign err_syndrome = syndrome;

endmodule
