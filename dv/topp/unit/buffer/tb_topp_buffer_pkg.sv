// Job plans, phases and expected stream items of the stream buffer's testbench.
package tb_topp_buffer_pkg;

  import shr_topp_pkg::*;
  import shr_dv_pkg::*;

  localparam int NEVER = 32'h7fff_ffff;

  typedef enum int {
    KIND_SAMPLE,
    KIND_GREEDY,
    KIND_FAILED
  } job_kind_e;

  // How a job is cut: at a delivered beat, instead of a hold release, at a time after dispatch
  // whatever the stream holds, or after its end marker has been delivered.
  typedef enum int {
    CUT_NONE,
    CUT_AT_BEAT,
    CUT_HELD,
    CUT_TIMED,
    CUT_LATE
  } cut_mode_e;

  // Event ports that the testbench drives for the lanes, histogram and selector
  typedef enum int {
    PORT_MAX_READY,
    PORT_BIN_READY,
    PORT_SAMPLE_READY,
    PORT_LANES_CUT,
    PORT_HIST_CUT,
    PORT_SELECT_CUT,
    PORT_SKIP
  } port_e;
  localparam int PORTS = 7;

  localparam int UNIT_LANES = 1;
  localparam int UNIT_HIST = 2;
  localparam int UNIT_SELECT = 4;

  // PHASE SETTINGS
  class phase_settings;
    string name;
    int jobs;
    int latency_min;  // cycles from a burst's push to its first beat, past the first
    int latency_max;
    int gap_percent;  // R cycles left empty with a beat ready
    int desc_percent;  // cycles that post a descriptor read
    int error_percent;  // beats answered SLVERR or DECERR
    int hold_min;  // cycles from the end of a pass to the release of the next
    int hold_max;
    int cut_percent;
    int skip_percent;
    int greedy_percent;
    int failed_percent;
    int short_percent;  // rows of one to four beats
    int row_min;
    int row_max;
    int issue_percent;  // cycles in which the reader pushes when it can
    bit check_rate;  // a pass landed whole before its release leaves at one beat a cycle

    function new(string name, int jobs);
      this.name = name;
      this.jobs = jobs;
      latency_min = 0;
      latency_max = 4;
      gap_percent = 0;
      desc_percent = 1;
      error_percent = 0;
      hold_min = 1;
      hold_max = 8;
      cut_percent = 0;
      skip_percent = 0;
      greedy_percent = 10;
      failed_percent = 5;
      short_percent = 30;
      row_min = 5;
      row_max = 40;
      issue_percent = 100;
      check_rate = 1'b0;
    endfunction
  endclass

  // ONE JOB
  class job_plan;
    int index;
    job_t tag;
    job_kind_e kind;
    status_t status;
    int row_beats;
    int start_offset;  // beats from the row's start to the 512-byte boundary before it
    lane_mask_t last_mask;
    bit skip;
    cut_mode_e cut_mode;
    pass_e cut_pass;  // sweep of the beat, or the held pass
    int cut_beat;
    int cut_delay;
    int cut_units;
    bit cut_on_error;  // the judging unit cuts on a delivered error beat
    int hold_delay[4];  // per released pass
    int reader_latency;  // cycles before the reader stops on a cut or skip
    bit check_rate;

    // progress
    int dispatch_cycle;
    int cut_cycle;  // first cut pulse
    int skip_cycle;
    int release_cycle[4];
    bit dropped_any;
    bit done;  // end marker delivered
    int pending;  // scheduled events not yet driven
    int first_delivery[4];
    int last_delivery[4];
    int delivered[4];  // per delivered pass
    int last_accept[4];  // per sweep
    int sweep_beats[4];  // per sweep, beats pushed
    int sweep_landed[4];  // per sweep, beats accepted

    function new();
      dispatch_cycle = NEVER;
      cut_cycle = NEVER;
      skip_cycle = NEVER;
      dropped_any = 1'b0;
      done = 1'b0;
      pending = 0;
      foreach (release_cycle[pass]) begin
        release_cycle[pass] = NEVER;
        first_delivery[pass] = NEVER;
        last_delivery[pass] = 0;
        delivered[pass] = 0;
        last_accept[pass] = 0;
        sweep_beats[pass] = 0;
        sweep_landed[pass] = 0;
      end
    endfunction

    function int sweeps();
      case (kind)
        KIND_SAMPLE: return 4;
        KIND_GREEDY: return 1;
        default: return 0;
      endcase
    endfunction

    function string describe();
      return $sformatf(
          "job %0d (tag %0d, kind %0d, %0d beats, skip %0d, cut mode %0d)",
          index,
          tag,
          kind,
          row_beats,
          skip,
          cut_mode
      );
    endfunction
  endclass

  // ONE ITEM OF THE STREAM
  // A logits beat of a pushed burst, or an end marker, in push order.
  class stream_item;
    job_plan job;
    bit marker;
    pass_e sweep;
    int beat;
    int burst_first;  // first beat of its burst
    bit first;
    bit last;  // last beat of the row
    bit burst_last;  // rlast
    lane_mask_t mask;
    data_t data;
    resp_t resp;
    int accept_cycle;
    int free_cycle;

    function new();
      accept_cycle = NEVER;
      free_cycle   = NEVER;
    endfunction

    function string describe();
      if (marker) return $sformatf("end marker of %s", job.describe());
      return $sformatf("sweep %0d beat %0d of %s", sweep, beat, job.describe());
    endfunction
  endclass

  // ONE SCHEDULED PULSE
  class pulse_event;
    int due;
    job_plan job;
  endclass

endpackage
