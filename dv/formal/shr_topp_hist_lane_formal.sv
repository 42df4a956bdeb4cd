// Formal harness of one histogram lane: updates added once, forwarding, level clears, total.
module shr_topp_hist_lane_formal
  import shr_topp_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    level_clear_s1,
    input logic    update_valid_s1,
    input bin_t    update_bin_s1,
    input weight_t update_weight_s1,
    input logic    scan_read_valid,
    input bin_t    scan_read_bin,
    input logic    total_load_s2,
    input bin_t    watch              // the bin compared with its shadow, held from reset
);

  localparam int unsigned ENTRY_W = BIN_SUM_W + BIN_COUNT_W;

  typedef logic [BIN_SUM_W-1:0] bin_sum_t;
  typedef logic [BIN_COUNT_W-1:0] bin_count_t;

  // DESIGN
  bin_sum_t   read_weight_s3;
  bin_count_t read_count_s3;

  shr_topp_hist_lane u_lane (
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
      .read_count_s3   (read_count_s3)
  );

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // Updates of the three cycles before, and scan reads of the cycle before
  logic update_d1;
  logic update_d2;
  logic update_d3;
  logic scan_d1;
  bin_t watch_before;

  // ENVIRONMENT
  // The histogram starts a level only once the updates of the level before have left s2 to s4,
  // and reads for the scan only with no update in s1 to s4 and no level starting. A total pass
  // never meets an update's read data in s2 or a scan read's.
  always_comb begin
    if (!rst_n) begin
      assume (!level_clear_s1);
      assume (!update_valid_s1);
      assume (!scan_read_valid);
      assume (!total_load_s2);
    end
    if (started) assume (watch == watch_before);
    if (level_clear_s1) assume (!update_d1 && !update_d2 && !update_d3);
    if (scan_read_valid) begin
      assume (!update_valid_s1 && !update_d1 && !update_d2 && !update_d3 && !level_clear_s1);
    end
    if (total_load_s2) assume (!update_d1 && !scan_d1);
  end

  // SHADOW
  // Every update is added once to the shadow of the watched bin as it enters s1, with no
  // forwarding, and to the shadow total. A clear empties both.
  logic shadow_valid;
  bin_sum_t shadow_weight;
  bin_count_t shadow_count;
  bin_sum_t shadow_total;
  logic shadow_live;  // a level has started since reset
  logic watch_s1;
  logic watch_s2;
  logic watch_s3;
  logic watch_s4;
  bin_sum_t expect_weight_s1;
  bin_sum_t expect_weight_s2;
  bin_sum_t expect_weight_s3;
  bin_sum_t expect_weight_s4;
  bin_count_t expect_count_s1;
  bin_count_t expect_count_s2;
  bin_count_t expect_count_s3;
  bin_count_t expect_count_s4;
  logic scan_watch_s2;
  logic scan_watch_s3;
  bin_sum_t scan_weight_s2;
  bin_sum_t scan_weight_s3;
  bin_count_t scan_count_s2;
  bin_count_t scan_count_s3;
  logic total_read_s3;
  bin_sum_t total_expect_s3;

  assign watch_s1 = update_valid_s1 && update_bin_s1 == watch;

  always_comb begin
    if (shadow_valid && !level_clear_s1) begin
      expect_weight_s1 = shadow_weight + bin_sum_t'(update_weight_s1);
      expect_count_s1  = shadow_count + 1'b1;
    end else begin
      expect_weight_s1 = bin_sum_t'(update_weight_s1);
      expect_count_s1  = bin_count_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_d1 <= 1'b0;
      update_d2 <= 1'b0;
      update_d3 <= 1'b0;
      scan_d1 <= 1'b0;
      shadow_valid <= 1'b0;
      shadow_live <= 1'b0;
      watch_s2 <= 1'b0;
      watch_s3 <= 1'b0;
      watch_s4 <= 1'b0;
      scan_watch_s2 <= 1'b0;
      scan_watch_s3 <= 1'b0;
      total_read_s3 <= 1'b0;
    end else begin
      update_d1 <= update_valid_s1;
      update_d2 <= update_d1;
      update_d3 <= update_d2;
      scan_d1   <= scan_read_valid;
      if (level_clear_s1) begin
        shadow_valid <= 1'b0;
        shadow_total <= '0;
        shadow_live  <= 1'b1;
      end
      if (watch_s1) begin
        shadow_valid  <= 1'b1;
        shadow_weight <= expect_weight_s1;
        shadow_count  <= expect_count_s1;
      end
      if (update_valid_s1) begin
        shadow_total <= (level_clear_s1 ? '0 : shadow_total) + bin_sum_t'(update_weight_s1);
      end
      watch_s2 <= watch_s1;
      watch_s3 <= watch_s2;
      watch_s4 <= watch_s3;
      scan_watch_s2 <= scan_read_valid && scan_read_bin == watch;
      scan_watch_s3 <= scan_watch_s2;
      total_read_s3 <= total_load_s2 && shadow_live;
    end
  end

  always_ff @(posedge clk) begin
    watch_before <= watch;
    expect_weight_s2 <= expect_weight_s1;
    expect_weight_s3 <= expect_weight_s2;
    expect_weight_s4 <= expect_weight_s3;
    expect_count_s2 <= expect_count_s1;
    expect_count_s3 <= expect_count_s2;
    expect_count_s4 <= expect_count_s3;
    scan_weight_s2 <= shadow_valid ? shadow_weight : '0;
    scan_count_s2 <= shadow_valid ? shadow_count : '0;
    scan_weight_s3 <= scan_weight_s2;
    scan_count_s3 <= scan_count_s2;
    total_expect_s3 <= shadow_total;
  end

  // PROPERTIES
  // Each is a clocked assertion of one expression, so the proof and a simulator read the same
  // text.
  logic write_once;
  logic scan_read_shadow;
  logic total_shadow;

  always_comb begin
    // the word written for an update of the watched bin holds every update of the level up to
    // and including it, each once, whatever forwarding it took
    write_once = (u_lane.update_valid_s4 && u_lane.update_bin_s4 == watch) == watch_s4 &&
        (!watch_s4 || u_lane.entry_s4 == {expect_count_s4, expect_weight_s4});

    // a scan read of the watched bin returns its shadow, zero before its first update of the
    // level, whatever the register file held before
    scan_read_shadow = !scan_watch_s3 || (read_weight_s3 == scan_weight_s3 &&
        read_count_s3 == scan_count_s3);

    // the lane total holds every update of the level once it has settled, and a total pass
    // returns it with a count of zero
    total_shadow = (!shadow_live || update_d1 || u_lane.total == shadow_total) &&
        (!total_read_s3 || (read_weight_s3 == total_expect_s3 && read_count_s3 == '0));
  end

  a_write_once :
  assert property (@(posedge clk) !started || write_once);
  a_scan_read_shadow :
  assert property (@(posedge clk) !started || scan_read_shadow);
  a_total_shadow :
  assert property (@(posedge clk) !started || total_shadow);

  // INDUCTION AIDS
  // The last word written for the watched bin in this level, the update written in the cycle
  // before, and the register file's copy of the watched bin.
  logic written_valid;
  bin_sum_t written_weight;
  bin_count_t written_count;
  logic s5_valid;
  bin_t s5_bin;
  logic [ENTRY_W-1:0] file_word;
  logic [ENTRY_W-1:0] written_word;
  logic [ENTRY_W-1:0] written_or_zero;
  logic [ENTRY_W-1:0] read_word_s3;

  assign file_word = ENTRY_W'(u_lane.u_bins.g_file_macros.g_column[0].u_macro.memory[watch]);
  assign written_word = {written_count, written_weight};
  assign written_or_zero = written_valid ? written_word : '0;
  assign read_word_s3 = {read_count_s3, read_weight_s3};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      if (level_clear_s1) written_valid <= 1'b0;
      if (watch_s4) written_valid <= 1'b1;
      s5_valid <= u_lane.update_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_s4) begin
      written_weight <= expect_weight_s4;
      written_count  <= expect_count_s4;
    end
    s5_bin <= u_lane.update_bin_s4;
  end

  always_comb begin
    if (started) begin
      // pipeline stages against the updates that entered s1
      assert (u_lane.update_valid_s2 == update_d1);
      assert (u_lane.update_valid_s3 == update_d2);
      assert (u_lane.update_valid_s4 == update_d3);
      assert (u_lane.read_valid_s2 == (update_d1 || scan_d1));
      assert (watch_s2 == (u_lane.update_valid_s2 && u_lane.update_bin_s2 == watch));
      assert (watch_s3 == (u_lane.update_valid_s3 && u_lane.update_bin_s3 == watch));

      // forward selects one, two and three updates behind
      if (u_lane.update_valid_s3) begin
        assert (u_lane.forward_s4_s3 == (u_lane.update_valid_s4 &&
            u_lane.update_bin_s4 == u_lane.update_bin_s3));
      end
      if (u_lane.update_valid_s2) begin
        assert (u_lane.forward_s4_s2 == (u_lane.update_valid_s4 &&
            u_lane.update_bin_s4 == u_lane.update_bin_s2));
        assert (u_lane.forward_s5_s2 == (s5_valid && s5_bin == u_lane.update_bin_s2));
      end
      if (s5_valid && s5_bin == watch) assert (written_valid && u_lane.entry_s5 == written_word);

      // the shadow is the last word written plus the watched updates in s2 to s4
      if (watch_s2) begin
        assert (shadow_valid);
        assert (shadow_weight == expect_weight_s2 && shadow_count == expect_count_s2);
        assert (expect_weight_s2 == (watch_s3 ? expect_weight_s3 : watch_s4 ? expect_weight_s4 :
            written_valid ? written_weight : '0) + bin_sum_t'(u_lane.update_weight_s2));
        assert (expect_count_s2 == (watch_s3 ? expect_count_s3 : watch_s4 ? expect_count_s4 :
            written_valid ? written_count : '0) + 1'b1);
      end else if (watch_s3) begin
        assert (shadow_valid);
        assert (shadow_weight == expect_weight_s3 && shadow_count == expect_count_s3);
      end else if (watch_s4) begin
        assert (shadow_valid);
        assert (shadow_weight == expect_weight_s4 && shadow_count == expect_count_s4);
      end else begin
        assert (shadow_valid == written_valid);
        if (written_valid)
          assert (shadow_weight == written_weight && shadow_count == written_count);
      end
      if (watch_s3) begin
        assert (expect_weight_s3 == (watch_s4 ? expect_weight_s4 : written_valid ?
            written_weight : '0) + bin_sum_t'(u_lane.update_weight_s3));
        assert (expect_count_s3 == (watch_s4 ? expect_count_s4 : written_valid ?
            written_count : '0) + 1'b1);
        if (!watch_s4) assert (read_word_s3 == written_or_zero);
      end

      // the register file and its valid bit hold the last word written
      assert (u_lane.bin_valid[watch] == written_valid);
      if (written_valid) assert (file_word == written_word);

      // reads of the watched bin in s2 that take the file's word
      if ((watch_s2 && !u_lane.forward_s4_s2 && !u_lane.forward_s5_s2) || scan_watch_s2) begin
        assert (u_lane.bin_valid_s2 == written_valid);
        if (written_valid) assert (u_lane.read_entry_s2 == written_word);
      end
      if (scan_watch_s2) begin
        assert (!u_lane.update_valid_s2 && !u_lane.update_valid_s3 && !u_lane.update_valid_s4);
        assert (!s5_valid);
        assert ({scan_count_s2, scan_weight_s2} == written_or_zero);
      end

      // the total, less a carry still on its way to the high part
      if (u_lane.total_carry) assert (update_d1);
      if (shadow_live)
        assert (u_lane.total + (bin_sum_t'(u_lane.total_carry) << WEIGHT_W) == shadow_total);
    end
  end
`endif

endmodule
