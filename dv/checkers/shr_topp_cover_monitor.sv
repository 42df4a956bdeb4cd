// Cover points of the sampler that only its units see, each counted on its unit's own clock.

module shr_topp_cover_monitor
  import shr_topp_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic [TOPP_GATED_UNITS-1:0] unit_clk
);

  // Every bin's goal is 1, as for the testbench's points. The counts are
  // printed at the end of the run as bound cover lines, which the suite's sum
  // reads beside the testbench's own and which a netlist run does not have.
  localparam int GOAL = 1;

  // BINS BY THE CLOCK THAT COUNTS THEM
  typedef enum int {
    PASS_1,
    PASS_2,
    PASS_3,
    PASS_4,
    HOLD_2,
    HOLD_3,
    HOLD_4,
    HOLD_4_SKIPPED,
    HOLD_DROPPED,
    BUFFER_BINS
  } buffer_bin_e;

  typedef enum int {
    CUT_READ_ERROR_1,
    CUT_NONFINITE_1,
    CUT_NO_FINITE_1,
    LANES_BINS
  } lanes_bin_e;

  typedef enum int {
    CUT_READ_ERROR_2,
    CUT_READ_ERROR_3,
    CUT_CHANGED_2,
    CUT_CHANGED_3,
    CUT_ZERO_TOTAL_2,
    CUT_SCAN_MISS_3,
    FORWARD_NEXT,
    FORWARD_SECOND,
    COARSE_FIRST_BIN,
    FINE_FIRST_BIN,
    FINE_LAST_BIN,
    BOUNDARY_TIE,
    HIST_BINS
  } hist_bin_e;

  typedef enum int {
    CUT_READ_ERROR_4,
    CUT_CHANGED_4,
    CUT_NO_TOKEN_4,
    CUT_TOKEN_4,
    SELECT_BINS
  } select_bin_e;

  typedef enum int {
    LANDING_FULL,
    READER_BINS
  } reader_bin_e;

  typedef enum int {
    HALT_DESCRIPTOR,
    HALT_COMPLETION,
    FRONTEND_BINS
  } frontend_bin_e;

  string buffer_names[BUFFER_BINS] = '{
      "topp_pass.pass_1",
      "topp_pass.pass_2",
      "topp_pass.pass_3",
      "topp_pass.pass_4",
      "topp_hold.pass_2",
      "topp_hold.pass_3",
      "topp_hold.pass_4",
      "topp_hold.pass_4_skipped",
      "topp_hold.dropped"
  };
  string lanes_names[LANES_BINS] = '{
      "topp_cut.read_error_1",
      "topp_cut.nonfinite_1",
      "topp_cut.no_finite_1"
  };
  string hist_names[HIST_BINS] = '{
      "topp_cut.read_error_2",
      "topp_cut.read_error_3",
      "topp_cut.changed_2",
      "topp_cut.changed_3",
      "topp_cut.zero_total_2",
      "topp_cut.scan_miss_3",
      "topp_hist.forward_next",
      "topp_hist.forward_second",
      "topp_hist.coarse_first_bin",
      "topp_hist.fine_first_bin",
      "topp_hist.fine_last_bin",
      "topp_hist.boundary_tie"
  };
  string select_names[SELECT_BINS] = '{
      "topp_cut.read_error_4",
      "topp_cut.changed_4",
      "topp_cut.no_token_4",
      "topp_cut.token_4"
  };
  string reader_names[READER_BINS] = '{"topp_stream.landing_full"};
  string frontend_names[FRONTEND_BINS] = '{"topp_halt.descriptor", "topp_halt.completion"};

  longint unsigned buffer_hits[BUFFER_BINS];
  longint unsigned lanes_hits[LANES_BINS];
  longint unsigned hist_hits[HIST_BINS];
  longint unsigned select_hits[SELECT_BINS];
  longint unsigned reader_hits[READER_BINS];
  longint unsigned frontend_hits[FRONTEND_BINS];

  // PASSES AND HOLDS
  // A pass runs when its first beat leaves the buffer, and after a skip the
  // fine sweep leaves as pass 4. A hold is a landed beat at the head of the
  // stream that waits for the result of the pass before, counted as it
  // begins. A skip turns a waiting fine sweep into pass 4, which starts a new
  // hold. A beat of a cut pass dropped while its hold is closed is counted
  // apart.
  logic head_waits;
  logic head_dropped_closed;
  logic holding;
  pass_e held_pass;

  assign head_waits = u_buffer.beat_landed && !u_buffer.marker_due && !u_buffer.head_drop &&
      !u_buffer.head_released;
  assign head_dropped_closed = u_buffer.beat_landed && !u_buffer.marker_due &&
      u_buffer.head_drop && !u_buffer.head_released;

  initial foreach (buffer_hits[i]) buffer_hits[i] = 0;

  always @(posedge unit_clk[TOPP_UNIT_BUFFER] or negedge rst_n) begin
    if (!rst_n) begin
      holding   <= 1'b0;
      held_pass <= PASS_MAX;
    end else begin
      holding   <= head_waits;
      held_pass <= u_buffer.head_pass;
      if (u_buffer.buffer_lanes_beat_valid && !u_buffer.buffer_lanes_beat.end_marker &&
          u_buffer.buffer_lanes_beat.first) begin
        case (u_buffer.buffer_lanes_beat.pass)
          PASS_MAX: buffer_hits[PASS_1]++;
          PASS_COARSE: buffer_hits[PASS_2]++;
          PASS_FINE: buffer_hits[PASS_3]++;
          default: buffer_hits[PASS_4]++;
        endcase
      end
      if (head_waits && (!holding || held_pass != u_buffer.head_pass)) begin
        case (u_buffer.head_pass)
          PASS_COARSE: buffer_hits[HOLD_2]++;
          PASS_FINE:   buffer_hits[HOLD_3]++;
          default: begin
            if (u_buffer.head_entry.sweep == PASS_FINE) buffer_hits[HOLD_4_SKIPPED]++;
            else buffer_hits[HOLD_4]++;
          end
        endcase
      end
      if (head_dropped_closed) buffer_hits[HOLD_DROPPED]++;
    end
  end

  // CUTS OF PASS 1
  // Each unit's cut is counted on the edge that registers it.
  initial foreach (lanes_hits[i]) lanes_hits[i] = 0;

  always @(posedge unit_clk[TOPP_UNIT_LANES]) begin
    if (rst_n && u_lanes.fail) begin
      case (u_lanes.fail_status)
        STATUS_NONFINITE: lanes_hits[CUT_NONFINITE_1]++;
        STATUS_NO_FINITE: lanes_hits[CUT_NO_FINITE_1]++;
        default: lanes_hits[CUT_READ_ERROR_1]++;
      endcase
    end
  end

  // CUTS OF PASSES 2 AND 3, FORWARDING AND SCANS
  // A forward is an update of the bin that the update just ahead of it in the
  // same lane, or the one before that, is still adding.
  logic [LANES-1:0] forward_next;
  logic [LANES-1:0] forward_second;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign forward_next[lane] = u_hist.g_lane[lane].u_lane.update_valid_s3 &&
        u_hist.g_lane[lane].u_lane.forward_s4_s3;
    assign forward_second[lane] = u_hist.g_lane[lane].u_lane.update_valid_s2 &&
        u_hist.g_lane[lane].u_lane.forward_s4_s2 &&
        !(u_hist.g_lane[lane].u_lane.update_valid_s3 &&
          u_hist.g_lane[lane].u_lane.update_bin_s3 == u_hist.g_lane[lane].u_lane.update_bin_s2);
  end

  initial foreach (hist_hits[i]) hist_hits[i] = 0;

  always @(posedge unit_clk[TOPP_UNIT_HIST]) begin
    if (rst_n) begin
      if (u_hist.beat_fails) begin
        if (u_hist.beat.error) begin
          if (u_hist.beat.pass == PASS_COARSE) hist_hits[CUT_READ_ERROR_2]++;
          else hist_hits[CUT_READ_ERROR_3]++;
        end else begin
          if (u_hist.beat.pass == PASS_COARSE) hist_hits[CUT_CHANGED_2]++;
          else hist_hits[CUT_CHANGED_3]++;
        end
      end else if (u_hist.outcome_fails) begin
        if (u_hist.total_zero) hist_hits[CUT_ZERO_TOTAL_2]++;
        else hist_hits[CUT_SCAN_MISS_3]++;
      end
      if (forward_next != '0) hist_hits[FORWARD_NEXT]++;
      if (forward_second != '0) hist_hits[FORWARD_SECOND]++;
      if (u_hist.coarse_done && u_hist.done_bin == '0) hist_hits[COARSE_FIRST_BIN]++;
      if (u_hist.fine_done) begin
        if (u_hist.done_bin == '0) hist_hits[FINE_FIRST_BIN]++;
        if (u_hist.done_bin == '1) hist_hits[FINE_LAST_BIN]++;
        if (u_hist.done_bin_count > 1) hist_hits[BOUNDARY_TIE]++;
      end
    end
  end

  // CUTS OF PASS 4
  initial foreach (select_hits[i]) select_hits[i] = 0;

  always @(posedge unit_clk[TOPP_UNIT_SELECT]) begin
    if (rst_n && u_select.judge_s2 && u_select.end_s2) begin
      if (u_select.info_s2.fail) begin
        if (u_select.info_s2.fail_status == STATUS_CHANGED) select_hits[CUT_CHANGED_4]++;
        else select_hits[CUT_READ_ERROR_4]++;
      end else if (u_select.found_s2) begin
        select_hits[CUT_TOKEN_4]++;
      end else begin
        select_hits[CUT_NO_TOKEN_4]++;
      end
    end
  end

  // LANDING ROOM
  // The reader has a burst to issue and fewer than a burst's beats of the
  // landing FIFO are free, counted as the wait begins.
  logic landing_full;
  logic landing_waiting;

  assign landing_full = u_reader.u_sweep.active_valid && !u_reader.u_sweep.marker_due &&
      !u_reader.beat_room;

  initial foreach (reader_hits[i]) reader_hits[i] = 0;

  always @(posedge unit_clk[TOPP_UNIT_READER] or negedge rst_n) begin
    if (!rst_n) begin
      landing_waiting <= 1'b0;
    end else begin
      landing_waiting <= landing_full;
      if (landing_full && !landing_waiting) reader_hits[LANDING_FULL]++;
    end
  end

  // HALTS
  initial foreach (frontend_hits[i]) frontend_hits[i] = 0;

  always @(posedge clk) begin
    if (rst_n && u_frontend.halt_done) begin
      if (u_frontend.fatal_completion) frontend_hits[HALT_COMPLETION]++;
      else frontend_hits[HALT_DESCRIPTOR]++;
    end
  end

  function automatic void report(input string name, input longint unsigned hits);
    $display("bound cover %s %0d %0d", name, hits, GOAL);
  endfunction

  final begin
    foreach (buffer_hits[i]) report(buffer_names[i], buffer_hits[i]);
    foreach (lanes_hits[i]) report(lanes_names[i], lanes_hits[i]);
    foreach (hist_hits[i]) report(hist_names[i], hist_hits[i]);
    foreach (select_hits[i]) report(select_names[i], select_hits[i]);
    foreach (reader_hits[i]) report(reader_names[i], reader_hits[i]);
    foreach (frontend_hits[i]) report(frontend_names[i], frontend_hits[i]);
  end

endmodule

bind shr_topp shr_topp_cover_monitor u_cover_monitor (
    .clk     (clk),
    .rst_n   (rst_sync_n),
    .unit_clk(unit_clk)
);
