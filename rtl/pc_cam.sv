// Longest-prefix-match CAM of route prefixes, each entry held in two parity-checked copies.
module pc_cam #(
    parameter  int N  = pc_pkg::NSAQ,
    localparam int IW = $clog2(N)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic set_valid,
    input logic [IW-1:0] set_index,
    input pc_pkg::prefix_t set_prefix,
    input logic free_valid,
    input logic [IW-1:0] free_index,
    input pc_pkg::route_t lookup_route,
    output logic [N-1:0] lookup_match,  // valid, not lost and matching
    output logic lookup_hit,
    output logic [IW-1:0] lookup_index,  // longest match
    output logic [N-1:0] entry_valid,
    output pc_pkg::prefix_t [N-1:0] entry,  // from a copy with good parity
    output pc_pkg::prefix_t [1:0][N-1:0] entry_copy,  // both copies, parity unchecked
    output logic [N-1:0] entry_second,  // first copy fails its parity, entry is the second
    output logic [N-1:0] entry_lost,  // both copies failed, held until freed
    output logic repair_valid,  // one copy rewritten from the other this cycle
    output logic [IW-1:0] repair_index,
    output logic lost_valid,  // an entry became lost this cycle
    output logic [IW-1:0] lost_index
);

  import pc_pkg::*;

  localparam int NCOPY = 2;

  typedef struct packed {
    logic parity;
    prefix_t prefix;
  } copy_t;

  logic [N-1:0] valid_q;
  logic [N-1:0] lost_q;
  copy_t [NCOPY-1:0][N-1:0] copy_q;  // testbenches flip bits here
  logic [NCOPY-1:0][N-1:0] copy_bad;
  logic [NCOPY-1:0][N-1:0] copy_match;
  logic [N-1:0] use_second;
  copy_t [N-1:0] good;  // copy with good parity
  logic [N-1:0] differ;  // both parities pass and the copies disagree
  logic [N-1:0] both_bad;
  logic [N-1:0] one_bad;
  logic [N-1:0] repair_onehot;
  logic [N-1:0] fix_first_q;  // first copy rewritten from the second in this cycle
  logic [N-1:0] fix_second_q;
  copy_t source_q;  // good copy of the entry chosen for repair, as it was checked
  logic [N-1:0] source_changed;

  // PARITY OF EVERY COPY
  always_comb begin
    for (int c = 0; c < NCOPY; c++) begin
      for (int k = 0; k < N; k++) begin
        copy_bad[c][k]   = (^copy_q[c][k].prefix) != copy_q[c][k].parity;
        copy_match[c][k] = prefix_match(lookup_route, copy_q[c][k].prefix);
      end
    end
    // An even number of flips in one copy passes its parity, and only the compare with the
    // other copy shows it. Which copy is right is then unknown, so the entry is lost.
    // In the repair cycle the source copy is compared with its value at the check, because
    // two flips since then would pass its parity and be copied over.
    // A repair is chosen only outside a rewrite, where no source can have changed, and with
    // exactly one failing copy, where the copies cannot differ with both parities good. Its
    // condition is written without the copy compares, to keep them off the repair choice.
    for (int k = 0; k < N; k++) begin
      use_second[k] = copy_bad[0][k];
      good[k] = use_second[k] ? copy_q[1][k] : copy_q[0][k];
      differ[k] = !copy_bad[0][k] && !copy_bad[1][k] && (copy_q[0][k] != copy_q[1][k]);
      source_changed[k] = (fix_first_q[k] && (copy_q[1][k] != source_q))
          || (fix_second_q[k] && (copy_q[0][k] != source_q));
      both_bad[k] = valid_q[k] && ((copy_bad[0][k] && copy_bad[1][k]) || differ[k]
          || source_changed[k]);
      one_bad[k] = valid_q[k] && !lost_q[k] && (copy_bad[0][k] != copy_bad[1][k])
          && !fix_first_q[k] && !fix_second_q[k];
    end
  end

  // SCRUB
  // One failing copy is chosen per cycle, lowest entry first, and reported at once. The copy is
  // rewritten in the next cycle from a registered choice and a registered copy of the good one,
  // to keep the parity trees off the copy write enables, and the entry is left out of that
  // cycle's choice so that it is reported once. A set of the entry in either cycle takes
  // precedence and cancels the repair.
  always_comb begin
    repair_valid  = 1'b0;
    repair_index  = '0;
    repair_onehot = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (one_bad[k]) begin
        repair_valid = 1'b1;
        repair_index = IW'(k);
        repair_onehot = '0;
        repair_onehot[k] = 1'b1;
      end
    end
    lost_valid = 1'b0;
    lost_index = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (both_bad[k] && !lost_q[k]) begin
        lost_valid = 1'b1;
        lost_index = IW'(k);
      end
    end
  end

  // ENTRY STATE
  // A set and a free of the same entry in one cycle leave it valid with the new prefix.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
      lost_q  <= '0;
    end else begin
      for (int k = 0; k < N; k++) begin
        if (both_bad[k]) lost_q[k] <= 1'b1;
      end
      if (free_valid) begin
        valid_q[free_index] <= 1'b0;
        lost_q[free_index]  <= 1'b0;
      end
      if (set_valid) begin
        valid_q[set_index] <= 1'b1;
        lost_q[set_index]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fix_first_q  <= '0;
      fix_second_q <= '0;
    end else begin
      for (int k = 0; k < N; k++) begin
        fix_first_q[k] <= repair_onehot[k] && copy_bad[0][k] && !(set_valid && set_index == IW'(k));
        fix_second_q[k] <= repair_onehot[k] && !copy_bad[0][k]
            && !(set_valid && set_index == IW'(k));
      end
    end
  end

  always_ff @(posedge clk) begin
    copy_t source_next;
    source_next = '0;
    for (int k = 0; k < N; k++) begin
      if (repair_onehot[k]) source_next = good[k];
    end
    source_q <= source_next;
  end

  // Copy writes
  always_ff @(posedge clk) begin
    for (int k = 0; k < N; k++) begin
      if (fix_first_q[k]) copy_q[0][k] <= source_q;
      if (fix_second_q[k]) copy_q[1][k] <= source_q;
    end
    if (set_valid) begin
      for (int c = 0; c < NCOPY; c++) begin
        copy_q[c][set_index] <= '{parity: ^set_prefix, prefix: set_prefix};
      end
    end
  end

  // LOOKUP
  always_comb begin
    lookup_hit   = 1'b0;
    lookup_index = '0;
    for (int k = 0; k < N; k++) begin
      entry[k] = good[k].prefix;
      lookup_match[k] = valid_q[k] && !lost_q[k] && !both_bad[k]
          && (use_second[k] ? copy_match[1][k] : copy_match[0][k]);
    end
    for (int k = 0; k < N; k++) begin
      if (lookup_match[k] && (!lookup_hit || entry[k].len > entry[lookup_index].len)) begin
        lookup_hit   = 1'b1;
        lookup_index = IW'(k);
      end
    end
  end

  // A user that compares an entry on a late path compares each copy and lets entry_second
  // pick the one-bit result, to keep the wide select of the good copy off that path.
  always_comb begin
    for (int c = 0; c < NCOPY; c++) begin
      for (int k = 0; k < N; k++) entry_copy[c][k] = copy_q[c][k].prefix;
    end
  end

  assign entry_second = use_second;
  assign entry_valid  = valid_q;
  assign entry_lost   = lost_q | both_bad;

endmodule
