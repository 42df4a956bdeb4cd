// Bin scan of the histogram: reads bin after bin of all lanes, sums them and stops at the target.
module shr_topp_hist_scan
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // START
    input logic    total_start,  // one pass of the lane totals through the adder tree
    input logic    scan_start,
    input sum_t    scan_target,
    input sum_t    scan_base_weight,  // weight below the first bin scanned
    input length_t scan_base_count,

    // LANE READS
    output logic                              scan_read_valid,
    output bin_t                              scan_read_bin,
    output logic [LANES-1:0]                  total_load_s2,        // one copy a lane
    input  logic [LANES-1:0][  BIN_SUM_W-1:0] lane_read_weight_s3,
    input  logic [LANES-1:0][BIN_COUNT_W-1:0] lane_read_count_s3,

    // TOTAL
    output logic total_valid,
    output sum_t total,

    // SCAN RESULT
    output logic    done_valid,
    output logic    done_found,       // clear when the last bin passed below the target
    output bin_t    done_bin,
    output sum_t    done_weight,      // weight up to and including done_bin
    output length_t done_count,
    output sum_t    done_bin_weight,  // weight of done_bin alone
    output length_t done_bin_count,
    output logic    busy
);

  // STAGES
  // s1 issues the read and s2 registers the data in the lanes. s3 to s6 are
  // the adder tree (pairs, quads, halves, whole bin), s7 holds one step of the
  // running sum, s8 the stop and s9 the result.
  localparam int unsigned PAIRS = LANES / 2;
  localparam int unsigned QUADS = LANES / 4;
  localparam int unsigned HALVES = 2;
  localparam bin_t LAST_BIN = bin_t'(BINS - 1);

  if (LANES != 16) begin : g_lanes_check
    $error("shr_topp_hist_scan sums exactly 16 lanes");
  end

  // READS
  logic reading_s1;
  bin_t read_bin_s1;
  logic stop_s8;

  assign scan_read_valid = reading_s1;
  assign scan_read_bin   = read_bin_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_s1  <= 1'b0;
      read_bin_s1 <= '0;
    end else if (scan_start) begin
      reading_s1  <= 1'b1;
      read_bin_s1 <= '0;
    end else if (reading_s1) begin
      reading_s1  <= read_bin_s1 != LAST_BIN && !stop_s8;
      read_bin_s1 <= read_bin_s1 + 1'b1;
    end
  end

  // READ DATA
  // A total pass has each lane load its total into the read data register,
  // so the tree's first adders see registers alone. The load is held once per
  // lane, since each copy selects the lane's 61 register bits.
  logic valid_s2;
  logic total_s2;
  bin_t bin_s2;
  logic flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      total_s2 <= 1'b0;
      total_load_s2 <= '0;
    end else begin
      valid_s2 <= (reading_s1 && !flush) || total_start;
      total_s2 <= total_start;
      total_load_s2 <= {LANES{total_start}};
    end
  end

  always_ff @(posedge clk) begin
    if (reading_s1) bin_s2 <= read_bin_s1;
  end

  // TREE INPUT
  logic valid_s3;
  logic total_s3;
  bin_t bin_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2 && !flush;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      total_s3 <= total_s2;
      bin_s3   <= bin_s2;
    end
  end

  // ADDER TREE
  logic [PAIRS-1:0][BIN_SUM_W:0] pair_weight_s4;
  logic [PAIRS-1:0][BIN_COUNT_W:0] pair_count_s4;
  logic [QUADS-1:0][BIN_SUM_W+1:0] quad_weight_s5;
  logic [QUADS-1:0][BIN_COUNT_W+1:0] quad_count_s5;
  logic [HALVES-1:0][BIN_SUM_W+2:0] half_weight_s6;
  logic [HALVES-1:0][BIN_COUNT_W+2:0] half_count_s6;
  sum_t bin_weight_s7;
  length_t bin_count_s7;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;
  logic total_s4;
  logic total_s5;
  logic total_s6;
  logic total_s7;
  bin_t bin_s4;
  bin_t bin_s5;
  bin_t bin_s6;
  bin_t bin_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !flush;
      valid_s5 <= valid_s4 && !flush;
      valid_s6 <= valid_s5 && !flush;
      valid_s7 <= valid_s6 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      total_s4 <= total_s3;
      bin_s4   <= bin_s3;
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_weight_s4[pair] <= {1'b0, lane_read_weight_s3[2*pair]} + {1'b0, lane_read_weight_s3[2*pair+1]};
        pair_count_s4[pair]  <= {1'b0, lane_read_count_s3[2*pair]} + {1'b0, lane_read_count_s3[2*pair+1]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      total_s5 <= total_s4;
      bin_s5   <= bin_s4;
      for (int quad = 0; quad < QUADS; quad++) begin
        quad_weight_s5[quad] <= {1'b0, pair_weight_s4[2*quad]} + {1'b0, pair_weight_s4[2*quad+1]};
        quad_count_s5[quad]  <= {1'b0, pair_count_s4[2*quad]} + {1'b0, pair_count_s4[2*quad+1]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      total_s6 <= total_s5;
      bin_s6   <= bin_s5;
      for (int half = 0; half < HALVES; half++) begin
        half_weight_s6[half] <= {1'b0, quad_weight_s5[2*half]} + {1'b0, quad_weight_s5[2*half+1]};
        half_count_s6[half]  <= {1'b0, quad_count_s5[2*half]} + {1'b0, quad_count_s5[2*half+1]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      total_s7 <= total_s6;
      bin_s7 <= bin_s6;
      bin_weight_s7 <= {1'b0, half_weight_s6[0]} + {1'b0, half_weight_s6[1]};
      bin_count_s7 <= {1'b0, half_count_s6[0]} + {1'b0, half_count_s6[1]};
    end
  end

  // TOTAL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) total_valid <= 1'b0;
    else total_valid <= valid_s7 && total_s7;
  end

  always_ff @(posedge clk) begin
    if (valid_s7 && total_s7) total <= bin_weight_s7;
  end

  // RUNNING SUM
  // remaining holds target - 1 - weight so far, so the borrow of one subtract
  // tells that a bin reaches the target. This subtract and the two running sums
  // beside it are the scan's only loop.
  logic scanning;
  sum_t remaining;
  sum_t running_weight;
  length_t running_count;
  logic [SUM_W:0] remaining_next;
  logic step_s7;

  assign remaining_next = {1'b0, remaining} - {1'b0, bin_weight_s7};
  assign step_s7 = scanning && valid_s7 && !total_s7 && !stop_s8;

  always_ff @(posedge clk) begin
    if (scan_start) begin
      remaining <= scan_target + ~scan_base_weight;
      running_weight <= scan_base_weight;
      running_count <= scan_base_count;
    end else if (step_s7) begin
      remaining <= remaining_next[SUM_W-1:0];
      running_weight <= running_weight + bin_weight_s7;
      running_count <= running_count + bin_count_s7;
    end
  end

  // Each step's bin is held for a cycle, so the result is taken from registers
  // and the borrow drives no wide enable.
  logic step_s8;
  logic reached_s8;
  bin_t bin_s8;
  sum_t bin_weight_s8;
  length_t bin_count_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s8 <= 1'b0;
      reached_s8 <= 1'b0;
    end else begin
      step_s8 <= step_s7;
      reached_s8 <= step_s7 && remaining_next[SUM_W];
    end
  end

  always_ff @(posedge clk) begin
    if (step_s7) begin
      bin_s8 <= bin_s7;
      bin_weight_s8 <= bin_weight_s7;
      bin_count_s8 <= bin_count_s7;
    end
  end

  // RESULT
  assign stop_s8 = step_s8 && (reached_s8 || bin_s8 == LAST_BIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanning   <= 1'b0;
      done_valid <= 1'b0;
      done_found <= 1'b0;
    end else begin
      if (scan_start) scanning <= 1'b1;
      else if (stop_s8) scanning <= 1'b0;
      done_valid <= stop_s8;
      if (stop_s8) done_found <= reached_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (stop_s8) begin
      done_bin <= bin_s8;
      done_weight <= running_weight;
      done_count <= running_count;
      done_bin_weight <= bin_weight_s8;
      done_bin_count <= bin_count_s8;
    end
  end

  // Reads issued past the stop are dropped from the tree.
  assign flush = done_valid;

  assign busy = reading_s1 || scanning || valid_s2 || valid_s3 || valid_s4 || valid_s5 ||
      valid_s6 || valid_s7 || step_s8 || total_valid || done_valid;

endmodule
