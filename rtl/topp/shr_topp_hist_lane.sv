// One lane's histogram: 128 bins on a register file, valid bits, forwarded updates and the weight total.
module shr_topp_hist_lane
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // UPDATES
    input logic    level_clear_s1,   // first beat of a level, clears the valid bits and the total
    input logic    update_valid_s1,
    input bin_t    update_bin_s1,
    input weight_t update_weight_s1,

    // SCAN READS AND TOTAL PASS
    input logic scan_read_valid,
    input bin_t scan_read_bin,
    input logic total_load_s2,    // the lane total in place of read data, with a count of zero

    // BIN READ, TWO CYCLES AFTER THE READ
    output logic [  BIN_SUM_W-1:0] read_weight_s3,  // zero for a bin whose valid bit is clear
    output logic [BIN_COUNT_W-1:0] read_count_s3
);

  localparam int unsigned HIGH_W = BIN_SUM_W - WEIGHT_W;
  localparam int unsigned ENTRY_W = BIN_SUM_W + BIN_COUNT_W;

  typedef struct packed {
    logic [BIN_COUNT_W-1:0] count;
    logic [BIN_SUM_W-1:0]   weight;
  } bin_entry_t;

  // REGISTER FILE
  logic read_enable;
  bin_t read_bin;
  bin_entry_t read_entry_s2;
  logic update_valid_s4;
  bin_t update_bin_s4;
  bin_entry_t entry_s4;

  assign read_enable = update_valid_s1 || scan_read_valid;
  assign read_bin = scan_read_valid ? scan_read_bin : update_bin_s1;

  shr_ram_1r1w #(
      .WORDS(BINS),
      .WIDTH(ENTRY_W)
  ) u_bins (
      .clk         (clk),
      .read_enable (read_enable),
      .read_addr   (read_bin),
      .read_data   (read_entry_s2),
      .write_enable(update_valid_s4),
      .write_addr  (update_bin_s4),
      .write_data  (entry_s4)
  );

  // VALID BITS
  logic [BINS-1:0] bin_valid;
  logic bin_valid_s2;

  for (genvar bin = 0; bin < BINS; bin++) begin : g_bin_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bin_valid[bin] <= 1'b0;
      else if (level_clear_s1) bin_valid[bin] <= 1'b0;
      else if (update_valid_s4 && update_bin_s4 == bin_t'(bin)) bin_valid[bin] <= 1'b1;
    end
  end

  // The first beat of a level looks up the bits that its own clear removes.
  always_ff @(posedge clk) begin
    if (read_enable) bin_valid_s2 <= bin_valid[read_bin] && !level_clear_s1;
  end

  // UPDATE PIPELINE
  // An update reads in s1, registers the read data in s2, adds in s3 and
  // writes in s4. The word written in s4 is not yet in the file for the reads
  // of the two updates behind it, and the read on the write's own edge gives
  // undefined data, so the three updates behind take the sum forwarded: the
  // next one from s4 into its adder, the two after it from s4 and s5 into the
  // read data register. The selects are formed a stage early from the bins
  // alone. A level never starts with updates of the level before in flight.
  logic update_valid_s2;
  logic update_valid_s3;
  bin_t update_bin_s2;
  bin_t update_bin_s3;
  weight_t update_weight_s2;
  weight_t update_weight_s3;
  logic forward_s4_s2;
  logic forward_s5_s2;
  logic forward_s4_s3;
  bin_entry_t entry_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_s2 <= 1'b0;
      update_valid_s3 <= 1'b0;
      update_valid_s4 <= 1'b0;
    end else begin
      update_valid_s2 <= update_valid_s1;
      update_valid_s3 <= update_valid_s2;
      update_valid_s4 <= update_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid_s1) begin
      update_bin_s2 <= update_bin_s1;
      update_weight_s2 <= update_weight_s1;
      forward_s4_s2 <= update_valid_s3 && update_bin_s3 == update_bin_s1;
      forward_s5_s2 <= update_valid_s4 && update_bin_s4 == update_bin_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid_s2) begin
      update_bin_s3 <= update_bin_s2;
      update_weight_s3 <= update_weight_s2;
      forward_s4_s3 <= update_valid_s3 && update_bin_s3 == update_bin_s2;
    end
  end

  // READ DATA REGISTER
  // The macro's read data, gated by the valid bit, go into flops through one
  // select, so that no adder waits on the macro's clock-to-output delay. The
  // lane total of a total pass and a forwarded sum share the select.
  logic read_valid_s2;
  bin_entry_t read_entry_s3;
  logic [BIN_SUM_W-1:0] total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid_s2 <= 1'b0;
    else read_valid_s2 <= read_enable;
  end

  always_ff @(posedge clk) begin
    if (read_valid_s2 || total_load_s2) begin
      if (total_load_s2) read_entry_s3 <= '{count: '0, weight: total};
      else if (update_valid_s2 && forward_s4_s2) read_entry_s3 <= entry_s4;
      else if (update_valid_s2 && forward_s5_s2) read_entry_s3 <= entry_s5;
      else if (bin_valid_s2) read_entry_s3 <= read_entry_s2;
      else read_entry_s3 <= '0;
    end
  end

  assign read_weight_s3 = read_entry_s3.weight;
  assign read_count_s3  = read_entry_s3.count;

  // FORWARDING ADD
  // The loop through s4 is one 46-bit add and a 2:1 select. Synthesis shares
  // one adder behind the select, so the select's own fan-out is in the loop.
  bin_entry_t entry_loop_s3;
  bin_entry_t entry_fresh_s3;
  bin_entry_t entry_new_s3;

  always_comb begin
    entry_loop_s3.weight  = entry_s4.weight + BIN_SUM_W'(update_weight_s3);
    entry_loop_s3.count   = entry_s4.count + 1'b1;
    entry_fresh_s3.weight = read_weight_s3 + BIN_SUM_W'(update_weight_s3);
    entry_fresh_s3.count  = read_count_s3 + 1'b1;
    entry_new_s3          = forward_s4_s3 ? entry_loop_s3 : entry_fresh_s3;
  end

  always_ff @(posedge clk) begin
    if (update_valid_s3) begin
      update_bin_s4 <= update_bin_s3;
      entry_s4 <= entry_new_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid_s4) entry_s5 <= entry_s4;
  end

  // LANE TOTAL
  // The low word adds one weight a cycle and its carry reaches the high part a
  // cycle later, so no add in the loop is wider than a weight. The first beat
  // of a level loads its own weight in place of the sum. The total is settled
  // two cycles after the last update.
  logic [WEIGHT_W-1:0] total_low;
  logic [HIGH_W-1:0] total_high;
  logic total_carry;
  logic [WEIGHT_W:0] total_low_next;

  assign total_low_next = {1'b0, total_low} + {1'b0, update_weight_s1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) total_carry <= 1'b0;
    else if (level_clear_s1) total_carry <= 1'b0;
    else if (update_valid_s1) total_carry <= total_low_next[WEIGHT_W];
    else if (total_carry) total_carry <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (level_clear_s1) total_low <= update_valid_s1 ? update_weight_s1 : '0;
    else if (update_valid_s1) total_low <= total_low_next[WEIGHT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (level_clear_s1) total_high <= '0;
    else if (total_carry) total_high <= total_high + 1'b1;
  end

  assign total = {total_high, total_low};

endmodule
