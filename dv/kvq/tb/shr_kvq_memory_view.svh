// The model's view of the testbench memory and its error ranges.

// Write error ranges are placed on whole bursts, so the response of a burst is
// that of its first beat.
class shr_kvq_memory_view extends shr_kvq_mem_view;

  shr_memory_image memory;

  function new(shr_memory_image memory);
    this.memory = memory;
  endfunction

  virtual function shr_kvq_line_t read_line(longint unsigned addr);
    return memory.read_line(addr);
  endfunction

  virtual function logic [1:0] read_resp(longint unsigned addr);
    return memory.read_resp(addr);
  endfunction

  virtual function logic [1:0] write_resp(longint unsigned addr);
    return memory.write_resp(addr);
  endfunction

endclass
