// Memory as the model sees it: line contents and the response of each access.
virtual class shr_kvq_mem_view;

  // Contents of the 64-byte line at addr (aligned).
  pure virtual function shr_kvq_line_t read_line(longint unsigned addr);

  // Response to a read beat of the line at addr.
  pure virtual function logic [1:0] read_resp(longint unsigned addr);

  // Response to a write burst whose first beat is at addr.
  pure virtual function logic [1:0] write_resp(longint unsigned addr);

endclass
