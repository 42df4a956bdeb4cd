// Stimulus for the attention engine: job contexts in memory and job items.
package shr_stim_pkg;

  import shr_dv_pkg::*;
  import shr_model_pkg::*;

  // SUMMARY PROFILES
  typedef enum int {
    SUMMARY_RANDOM,  // random bounds around zero
    SUMMARY_KEYS,  // true minimum and maximum of the hashed keys
    SUMMARY_EQUAL,  // one summary for every page
    SUMMARY_LINE_LEADERS,  // pages 16i score far above the rest
    SUMMARY_SPECIAL  // random, with zeros, subnormals, infinities and NaNs
  } shr_summary_e;

  // One context: a block table, frames with summaries, and a query.
  class shr_context;
    longint unsigned block_table;
    longint unsigned pool;
    longint unsigned query;
    longint unsigned output_addr;
    longint unsigned page_list_addr;
    int pages;
    int heads;
    int length;
    longint unsigned frames[];

    // Places the block table, frames, query, output and page list from base up.
    function void place(longint unsigned base, int pages, int heads, int length);
      this.pages = pages;
      this.heads = heads;
      this.length = length;
      block_table = base;
      query = block_table + ((4 * pages + 4095) / 4096) * 4096;
      output_addr = query + 4096;
      page_list_addr = output_addr + 4096;
      pool = page_list_addr + 4096;
    endfunction

    // Frames are a shuffle of 0 to pages - 1.
    function void build(shr_memory_image memory, shr_random rng, shr_summary_e profile,
                        bit negative_query);
      frames = new[pages];
      foreach (frames[i]) frames[i] = i;
      for (int i = pages - 1; i > 0; i--) begin
        int j;
        longint unsigned swap;
        j = rng.below(i + 1);
        swap = frames[i];
        frames[i] = frames[j];
        frames[j] = swap;
      end
      for (int page = 0; page < pages; page++) begin
        memory.write_word(block_table + 4 * page, 32'(frames[page]));
      end
      write_query(memory, rng, negative_query, profile == SUMMARY_SPECIAL);
      write_summaries(memory, rng, profile);
    endfunction

    function longint unsigned frame_addr(int page);
      return pool + 8704 * frames[page];
    endfunction

    function void write_query(shr_memory_image memory, shr_random rng, bit negative, bit special);
      for (int head = 0; head < heads; head++) begin
        for (int c = 0; c < 128; c++) begin
          logic [15:0] value;
          value = rng.bf16(124, 4, negative);
          if (special && rng.chance(3)) value = rng.special_bf16(1);
          memory.write_half(query + 256 * head + 2 * c, value);
        end
      end
    endfunction

    function void write_summaries(shr_memory_image memory, shr_random rng, shr_summary_e profile);
      shr_line_t shared[8];
      for (int beat = 0; beat < 8; beat++) shared[beat] = random_summary_beat(rng, 124, 4);
      for (int page = 0; page < pages; page++) begin
        longint unsigned base;
        base = frame_addr(page) + 8192;
        for (int beat = 0; beat < 8; beat++) begin
          shr_line_t line;
          case (profile)
            SUMMARY_EQUAL: line = shared[beat];
            SUMMARY_KEYS: line = key_summary_beat(memory, page, beat);
            SUMMARY_LINE_LEADERS: line = random_summary_beat(rng, (page % 16 == 0) ? 131 : 118, 2);
            SUMMARY_SPECIAL: begin
              line = random_summary_beat(rng, 124, 4);
              for (int i = 0; i < 32; i++) begin
                if (rng.chance(1)) line[16*i+:16] = rng.special_bf16();
              end
            end
            default: line = random_summary_beat(rng, 124, 4);
          endcase
          memory.write_line(base + 64 * beat, line);
        end
      end
    endfunction

    // Minimum in the low half at or below zero, maximum in the high half at or above.
    function shr_line_t random_summary_beat(shr_random rng, int exponent_low, int span);
      shr_line_t line;
      for (int i = 0; i < 16; i++) begin
        logic [15:0] low;
        logic [15:0] high;
        low  = rng.bf16(exponent_low, span);
        high = rng.bf16(exponent_low, span);
        if (rng.chance(80)) low[15] = 1'b1;
        if (rng.chance(80)) high[15] = 1'b0;
        if (shr_ref_fp::greater({low, 16'd0}, {high, 16'd0})) begin
          line[16*i+:16] = high;
          line[256+16*i+:16] = low;
        end else begin
          line[16*i+:16] = low;
          line[256+16*i+:16] = high;
        end
      end
      return line;
    endfunction

    function shr_line_t key_summary_beat(shr_memory_image memory, int page, int beat);
      shr_line_t line;
      int valid;
      valid = (page == pages - 1) ? length - 16 * (pages - 1) : 16;
      for (int i = 0; i < 16; i++) begin
        logic [15:0] low;
        logic [15:0] high;
        int channel;
        channel = 16 * beat + i;
        for (int token = 0; token < valid; token++) begin
          logic [15:0] key;
          key  = memory.read_half(frame_addr(page) + 256 * token + 2 * channel);
          low  = (token == 0) ? key : shr_ref_fp::min_bf16(low, key);
          high = (token == 0) ? key : shr_ref_fp::max_bf16(high, key);
        end
        line[16*i+:16] = low;
        line[256+16*i+:16] = high;
      end
      return line;
    endfunction

    // Rows at or past the valid count of the last page hold infinities and NaNs.
    function void poison_unused_rows(shr_memory_image memory);
      int valid;
      valid = length - 16 * (pages - 1);
      for (int token = valid; token < 16; token++) begin
        for (int group = 0; group < 4; group++) begin
          shr_line_t line;
          for (int i = 0; i < 32; i++) begin
            case ((token + i) % 3)
              0: line[16*i+:16] = 16'h7f80;
              1: line[16*i+:16] = 16'hff80;
              default: line[16*i+:16] = 16'h7fc1;
            endcase
          end
          memory.write_line(frame_addr(pages - 1) + 256 * token + 64 * group, line);
          memory.write_line(frame_addr(pages - 1) + 4096 + 256 * token + 64 * group, line);
        end
      end
    endfunction

    // Zeros and subnormals, or with finite_only clear also infinities and NaNs, in
    // a few key and value elements of random pages
    function void sprinkle_specials(shr_memory_image memory, shr_random rng, int count,
                                    bit finite_only);
      repeat (count) begin
        longint unsigned addr;
        shr_line_t line;
        addr = frame_addr(rng.below(pages)) + 4096 * rng.below(2) + 64 * rng.below(64);
        line = memory.read_line(addr);
        line[16*rng.below(32)+:16] = rng.special_bf16(finite_only);
        memory.write_line(addr, line);
      end
    endfunction
  endclass

  // JOB ITEM
  // One randomize() draws a job's parameters and its error injection. K, V,
  // summaries and the query stay on the seeded generator.
  typedef enum int {
    LENGTH_SHORT,  // no longer than k plus the forced pages
    LENGTH_ONE_TOKEN,  // one valid token on the last page
    LENGTH_FULL,  // last page full
    LENGTH_LONG  // at least twice k plus the forced pages
  } shr_length_class_e;

  typedef enum int {
    INJECT_NONE,
    INJECT_READ,
    INJECT_WRITE
  } shr_inject_e;

  class shr_job_item;

    // LIMITS, SET BEFORE RANDOMIZE
    int unsigned max_pages;
    int unsigned max_topk;
    int unsigned fixed_pages;  // 0, or the page count of a given context
    bit allow_append;
    bit allow_errors;

    // ATTEND
    rand bit append;
    rand int unsigned heads;
    rand int unsigned topk;
    rand shr_length_class_e length_class;
    rand int unsigned pages;
    rand int unsigned last_tokens;
    rand bit negative_query;
    rand shr_summary_e profile;
    rand bit page_list;
    rand bit irq;

    // APPEND
    rand int unsigned append_page;
    rand int unsigned append_slot;
    rand bit attend_after;  // an attend on the same context at once behind it

    // ERROR INJECTION
    rand shr_inject_e inject;
    rand bit decerr;
    rand int unsigned stream;  // read class or write point
    rand int unsigned pick;  // which burst of the stream, in percent of their count

    int unsigned length;

    function new();
      max_pages = 96;
      max_topk = 256;
      fixed_pages = 0;
      allow_append = 1;
      allow_errors = 1;
    endfunction

    constraint c_opcode {
      append dist {
        0 := 2,
        1 := 1
      };
      !allow_append -> !append;
    }

    constraint c_heads {heads inside {[1 : 4]};}

    constraint c_topk {
      topk inside {[1 : 256]};
      topk <= max_topk;
      topk dist {
        [1 : 8] :/ 45,
        [9 : 40] :/ 35,
        [41 : 255] :/ 15,
        256 := 5
      };
    }

    constraint c_length_class {
      length_class dist {
        LENGTH_SHORT := 1,
        LENGTH_ONE_TOKEN := 1,
        LENGTH_FULL := 1,
        LENGTH_LONG := 1
      };
      solve length_class before topk;
      solve topk before pages;
    }

    constraint c_pages {
      pages inside {[1 : max_pages]};
      fixed_pages != 0 -> pages == fixed_pages;
      length_class == LENGTH_SHORT -> pages <= topk + 5;
      length_class == LENGTH_ONE_TOKEN -> pages >= 2;
      length_class == LENGTH_LONG -> pages >= 2 * (topk + 5);
    }

    constraint c_last_tokens {
      last_tokens inside {[1 : 16]};
      length_class == LENGTH_ONE_TOKEN -> last_tokens == 1;
      length_class == LENGTH_FULL -> last_tokens == 16;
    }

    constraint c_query {
      negative_query dist {
        0 := 4,
        1 := 1
      };
      profile dist {
        SUMMARY_RANDOM := 4,
        SUMMARY_KEYS := 3,
        SUMMARY_EQUAL := 1,
        SUMMARY_LINE_LEADERS := 1
      };
    }

    constraint c_flags {
      page_list dist {
        0 := 1,
        1 := 1
      };
      irq dist {
        0 := 1,
        1 := 1
      };
    }

    constraint c_append {
      append_page < pages;
      append_page dist {
        0 := 1,
        [1 : 8191] :/ 3
      };
      append_slot inside {[0 : 15]};
      append_slot dist {
        0 := 1,
        [1 : 15] :/ 3
      };
      attend_after dist {
        0 := 1,
        1 := 1
      };
      solve pages before append_page;
    }

    constraint c_error {
      inject dist {
        INJECT_NONE  := 14,
        INJECT_READ  := 4,
        INJECT_WRITE := 2
      };
      !allow_errors -> inject == INJECT_NONE;
    }

    constraint c_stream {
      inject == INJECT_NONE -> stream == 0;
      inject == INJECT_READ && !append ->
      stream inside {SHR_CLASS_BT_PASS1, SHR_CLASS_BT_PASS2,
      SHR_CLASS_QUERY, SHR_CLASS_SUMMARY, SHR_CLASS_KEY, SHR_CLASS_VALUE};
      inject == INJECT_READ && append ->
      stream inside {SHR_CLASS_BT_APPEND, SHR_CLASS_APPEND_KEY, SHR_CLASS_APPEND_SUMMARY};
      inject == INJECT_WRITE && !append -> stream inside {SHR_WRITE_OUTPUT, SHR_WRITE_PAGE_LIST};
      inject == INJECT_WRITE && append -> stream == SHR_WRITE_SUMMARY;

      // streams that the job issues only in some shapes
      stream == SHR_WRITE_PAGE_LIST && inject == INJECT_WRITE -> page_list;
      stream inside {SHR_CLASS_BT_PASS1, SHR_CLASS_SUMMARY} && inject == INJECT_READ ->
      pages > topk + 5;
      stream == SHR_CLASS_APPEND_SUMMARY && inject == INJECT_READ -> append_slot != 0;
      pick inside {[0 : 99]};
      solve append before inject;
      solve inject before stream;
      solve length_class before stream;
    }

    function void post_randomize();
      length = 16 * (pages - 1) + last_tokens;
    endfunction

    function string describe();
      if (append) begin
        return $sformatf(
            "append page %0d slot %0d of %0d pages%s, error %s %0d",
            append_page,
            append_slot,
            pages,
            attend_after ? " then attend" : "",
            inject.name(),
            stream
        );
      end
      return $sformatf(
          "attend H %0d k %0d L %0d (%s, %0d pages), %s%s, error %s %0d",
          heads,
          topk,
          length,
          length_class.name(),
          pages,
          profile.name(),
          negative_query ? ", negative query" : "",
          inject.name(),
          stream
      );
    endfunction
  endclass

  // MEMORY PROFILE
  // Drawn once per batch and applied to the AXI memory model.
  class shr_memory_profile;
    rand int unsigned read_latency;
    rand int unsigned write_latency;
    rand bit backpressure;
    rand int unsigned ar_stall;  // percent of cycles each channel stalls
    rand int unsigned r_stall;
    rand int unsigned aw_stall;
    rand int unsigned w_stall;
    rand int unsigned b_stall;
    rand int unsigned aw_hold;  // percent chance per cycle of a long awready stall
    rand bit interleave;
    rand bit reorder;

    constraint c_latency {
      read_latency dist {
        [20 : 99] :/ 40,
        [100 : 299] :/ 30,
        300 := 30
      };
      write_latency inside {[1 : 80]};
    }

    constraint c_backpressure {
      backpressure dist {
        0 := 1,
        1 := 3
      };
      ar_stall inside {[0 : 60]};
      r_stall inside {[0 : 60]};
      aw_stall inside {[0 : 60]};
      w_stall inside {[0 : 60]};
      b_stall inside {[0 : 60]};
      aw_hold dist {
        0 := 3,
        [1 : 4] :/ 1
      };
      !backpressure -> aw_hold == 0;
    }

    constraint c_read_order {
      interleave dist {
        0 := 1,
        1 := 2
      };
      reorder dist {
        0 := 1,
        1 := 3
      };
    }

    function string describe();
      return $sformatf(
          "latency %0d/%0d, stalls %s AR %0d R %0d AW %0d W %0d B %0d hold %0d, %s%s",
          read_latency,
          write_latency,
          backpressure ? "on" : "off",
          ar_stall,
          r_stall,
          aw_stall,
          w_stall,
          b_stall,
          aw_hold,
          reorder ? "reordered" : "in order",
          interleave ? ", interleaved" : ""
      );
    endfunction
  endclass

endpackage
