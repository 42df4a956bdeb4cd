// Named cover points, counted by the scoreboard and monitors and printed at the end.
class shr_coverage;

  int hits[string];

  // Every point of the test plan starts at zero so that a miss shows.
  function new();
    string names[$];
    names = '{
        "attend_pass1",
        "attend_full_select",
        "heads_1",
        "heads_2",
        "heads_3",
        "heads_4",
        "topk_1",
        "topk_256",
        "last_page_one_token",
        "last_page_full",
        "page_list",
        "irq_flag",
        "nan_score",
        "tie_at_selection_edge",
        "negative_query",
        "selected_pages_on_new_lines",
        "append_slot_0",
        "append_slot_nonzero",
        "append_then_read_same_frame",
        "validation_error",
        "read_error_pass1",
        "read_error_pass2",
        "read_error_append",
        "address_fault",
        "write_error_output",
        "write_error_page_list",
        "read_slverr",
        "read_decerr",
        "r_beats_interleaved",
        "r_bursts_reordered",
        "rready_low",
        "ar_stalled",
        "w_stalled",
        "aw_stalled",
        "w_ahead_of_aw",
        "jobs_overlapping",
        "doorbell_during_completion",
        "reset_mid_traffic"
    };
    foreach (names[i]) hits[names[i]] = 0;
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) hits[name] = 0;
    hits[name]++;
  endfunction

  // Points a job covers, from the model's view of it.
  function void sample_job(shr_ref_job job);
    shr_descriptor d;
    d = job.descriptor;
    if (job.status inside {[8'h01 : 8'h06]}) hit("validation_error");
    if (job.status == 8'h08) hit("address_fault");
    if (job.status inside {[8'h11 : 8'h15], [8'h21 : 8'h25]}) hit("read_error_pass1");
    if (job.status inside {8'h12, 8'h16, 8'h17, 8'h22, 8'h26, 8'h27}) hit("read_error_pass2");
    if (job.status inside {8'h13, 8'h18, 8'h19, 8'h23, 8'h28, 8'h29}) hit("read_error_append");
    if (job.status inside {[8'h10 : 8'h1f]}) hit("read_slverr");
    if (job.status inside {[8'h20 : 8'h2f]}) hit("read_decerr");
    if (job.status inside {8'h31, 8'h41}) hit("write_error_output");
    if (job.status inside {8'h33, 8'h43}) hit("write_error_page_list");
    if (d.irq) hit("irq_flag");
    if (d.opcode == 4'd2 && job.status == 8'h00) begin
      hit(d.append_slot == 0 ? "append_slot_0" : "append_slot_nonzero");
    end
    if (!job.is_attend() || job.status inside {[8'h01 : 8'h06]}) return;
    hit(job.full_select ? "attend_full_select" : "attend_pass1");
    hit($sformatf("heads_%0d", d.heads));
    if (d.topk == 1) hit("topk_1");
    if (d.topk == 256) hit("topk_256");
    if (d.page_list) hit("page_list");
    if (job.negative_query_channels == 128 * int'(d.heads)) hit("negative_query");
    if (job.last_tokens == 1) hit("last_page_one_token");
    if (job.last_tokens == 16) hit("last_page_full");
    foreach (job.scores[page]) begin
      if (shr_ref_fp::kind_of(job.scores[page]) == shr_ref_fp::KIND_NAN) begin
        hit("nan_score");
        break;
      end
    end
    sample_selection(job);
  endfunction

  function void sample_selection(shr_ref_job job);
    logic [31:0] weakest;
    int weakest_page;
    int lines;
    int previous_line;
    if (job.full_select || job.selected.size() < 6) return;

    // a page left out with the same score as the weakest selected one
    weakest_page = job.selected[1];
    foreach (job.selected[i]) begin
      int page;
      page = job.selected[i];
      if (page == 0 || page >= job.pages - 4) continue;
      if (shr_ref_fp::ranks_above(job.scores[weakest_page], weakest_page, job.scores[page], page))
        weakest_page = page;
    end
    weakest = job.scores[weakest_page];
    foreach (job.scores[page]) begin
      if (job.scores[page] == weakest && page > weakest_page) begin
        hit("tie_at_selection_edge");
        break;
      end
    end

    // every scanned page on a block-table line of its own
    lines = 0;
    previous_line = -1;
    foreach (job.selected[i]) begin
      if (job.selected[i] / 16 != previous_line) lines++;
      previous_line = job.selected[i] / 16;
    end
    if (lines >= job.selected.size() - 4) hit("selected_pages_on_new_lines");
  endfunction

  function void report(string test_name);
    string line;
    line = "";
    foreach (hits[name]) line = {line, $sformatf(" %s=%0d", name, hits[name])};
    $display("%s: cover%s", test_name, line);
  endfunction

endclass
