// Shared widths, field layouts and encodings of the Palmchat-SW switch.
package pc_pkg;

  // GEOMETRY
  localparam int NPORT = 8;
  localparam int PORT_W = 3;
  localparam int WORD_W = 64;
  localparam int ROW_W = 128;
  localparam int ROW_WORDS = 2;
  localparam int BEAT_SELECT_W = 32;  // beat bits behind one select register of an input
  localparam int CELL_WORDS = 4;  // 32 B of payload
  localparam int CELL_ROWS = 2;
  localparam int MAX_PKT_CELLS = 8;
  localparam int PKT_CELLS_W = 4;  // 1 to 8

  // PACKET HEADER
  localparam int TURN_W = 3;
  localparam int NTURN = 10;
  localparam int ROUTE_W = TURN_W * NTURN;  // 30
  localparam int PLEN_W = 6;  // payload words, 1 to 32
  localparam int MAX_PLEN = 32;
  localparam int FSEQ_W = 12;
  localparam int CRC16_W = 16;
  localparam int CRC32_W = 32;
  localparam int CRC16_DATA_W = 48;  // header and control words cover bits [47:0]

  typedef logic [ROUTE_W-1:0] route_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [PLEN_W-1:0] plen_t;
  typedef logic [PKT_CELLS_W-1:0] pkt_cells_t;

  typedef struct packed {
    logic [CRC16_W-1:0] crc;  // [63:48]
    logic [FSEQ_W-1:0] fseq;  // [47:36]
    plen_t len;  // [35:30]
    route_t route;  // [29:0], turn 0 in [2:0]
  } header_t;

  // PREFIXES
  // A prefix has the layout of a route, with the turns at and above its
  // length set to zero. Lengths run from 1 to 10 turns.
  localparam int PLEN_TURNS_W = 4;
  typedef logic [PLEN_TURNS_W-1:0] turns_t;

  typedef struct packed {
    turns_t len;
    route_t prefix;
  } prefix_t;

  // LINK CONTROL WORDS
  localparam int CW_TYPE_W = 4;
  localparam int CW_BODY_W = 44;
  localparam int LSEQ_W = 8;  // link sequence, wraps
  localparam int CRED_W = 16;  // cumulative cell counters, wrap

  typedef logic [LSEQ_W-1:0] lseq_t;
  typedef logic [CRED_W-1:0] cred_t;

  typedef enum logic [CW_TYPE_W-1:0] {
    CW_IDLE     = 4'd0,
    CW_START    = 4'd1,
    CW_END      = 4'd2,
    CW_END_NULL = 4'd3,
    CW_ACK      = 4'd4,
    CW_NAK      = 4'd5,
    CW_CREDIT   = 4'd6,
    CW_XOFF     = 4'd7,
    CW_XON      = 4'd8,
    CW_INIT     = 4'd9,
    CW_CHARGE   = 4'd10
  } cw_type_e;

  typedef struct packed {
    logic [CRC16_W-1:0] crc;  // [63:48]
    cw_type_e cw_type;  // [47:44]
    logic [CW_BODY_W-1:0] body;  // [43:0]
  } ctrl_word_t;

  // Body fields, as bit positions inside the 44-bit body
  localparam int BODY_SEQ_LSB = 36;  // START, ACK, NAK: [43:36]
  localparam int BODY_CHARGE_LSB = 20;  // START, CHARGE: [35:20]
  localparam int BODY_CRVALID_BIT = 16;  // ACK: credit field valid
  localparam int BODY_BUSY_BIT = 17;  // NAK: refused for an isolation queue bound
  localparam int BODY_CREDIT_LSB = 0;  // ACK, CREDIT: [15:0]
  localparam int BODY_CRC32_LSB = 0;  // END: [31:0]
  localparam int BODY_PLEN_LSB = 30;  // XOFF, XON: length [33:30]
  localparam int BODY_PREFIX_LSB = 0;  // XOFF, XON: prefix [29:0]
  localparam int BODY_RESUME_BIT = 0;  // INIT
  localparam int BODY_REPLY_BIT = 1;  // INIT

  // QUEUES
  localparam int NDQ = NPORT;  // detection queues, one per output
  localparam int NSAQ = 4;  // isolation queues per port and side
  localparam int NIQ = NDQ + NSAQ;  // input queues: 0..7 DQ, 8..11 SAQ
  localparam int IQ_W = 4;
  localparam int NOQ = 1 + NSAQ;  // output queues: 0 normal, 1..4 SAQ
  localparam int OQ_W = 3;
  localparam int SAQ_W = 2;
  localparam int IQ_SAQ_BASE = NDQ;
  localparam int NOVF = 8;  // output overflow table entries
  localparam int NMARK = 4;  // marker table entries per port
  localparam int XFER_PEND = 4;  // granted packets outstanding per input
  localparam int XBAR_PEND = 4;  // granted packets outstanding per output

  typedef logic [IQ_W-1:0] iq_t;
  typedef logic [OQ_W-1:0] oq_t;

  // BUFFERS
  localparam int IN_CELLS = 256;
  localparam int OUT_CELLS = 128;
  localparam int IN_CELL_W = 8;
  localparam int OUT_CELL_W = 7;
  localparam int REPLAY_WORDS = 128;
  localparam int REPLAY_W = 7;
  localparam int SAQ_BOUND_CELLS = 40;  // 1,280 B
  localparam int OUT_NQ_ALLOW_CELLS = 64;
  localparam int OUT_SAQ_ALLOW_CELLS = 16;
  localparam int CELL_CNT_W = 9;  // counts up to 256 inclusive

  typedef logic [CELL_CNT_W-1:0] cell_cnt_t;

  // CONFIGURATION DEFAULTS
  localparam int DEF_XOFF_CELLS = 16;  // 512 B
  localparam int DEF_XON_CELLS = 8;  // 256 B
  localparam int DEF_OUT_XOFF_CELLS = 8;  // 256 B
  localparam int DEF_OUT_XON_CELLS = 4;  // 128 B
  localparam int DEF_CREDIT_WINDOW = 32;
  localparam int DEF_REFRESH_CYCLES = 256;
  localparam int CTRL_MIN_GAP = 16;  // ACK and CREDIT rate limit
  localparam int DEF_ACK_TIMEOUT = 512;
  localparam int DEF_HOL_TIMEOUT = 65535;  // 0 disables the timeout
  localparam int DEF_RETRAIN_LIMIT = 4;
  localparam int RESIDENCY_W = 16;
  localparam int RESIDENCY_UNIT_W = 12;  // 4,096 cycles per unit
  localparam int DEF_RESIDENCY = 4100;

  // ERRORS AND RAS
  typedef enum logic [3:0] {
    UNIT_LRX   = 4'd0,
    UNIT_LTX   = 4'd1,
    UNIT_FC    = 4'd2,
    UNIT_INQ   = 4'd3,
    UNIT_OUTQ  = 4'd4,
    UNIT_ALLOC = 4'd5,
    UNIT_XBAR  = 4'd6,
    UNIT_RAS   = 4'd7,
    UNIT_CSR   = 4'd8
  } unit_e;

  typedef enum logic [5:0] {
    ERR_NONE          = 6'd0,
    ERR_CW_CRC        = 6'd1,   // control word failed its CRC-16, dropped
    ERR_CW_TYPE       = 6'd2,   // unknown control word type
    ERR_HDR_CRC       = 6'd3,   // header CRC-16, packet discarded and NAKed
    ERR_PAY_CRC       = 6'd4,   // payload CRC-32, trailer marked bad
    ERR_FRAMING       = 6'd5,
    ERR_SEQ_GAP       = 6'd6,   // START ahead of the expected sequence
    ERR_SEQ_DUP       = 6'd7,   // START behind the expected sequence
    ERR_DATA_SBE      = 6'd8,   // data SECDED, corrected
    ERR_DATA_DBE      = 6'd9,   // data SECDED, packet poisoned
    ERR_PTR_SBE       = 6'd10,
    ERR_PTR_DBE       = 6'd11,  // port fenced, free list rebuilt
    ERR_DESC_SBE      = 6'd12,
    ERR_DESC_DBE      = 6'd13,
    ERR_CAM_PARITY    = 6'd14,  // one copy of a CAM entry failed parity, repaired
    ERR_HOL_TIMEOUT   = 6'd15,
    ERR_ACK_TIMEOUT   = 6'd16,
    ERR_NAK_RX        = 6'd17,
    ERR_RETRAIN       = 6'd18,
    ERR_RETRAIN_FAIL  = 6'd19,
    ERR_CREDIT        = 6'd20,  // packet beyond the advertised credit
    ERR_BOUND         = 6'd21,  // isolation queue past its bound
    ERR_ALLOC_REFUSED = 6'd22,
    ERR_FENCED_DROP   = 6'd23,
    ERR_REPLAY_SBE    = 6'd24,
    ERR_REPLAY_DBE    = 6'd25,
    ERR_CAM_LOST      = 6'd26,  // both copies of a CAM entry failed, entry retired
    ERR_AUDIT_POP     = 6'd27,  // a cell popped while owned
    ERR_AUDIT_PUSH    = 6'd28,  // a cell pushed while free
    ERR_AUDIT_LOST    = 6'd29,  // a cell neither free nor owned at a sweep
    ERR_FREE_LINK     = 6'd30,  // double error in a free cell's link entry, rewritten
    ERR_FLUSH_DROP    = 6'd31,  // packet dropped by a buffer flush
    ERR_AUDIT_LINK    = 6'd32,  // a followed cell link left its packet
    ERR_AUDIT_AGE     = 6'd33   // a cell owned past the residency limit
  } err_e;

  localparam int ERR_ADDR_W = 16;
  localparam int ERR_SYND_W = 8;

  typedef struct packed {
    logic valid;
    err_e code;
    unit_e unit;
    logic [ERR_ADDR_W-1:0] addr;
    logic [ERR_SYND_W-1:0] syndrome;
  } err_event_t;

  // HELPERS
  function automatic err_event_t error_event(input unit_e unit, input err_e code,
                                             input logic [ERR_ADDR_W-1:0] addr);
    err_event_t event_out;
    event_out = '0;
    event_out.valid = 1'b1;
    event_out.code = code;
    event_out.unit = unit;
    event_out.addr = addr;
    return event_out;
  endfunction

  function automatic pkt_cells_t cells_of(input plen_t len);
    logic [PLEN_W:0] sum;
    sum = {1'b0, len} + (PLEN_W + 1)'(CELL_WORDS - 1);
    return pkt_cells_t'(sum >> 2);
  endfunction

  function automatic route_t prefix_mask(input turns_t len);
    route_t mask;
    for (int t = 0; t < NTURN; t++) begin
      mask[t*TURN_W+:TURN_W] = (turns_t'(t) < len) ? '1 : '0;
    end
    return mask;
  endfunction

  function automatic logic prefix_match(input route_t route, input prefix_t p);
    return ((route & prefix_mask(p.len)) == p.prefix) && (p.len != '0);
  endfunction

endpackage
