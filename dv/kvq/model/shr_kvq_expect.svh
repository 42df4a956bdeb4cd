// Outcome of one quantize job as the model predicts it.
class shr_kvq_expect;

  // RECORD FIELDS
  logic [31:0] cookie;
  logic [3:0] opcode;
  int unsigned desc_index;
  logic [7:0] status;
  int unsigned pages;  // PAGES of the record
  bit nonfinite;
  bit irq;

  // HOW THE JOB ENDED
  int unsigned page_count;  // n of the descriptor, 0 after a validation failure
  int unsigned read_fail_page;  // lowest page with a read failure, page_count when none
  logic [7:0] read_fail_status;
  int unsigned write_fail_page;  // lowest page with a failing write burst, page_count when none
  logic [7:0] write_fail_status;

  // MEMORY
  // Lines the job must write, in write order; a later line to the same address
  // lands last. Lines in an undefined range are left out, and a range holds
  // no defined content even where an earlier page wrote it.
  shr_kvq_write_t lines[$];
  shr_kvq_range_t undefined[$];
  // Lines that may be written, with the data they hold if they are: the K codes
  // of a page whose V read failed. They lie inside an undefined range too.
  shr_kvq_write_t optional_lines[$];

  function new();
    status = '0;
    pages = 0;
    nonfinite = 1'b0;
    page_count = 0;
    read_fail_page = 0;
    read_fail_status = '0;
    write_fail_page = 0;
    write_fail_status = '0;
  endfunction

  // Completion record for the descriptor at ring index desc_index.
  function shr_kvq_line_t record(int unsigned index);
    shr_kvq_line_t line;
    line = '0;
    line[31:0] = cookie;
    line[32+:8] = status;
    line[32+8+:4] = opcode;
    line[32+16+:16] = 16'(index);
    line[64+:16] = 16'(pages);
    line[64+16] = nonfinite;
    return line;
  endfunction

  function shr_kvq_line_t record_line();
    return record(desc_index);
  endfunction

  function bit is_undefined(longint unsigned addr);
    foreach (undefined[i]) begin
      if (addr >= undefined[i].first && addr < undefined[i].first + undefined[i].bytes) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Final content of every line the job must write, by address.
  function void final_lines(ref shr_kvq_line_t contents[longint unsigned]);
    foreach (lines[i]) contents[lines[i].addr] = lines[i].data;
  endfunction

endclass
