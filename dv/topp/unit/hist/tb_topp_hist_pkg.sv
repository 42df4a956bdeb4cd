// Jobs, stream items and the reference model of the histogram unit's testbench.
package tb_topp_hist_pkg;

  import shr_topp_pkg::*;
  import shr_dv_pkg::*;

  localparam int KEYS = 1 << KEY_W;
  localparam int FINE_BINS = 1 << BIN_W;
  localparam longint unsigned Q16 = 64'd65536;

  // WEIGHTS
  // w(512n + f) = floor(R[f] / 2^n) with R[f] = round(2^(31 - f/512)).
  longint unsigned weight_table[TABLE_SIZE];
  bit weight_table_ready = 1'b0;

  function automatic longint unsigned key_weight(int key);
    if (!weight_table_ready) begin
      for (int f = 0; f < TABLE_SIZE; f++)
      weight_table[f] = longint'($floor($pow(2.0, 31.0 - real'(f) / 512.0) + 0.5));
      weight_table_ready = 1'b1;
    end
    return weight_table[key%TABLE_SIZE] >> (key / TABLE_SIZE);
  endfunction

  // T = ceil(p * Z / 2^16)
  function automatic longint unsigned target_of(int top_p, longint unsigned total);
    logic [127:0] product;
    product = 128'(top_p) * 128'(total) + 128'(Q16 - 1);
    return longint'(product >> 16);
  endfunction

  typedef enum int {
    EVENT_TOTAL,
    EVENT_NUCLEUS,
    EVENT_BIN_READY,
    EVENT_CUT,
    EVENT_SKIP
  } event_kind_e;

  function automatic string event_name(event_kind_e kind);
    case (kind)
      EVENT_TOTAL: return "total";
      EVENT_NUCLEUS: return "nucleus";
      EVENT_BIN_READY: return "bin-ready";
      EVENT_CUT: return "cut";
      default: return "skip";
    endcase
  endfunction

  // ONE OUTPUT EVENT OF THE UNIT
  class hist_event;
    event_kind_e kind;
    job_t job;
    sum_t total;
    nucleus_t nucleus;
    int cycle;

    function string text();
      case (kind)
        EVENT_TOTAL: return $sformatf("total job %0d Z %0d", job, total);
        EVENT_NUCLEUS:
        return $sformatf(
            "nucleus job %0d k* %0d (bin %0d, fine %0d) S %0d count %0d skipped %0d",
            job,
            nucleus.key_limit,
            nucleus.key_limit[KEY_W-1-:BIN_W],
            nucleus.key_limit[BIN_W-1:0],
            nucleus.weight,
            nucleus.count,
            nucleus.skipped
        );
        default: return $sformatf("%s job %0d", event_name(kind), job);
      endcase
    endfunction

    function bit same(hist_event other);
      if (kind != other.kind || job != other.job) return 1'b0;
      if (kind == EVENT_TOTAL) return total == other.total;
      if (kind == EVENT_NUCLEUS) return nucleus == other.nucleus;
      return 1'b1;
    endfunction
  endclass

  // ONE BEAT OF PASS 2 OR 3
  class hist_beat;
    lane_mask_t keyed;
    key_t key[LANES];
    longint unsigned weight[LANES];
    bit error;
    resp_t resp;
    bit changed;
  endclass

  typedef enum int {
    JOB_TOPP,
    JOB_MARKER
  } job_kind_e;

  // ONE JOB AS THE LANES SEND IT, WITH WHAT THE MODEL EXPECTS BACK
  class hist_job;
    job_kind_e kind;
    string profile;
    job_t tag;
    job_end_t marker;  // as the lanes send it
    hist_beat coarse[$];
    hist_beat fine[$];
    int top_p;
    bit target_direct;  // the testbench's selector returns target instead of ceil(p Z / 2^16)
    longint unsigned target;
    int trailing;  // beats sent after a failing beat, which the unit must ignore
    int early_marker;  // marker sent before the outcome: 1 before the target, 2 in the coarse scan, 3 after pass 3

    // expected
    int coarse_fail;  // index of the first failing beat, -1 for none
    int fine_fail;
    longint unsigned total;
    bit total_sent;
    bit skip;
    bit bin_ready;
    bit nucleus_sent;
    nucleus_t nucleus;
    bit cut;
    job_end_t end_expected;
    bin_t b1;
    int fine_stop;  // fine bin of the fine scan's stop, -1 for a miss

    // key histogram of pass 2 when none of its beats fails, for the definition
    longint unsigned key_sum[KEYS];
    int key_count[KEYS];

    function new(job_kind_e kind, string profile, job_t tag);
      this.kind = kind;
      this.profile = profile;
      this.tag = tag;
      marker = '0;
      marker.job = tag;
      marker.ran = 1'b1;
      coarse_fail = -1;
      fine_fail = -1;
      fine_stop = -1;
      target_direct = 1'b0;
      trailing = 0;
      early_marker = 0;
    endfunction

    static function int first_fail(hist_beat beats[$]);
      foreach (beats[index]) if (beats[index].error || beats[index].changed) return index;
      return -1;
    endfunction

    static function status_t fail_status(hist_beat beat);
      return beat.error ? read_status(beat.resp) : STATUS_CHANGED;
    endfunction

    // Z and the key histogram from pass 2, before the target is known.
    function void model_total();
      coarse_fail = first_fail(coarse);
      total = 0;
      foreach (key_sum[key]) begin
        key_sum[key]   = 0;
        key_count[key] = 0;
      end
      if (coarse_fail >= 0) return;
      foreach (coarse[index]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (coarse[index].keyed[lane]) begin
            key_sum[coarse[index].key[lane]] += coarse[index].weight[lane];
            key_count[coarse[index].key[lane]]++;
            total += coarse[index].weight[lane];
          end
        end
      end
    endfunction

    // The rest of the model once the target is fixed. k* by the definition:
    // the smallest key whose cumulative weight reaches T. The coarse scan
    // stops at its bin; the fine scan sums the pass-3 tokens of that bin from
    // the weight below it.
    function void model_result(output string model_error);
      longint unsigned running;
      longint unsigned below_weight;
      longint unsigned bin_weight;
      int below_count;
      int bin_count;
      int key_limit;
      longint unsigned fine_weight[FINE_BINS];
      int fine_count[FINE_BINS];
      bit same_data;

      model_error = "";
      total_sent = 1'b0;
      skip = 1'b0;
      bin_ready = 1'b0;
      nucleus_sent = 1'b0;
      cut = 1'b0;
      nucleus = '0;
      nucleus.job = tag;
      end_expected = marker;

      if (coarse_fail >= 0) begin
        cut = 1'b1;
        end_expected.status = fail_status(coarse[coarse_fail]);
        end_expected.pass = PASS_COARSE;
        end_expected.skipped = 1'b0;
        stamp_foreign();
        return;
      end
      if (total == 0) begin
        cut = 1'b1;
        end_expected.status = STATUS_CHANGED;
        end_expected.pass = PASS_COARSE;
        end_expected.skipped = 1'b0;
        stamp_foreign();
        return;
      end
      total_sent = 1'b1;
      if (!target_direct) target = target_of(top_p, total);

      key_limit = -1;
      running   = 0;
      for (int key = 0; key < KEYS && key_limit < 0; key++) begin
        running += key_sum[key];
        if (running >= target) key_limit = key;
      end
      if (key_limit < 0) begin
        model_error = $sformatf("target %0d above Z %0d", target, total);
        return;
      end
      b1 = bin_t'(key_limit >> BIN_W);

      below_weight = 0;
      below_count = 0;
      bin_weight = 0;
      bin_count = 0;
      for (int key = 0; key < KEYS; key++) begin
        if ((key >> BIN_W) < b1) begin
          below_weight += key_sum[key];
          below_count += key_count[key];
        end else if ((key >> BIN_W) == b1) begin
          bin_weight += key_sum[key];
          bin_count += key_count[key];
        end
      end

      if (bin_count == 1) begin
        skip = 1'b1;
        nucleus_sent = 1'b1;
        nucleus.key_limit = {b1, 7'h7f};
        nucleus.weight = below_weight + bin_weight;
        nucleus.count = length_t'(below_count + 1);
        nucleus.skipped = 1'b1;
        end_expected.status = STATUS_OK;
        end_expected.pass = PASS_COARSE;
        end_expected.skipped = 1'b1;
        stamp_foreign();
        return;
      end

      bin_ready = 1'b1;
      fine_fail = first_fail(fine);
      if (fine_fail >= 0) begin
        cut = 1'b1;
        end_expected.status = fail_status(fine[fine_fail]);
        end_expected.pass = PASS_FINE;
        end_expected.skipped = 1'b0;
        stamp_foreign();
        return;
      end

      foreach (fine_weight[bin]) begin
        fine_weight[bin] = 0;
        fine_count[bin]  = 0;
      end
      same_data = fine.size() == coarse.size();
      foreach (fine[index]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (same_data && index < coarse.size() &&
              (fine[index].keyed[lane] != coarse[index].keyed[lane] ||
               (fine[index].keyed[lane] && (fine[index].key[lane] != coarse[index].key[lane] ||
                fine[index].weight[lane] != coarse[index].weight[lane]))))
            same_data = 1'b0;
          if (fine[index].keyed[lane] && fine[index].key[lane][KEY_W-1-:BIN_W] == b1) begin
            fine_weight[fine[index].key[lane][BIN_W-1:0]] += fine[index].weight[lane];
            fine_count[fine[index].key[lane][BIN_W-1:0]]++;
          end
        end
      end

      running   = below_weight;
      fine_stop = -1;
      for (int bin = 0; bin < FINE_BINS && fine_stop < 0; bin++) begin
        running += fine_weight[bin];
        below_count += fine_count[bin];
        if (running >= target) fine_stop = bin;
      end
      if (fine_stop < 0) begin
        cut = 1'b1;
        end_expected.status = STATUS_CHANGED;
        end_expected.pass = PASS_FINE;
        end_expected.skipped = 1'b0;
        stamp_foreign();
        return;
      end
      nucleus_sent = 1'b1;
      nucleus.key_limit = {b1, bin_t'(fine_stop)};
      nucleus.weight = running;
      nucleus.count = length_t'(below_count);
      nucleus.skipped = 1'b0;
      end_expected.status = STATUS_OK;
      end_expected.pass = PASS_FINE;
      end_expected.skipped = 1'b0;
      stamp_foreign();

      // With the same tokens in both passes the scans must give the
      // definition's k*, S and count.
      if (same_data) begin
        longint unsigned weight_upto;
        int count_upto;
        weight_upto = 0;
        count_upto  = 0;
        for (int key = 0; key <= key_limit; key++) begin
          weight_upto += key_sum[key];
          count_upto += key_count[key];
        end
        if (nucleus.key_limit != key_t'(key_limit) || nucleus.weight != weight_upto ||
            nucleus.count != length_t'(count_upto))
          model_error = $sformatf(
              "bin scans give k* %0d S %0d count %0d, the definition k* %0d S %0d count %0d",
              nucleus.key_limit,
              nucleus.weight,
              nucleus.count,
              key_limit,
              weight_upto,
              count_upto
          );
      end
    endfunction

    // A marker that already carries a status passes unchanged.
    function void stamp_foreign();
      if (marker.status != STATUS_OK) end_expected = marker;
    endfunction

    // Events in the order the unit gives them, skip and nucleus together.
    function void expected_events(ref hist_event events[$]);
      hist_event item;
      events.delete();
      if (total_sent) begin
        item = new();
        item.kind = EVENT_TOTAL;
        item.job = tag;
        item.total = total;
        events.push_back(item);
      end
      if (skip) begin
        item = new();
        item.kind = EVENT_SKIP;
        item.job = tag;
        events.push_back(item);
      end
      if (bin_ready) begin
        item = new();
        item.kind = EVENT_BIN_READY;
        item.job = tag;
        events.push_back(item);
      end
      if (nucleus_sent) begin
        item = new();
        item.kind = EVENT_NUCLEUS;
        item.job = tag;
        item.nucleus = nucleus;
        events.push_back(item);
      end
      if (cut) begin
        item = new();
        item.kind = EVENT_CUT;
        item.job = tag;
        events.push_back(item);
      end
    endfunction
  endclass

  // SCENARIO
  // Jobs in stream order, each from a named profile.
  class hist_scenario;
    shr_random rng;
    hist_job jobs[$];
    int next_tag;

    function new(longint unsigned seed);
      rng = new(seed);
      next_tag = 0;
    endfunction

    function job_t take_tag();
      job_t tag;
      tag = job_t'(next_tag);
      next_tag = (next_tag + 1) % JOBS;
      return tag;
    endfunction

    function key_t random_key(int mode);
      case (mode)
        0: return key_t'(rng.below(KEYS));
        1: return key_t'(rng.below(rng.chance(50) ? 512 : 4096));
        2: return key_t'(rng.below(8) * 1500 + rng.below(3));
        default: return key_t'(rng.below(300));
      endcase
    endfunction

    // Lanes that are not keyed carry garbage keys and weights, which the unit
    // must ignore.
    function hist_beat random_beat(int keyed_percent, int mode);
      hist_beat beat;
      beat = new();
      for (int lane = 0; lane < LANES; lane++) begin
        beat.keyed[lane] = rng.chance(keyed_percent);
        if (beat.keyed[lane]) begin
          beat.key[lane] = random_key(mode);
          beat.weight[lane] = key_weight(beat.key[lane]);
        end else begin
          beat.key[lane] = key_t'(rng.next());
          beat.weight[lane] = longint'(32'(rng.next()));
        end
      end
      beat.error = 1'b0;
      beat.changed = 1'b0;
      beat.resp = resp_t'(rng.below(4));
      return beat;
    endfunction

    static function hist_beat copy_beat(hist_beat from);
      hist_beat beat;
      beat = new();
      beat.keyed = from.keyed;
      beat.key = from.key;
      beat.weight = from.weight;
      beat.error = from.error;
      beat.resp = from.resp;
      beat.changed = from.changed;
      return beat;
    endfunction

    function void set_token(hist_beat beat, int lane, int key);
      beat.keyed[lane] = 1'b1;
      beat.key[lane] = key_t'(key);
      beat.weight[lane] = key_weight(key);
    endfunction

    function void copy_fine(hist_job job);
      job.fine.delete();
      foreach (job.coarse[index]) job.fine.push_back(copy_beat(job.coarse[index]));
    endfunction

    function hist_job new_topp(string profile);
      hist_job job;
      job = new(JOB_TOPP, profile, take_tag());
      job.marker.pass = pass_e'(rng.below(2));
      job.marker.argmax = token_t'(rng.next());
      job.marker.max = fp32_t'(rng.next());
      job.top_p = rng.range(1, 65536);
      return job;
    endfunction

    // Target inside the weight of one key, so that k* is that key. The table
    // gives no weight to most keys of the last four coarse bins, and the unit
    // takes any weight, so such a key gets a small one here where a scan must
    // stop at it.
    function void aim_at(hist_job job, int key);
      longint unsigned below;
      job.model_total();
      if (job.key_sum[key] == 0) begin
        foreach (job.coarse[index]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (job.coarse[index].keyed[lane] && job.coarse[index].key[lane] == key_t'(key))
              job.coarse[index].weight[lane] = longint'(rng.range(1, 1000));
          end
        end
        job.model_total();
      end
      below = 0;
      for (int other = 0; other < key; other++) below += job.key_sum[other];
      job.target_direct = 1'b1;
      job.target = below + 1 + longint'(rng.next() % job.key_sum[key]);
    endfunction

    function void add_random(int beats = 0);
      hist_job job;
      int mode;
      int keyed_percent;
      job = new_topp("random");
      if (beats == 0) beats = rng.chance(20) ? 1 : rng.range(2, 48);
      mode = rng.below(4);
      keyed_percent = rng.chance(20) ? 100 : rng.range(30, 95);
      repeat (beats) job.coarse.push_back(random_beat(keyed_percent, mode));
      set_token(job.coarse[0], 0, int'(random_key(mode)));
      copy_fine(job);
      case (rng.below(
          6
      ))
        0: job.top_p = 1;
        1: job.top_p = 65536;
        2: job.top_p = 58982;
        default: ;
      endcase
      jobs.push_back(job);
    endfunction

    // Tokens all over the key range, with k* placed at one key and at least
    // two tokens in its coarse bin, so both scans run.
    function hist_job stop_job(string profile, int coarse_bin, int fine_bin);
      hist_job job;
      int key;
      int beats;
      job   = new_topp(profile);
      key   = coarse_bin * FINE_BINS + fine_bin;
      beats = rng.range(2, 10);
      repeat (beats) job.coarse.push_back(random_beat(rng.range(20, 80), rng.below(4)));
      set_token(job.coarse[rng.below(beats)], rng.below(LANES), key);
      set_token(job.coarse[rng.below(beats)], rng.below(LANES), coarse_bin * FINE_BINS + rng.below(
                FINE_BINS));
      set_token(job.coarse[0], 0, key);
      set_token(job.coarse[beats-1], LANES - 1, coarse_bin * FINE_BINS + rng.below(FINE_BINS));
      aim_at(job, key);
      copy_fine(job);
      return job;
    endfunction

    function void add_stop(int coarse_bin, int fine_bin);
      jobs.push_back(stop_job("stop", coarse_bin, fine_bin));
    endfunction

    // One token alone in its coarse bin and the target inside it.
    function void add_skip(int coarse_bin);
      hist_job job;
      int beats;
      int key;
      job   = new_topp("skip");
      beats = rng.range(1, 8);
      repeat (beats) job.coarse.push_back(random_beat(rng.range(20, 90), rng.below(4)));
      foreach (job.coarse[index]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (job.coarse[index].keyed[lane] &&
              job.coarse[index].key[lane][KEY_W-1-:BIN_W] == bin_t'(coarse_bin))
            set_token(job.coarse[index], lane, ((coarse_bin + 1 + rng.below(BINS - 1
                      )) % BINS) * FINE_BINS + rng.below(FINE_BINS));
        end
      end
      key = coarse_bin * FINE_BINS + rng.below(FINE_BINS);
      set_token(job.coarse[rng.below(beats)], rng.below(LANES), key);
      aim_at(job, key);
      copy_fine(job);
      jobs.push_back(job);
    endfunction

    // Pass 3 sees other tokens in bin b1 than pass 2 did, with no changed flag
    // (logits that fell). Either every token of b1 leaves it, so the fine scan
    // misses, or the tokens move to higher keys in the bin.
    function void add_moved(int coarse_bin, bit leave);
      hist_job job;
      job = stop_job(leave ? "miss" : "moved", coarse_bin, rng.below(FINE_BINS));
      foreach (job.fine[index]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (job.fine[index].keyed[lane] &&
              job.fine[index].key[lane][KEY_W-1-:BIN_W] == bin_t'(coarse_bin)) begin
            if (leave && rng.chance(50)) job.fine[index].keyed[lane] = 1'b0;
            else if (leave) set_token(job.fine[index], lane, ((coarse_bin + 1) % BINS) * FINE_BINS);
            else
              set_token(job.fine[index], lane, int'(job.fine[index].key[lane]) + rng.below(
                        FINE_BINS - int'(job.fine[index].key[lane][BIN_W-1:0])));
          end
        end
      end
      jobs.push_back(job);
    endfunction

    // A failing beat first, in the middle or last (place 0, 1 or 2, or at
    // random), in pass 2 or 3, then up to six more beats of the pass that must
    // be ignored.
    function void add_fail(bit in_fine, int place = -1);
      hist_job job;
      int where;
      job = stop_job(in_fine ? "fail-fine" : "fail-coarse", rng.below(BINS), rng.below(FINE_BINS));
      where = place < 0 ? rng.below(3) : place;
      if (in_fine) where = where == 0 ? 0 : where == 1 ? job.fine.size() / 2 : job.fine.size() - 1;
      else where = where == 0 ? 0 : where == 1 ? job.coarse.size() / 2 : job.coarse.size() - 1;
      case (rng.below(
          4
      ))
        0: begin
          if (in_fine) job.fine[where].changed = 1'b1;
          else job.coarse[where].changed = 1'b1;
        end
        1: begin
          if (in_fine) job.fine[where].error = 1'b1;
          else job.coarse[where].error = 1'b1;
        end
        default: begin
          if (in_fine) begin
            job.fine[where].error   = 1'b1;
            job.fine[where].changed = rng.chance(50);
          end else begin
            job.coarse[where].error   = 1'b1;
            job.coarse[where].changed = rng.chance(50);
          end
        end
      endcase
      if (in_fine) job.fine[where].resp = rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
      else job.coarse[where].resp = rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
      // later beats may carry flags of their own, which must not count
      if (rng.chance(30)) begin
        if (in_fine && where + 1 < job.fine.size()) job.fine[where+1].error = 1'b1;
        if (!in_fine && where + 1 < job.coarse.size()) job.coarse[where+1].changed = 1'b1;
      end
      job.trailing = rng.below(7);
      // the coarse failure is judged before the target, so no target is aimed
      if (!in_fine) job.target_direct = 1'b0;
      jobs.push_back(job);
    endfunction

    function void add_zero();
      hist_job job;
      job = new_topp("zero");
      repeat (rng.range(1, 6)) job.coarse.push_back(random_beat(0, 0));
      copy_fine(job);
      jobs.push_back(job);
    endfunction

    // Every lane keyed on every beat, with the same bin one to four beats
    // apart, on both levels.
    function void add_same_bin();
      hist_job job;
      int coarse_bin;
      int fine[4];
      int pattern;
      job = new_topp("same-bin");
      coarse_bin = rng.below(BINS);
      foreach (fine[index]) fine[index] = rng.below(FINE_BINS);
      repeat (rng.range(12, 40)) job.coarse.push_back(random_beat(0, 0));
      for (int lane = 0; lane < LANES; lane++) begin
        pattern = (lane + rng.below(2)) % 5;
        foreach (job.coarse[index]) begin
          int choice;
          case (pattern)
            0: choice = 0;
            1: choice = index % 2;
            2: choice = index % 3;
            3: choice = index % 4;
            default: choice = rng.below(4);
          endcase
          set_token(job.coarse[index], lane, coarse_bin * FINE_BINS + fine[choice]);
        end
      end
      aim_at(job, coarse_bin * FINE_BINS + fine[rng.below(4)]);
      copy_fine(job);
      jobs.push_back(job);
    endfunction

    // 16,384 beats of key 0 in every lane: each lane's bin 0 reaches
    // 16,384 x 2^31, Z = 2^49 and the nucleus holds all 262,144 tokens.
    function void add_widest();
      hist_job  job;
      hist_beat beat;
      job = new_topp("widest");
      for (int index = 0; index < V_MAX / LANES; index++) begin
        beat = new();
        beat.keyed = '1;
        for (int lane = 0; lane < LANES; lane++) begin
          beat.key[lane] = '0;
          beat.weight[lane] = key_weight(0);
        end
        beat.error = 1'b0;
        beat.changed = 1'b0;
        beat.resp = RESP_OKAY;
        job.coarse.push_back(beat);
      end
      job.fine  = job.coarse;
      job.top_p = 65536;
      jobs.push_back(job);
    endfunction

    // Jobs that send the histogram their end marker alone: greedy, failed
    // validation, failed in pass 1.
    function void add_marker_only();
      hist_job job;
      job = new(JOB_MARKER, "marker", take_tag());
      job.marker.pass = PASS_MAX;
      job.marker.argmax = token_t'(rng.next());
      job.marker.max = fp32_t'(rng.next());
      case (rng.below(
          4
      ))
        0: job.marker.status = STATUS_OK;
        1: begin
          job.marker.status = status_t'(rng.range(1, 6));
          job.marker.ran = 1'b0;
          job.marker.argmax = '0;
          job.marker.max = '0;
        end
        2: job.marker.status = rng.chance(50) ? STATUS_NONFINITE : STATUS_NO_FINITE;
        default: job.marker.status = rng.chance(50) ? STATUS_READ_SLVERR : STATUS_READ_DECERR;
      endcase
      job.end_expected = job.marker;
      jobs.push_back(job);
    endfunction

    // A job that reached the histogram but whose marker already carries a
    // status leaves it unchanged.
    function void add_foreign();
      add_random();
      jobs[$].profile = "foreign";
      jobs[$].marker.status = STATUS_NONFINITE;
    endfunction

    // The end marker of a job that has no beat left to send, sent while the
    // unit still finishes its last level: the end must wait for the outcome.
    function void add_early_marker();
      case (rng.below(
          3
      ))
        0, 1: begin
          add_skip(rng.below(BINS));
          jobs[$].early_marker = rng.range(1, 2);
        end
        default: begin
          add_moved(rng.below(BINS), rng.chance(30));
          jobs[$].early_marker = 3;
        end
      endcase
      jobs[$].profile = "early-marker";
    endfunction

    function void add_mix(int count);
      repeat (count) begin
        case (rng.below(
            16
        ))
          0, 1, 2, 3: add_random();
          4: add_stop(rng.below(BINS), rng.below(FINE_BINS));
          5: add_skip(rng.below(BINS));
          6: add_moved(rng.below(BINS), 1'b1);
          7: add_moved(rng.below(BINS), 1'b0);
          8: add_fail(1'b0);
          9: add_fail(1'b1);
          10: add_zero();
          11: add_same_bin();
          12: add_foreign();
          13: add_early_marker();
          default: add_marker_only();
        endcase
      end
    endfunction
  endclass

endpackage
