// Assertions on one histogram lane: each update added once against a shadow of its bins, forwarding, clears and enables.
module shr_topp_hist_lane_checker
  import shr_topp_pkg::*;
#(
    localparam int unsigned ENTRY_W = BIN_SUM_W + BIN_COUNT_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      level_clear_s1,
    input logic                      update_valid_s1,
    input bin_t                      update_bin_s1,
    input weight_t                   update_weight_s1,
    input logic                      scan_read_valid,
    input bin_t                      scan_read_bin,
    input logic                      total_load_s2,
    input logic    [  BIN_SUM_W-1:0] read_weight_s3,
    input logic    [BIN_COUNT_W-1:0] read_count_s3,
    // internal state
    input logic    [  BIN_SUM_W-1:0] total,
    input logic                      read_enable,
    input bin_t                      read_bin,
    input logic                      update_valid_s2,
    input logic                      update_valid_s3,
    input logic                      update_valid_s4,
    input bin_t                      update_bin_s2,
    input bin_t                      update_bin_s3,
    input bin_t                      update_bin_s4,
    input logic    [    ENTRY_W-1:0] entry_s4,
    input logic                      forward_s4_s2,
    input logic                      forward_s5_s2,
    input logic                      forward_s4_s3,
    input logic    [       BINS-1:0] bin_valid,
    input logic                      total_carry
);

  logic warm;
  logic armed;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      warm  <= 1'b0;
      armed <= 1'b0;
    end else begin
      warm  <= 1'b1;
      armed <= warm;
    end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // SHADOW BINS
  // Every update that enters s1 is added here once, in arrival order, with no
  // forwarding. The register file must hold the same sums.
  logic [BIN_SUM_W-1:0] shadow_weight[BINS];
  logic [BIN_COUNT_W-1:0] shadow_count[BINS];
  logic [BINS-1:0] shadow_valid;
  logic [BIN_SUM_W-1:0] shadow_total;
  logic [BIN_SUM_W-1:0] expect_weight_s1;
  logic [BIN_COUNT_W-1:0] expect_count_s1;
  logic [BIN_SUM_W-1:0] expect_weight_s2;
  logic [BIN_COUNT_W-1:0] expect_count_s2;
  logic [BIN_SUM_W-1:0] expect_weight_s3;
  logic [BIN_COUNT_W-1:0] expect_count_s3;
  logic [BIN_SUM_W-1:0] expect_weight_s4;
  logic [BIN_COUNT_W-1:0] expect_count_s4;
  logic shadow_live;

  always_comb begin
    if (shadow_valid[update_bin_s1] && !level_clear_s1) begin
      expect_weight_s1 = shadow_weight[update_bin_s1] + BIN_SUM_W'(update_weight_s1);
      expect_count_s1  = shadow_count[update_bin_s1] + 1'b1;
    end else begin
      expect_weight_s1 = BIN_SUM_W'(update_weight_s1);
      expect_count_s1  = BIN_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      shadow_live  <= 1'b0;
    end else begin
      if (level_clear_s1) begin
        shadow_valid <= '0;
        shadow_total <= '0;
        shadow_live  <= 1'b1;
      end
      if (update_valid_s1) begin
        shadow_valid[update_bin_s1] <= 1'b1;
        shadow_weight[update_bin_s1] <= expect_weight_s1;
        shadow_count[update_bin_s1] <= expect_count_s1;
        shadow_total <= (level_clear_s1 ? '0 : shadow_total) + BIN_SUM_W'(update_weight_s1);
      end
      expect_weight_s2 <= expect_weight_s1;
      expect_count_s2  <= expect_count_s1;
      expect_weight_s3 <= expect_weight_s2;
      expect_count_s3  <= expect_count_s2;
      expect_weight_s4 <= expect_weight_s3;
      expect_count_s4  <= expect_count_s3;
    end
  end

  // EXACTLY ONCE
  write_matches_shadow :
  assert property (update_valid_s4 |-> entry_s4 == {expect_count_s4, expect_weight_s4});

  write_follows_update :
  assert property (update_valid_s4 |-> $past(update_valid_s1, 3));

  update_written :
  assert property (update_valid_s1 |=> ##2 update_valid_s4);

  // The stream never brings a level's first beat while updates of the level
  // before are in flight, so the pipeline has nothing to drop at a clear.
  level_starts_empty :
  assert property (level_clear_s1 |-> !update_valid_s2 && !update_valid_s3 && !update_valid_s4);

  logic [  BIN_SUM_W-1:0] scan_expect_weight;
  logic [BIN_COUNT_W-1:0] scan_expect_count;

  assign scan_expect_weight = shadow_valid[scan_read_bin] ? shadow_weight[scan_read_bin] : '0;
  assign scan_expect_count  = shadow_valid[scan_read_bin] ? shadow_count[scan_read_bin] : '0;

  scan_read_matches_shadow :
  assert property (scan_read_valid |=> ##1 read_weight_s3 == $past(
      scan_expect_weight, 2
  ) && read_count_s3 == $past(
      scan_expect_count, 2
  ));

  total_matches_shadow :
  assert property (scan_read_valid && shadow_live |-> total == shadow_total && !total_carry);

  // A total pass finds the total settled and passes it on as read data.
  total_load_settled :
  assert property (total_load_s2 && shadow_live |-> total == shadow_total && !total_carry &&
      update_valid_s1 == 1'b0);

  total_load_read :
  assert property (total_load_s2 |=> read_weight_s3 == $past(total) && read_count_s3 == '0);

  total_load_alone :
  assert property (total_load_s2 |-> !scan_read_valid && !update_valid_s2 && !update_valid_s3 &&
      !update_valid_s4 && !read_enable);

  // FORWARDING
  // The next update of a bin takes its sum from s4 into its adder, and the two
  // after it take it from s4 or s5 into the read data register. The file's
  // word is used only when no update of the bin is that close ahead.
  logic valid_s5;
  bin_t bin_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s5 <= 1'b0;
    else valid_s5 <= update_valid_s4;
  end

  always_ff @(posedge clk) bin_s5 <= update_bin_s4;

  forward_into_adder :
  assert property (update_valid_s3 |-> forward_s4_s3 == (update_valid_s4 &&
      update_bin_s4 == update_bin_s3));

  forward_two_behind :
  assert property (update_valid_s2 |-> forward_s4_s2 == (update_valid_s4 &&
      update_bin_s4 == update_bin_s2));

  forward_three_behind :
  assert property (update_valid_s2 |-> forward_s5_s2 == (valid_s5 && bin_s5 == update_bin_s2));

  // CLEARS, SCANS AND ENABLES
  clear_empties_bins :
  assert property (level_clear_s1 |=> bin_valid == '0);

  no_update_during_scan :
  assert property (scan_read_valid |-> !update_valid_s1 && !update_valid_s2 && !update_valid_s3 &&
      !update_valid_s4);

  read_enable_only_for_work :
  assert property (read_enable |-> update_valid_s1 || scan_read_valid);

  read_address_of_work :
  assert property (read_enable |-> read_bin == (scan_read_valid ? scan_read_bin : update_bin_s1));

  // COVER
  forward_into_adder_used :
  cover property (update_valid_s3 && forward_s4_s3);

  // The update ahead of it is of another bin, so the forwarded sum is the one added.
  logic other_bin_ahead;
  assign other_bin_ahead = !(update_valid_s3 && update_bin_s3 == update_bin_s2);

  forward_two_behind_used :
  cover property (update_valid_s2 && forward_s4_s2 && other_bin_ahead);

  forward_three_behind_used :
  cover property (update_valid_s2 && forward_s5_s2 && !forward_s4_s2 && other_bin_ahead);

  read_meets_write :
  cover property (read_enable && update_valid_s4 && read_bin == update_bin_s4);

endmodule

bind shr_topp_hist_lane shr_topp_hist_lane_checker u_lane_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .level_clear_s1  (level_clear_s1),
    .update_valid_s1 (update_valid_s1),
    .update_bin_s1   (update_bin_s1),
    .update_weight_s1(update_weight_s1),
    .scan_read_valid (scan_read_valid),
    .scan_read_bin   (scan_read_bin),
    .total_load_s2   (total_load_s2),
    .read_weight_s3  (read_weight_s3),
    .read_count_s3   (read_count_s3),
    .total           (total),
    .read_enable     (read_enable),
    .read_bin        (read_bin),
    .update_valid_s2 (update_valid_s2),
    .update_valid_s3 (update_valid_s3),
    .update_valid_s4 (update_valid_s4),
    .update_bin_s2   (update_bin_s2),
    .update_bin_s3   (update_bin_s3),
    .update_bin_s4   (update_bin_s4),
    .entry_s4        (entry_s4),
    .forward_s4_s2   (forward_s4_s2),
    .forward_s5_s2   (forward_s5_s2),
    .forward_s4_s3   (forward_s4_s3),
    .bin_valid       (bin_valid),
    .total_carry     (total_carry)
);
