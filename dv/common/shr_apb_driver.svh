// APB4 requester with a wait limit.

class shr_apb_driver;

  virtual shr_apb_if vif;
  shr_error_sink scoreboard;
  int wait_limit;
  longint unsigned last_completion;  // cycle count at the end of the last access

  function new(virtual shr_apb_if vif, shr_error_sink scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
    wait_limit = 64;
  endfunction

  task idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  // Setup phase on the next edge, access phase until pready.
  task access (bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
               output logic [31:0] read_data, output bit slverr, input bit start_now = 0);
    int waited;
    if (!start_now) @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= data;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'($urandom_range(0, 7));
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < wait_limit);
    if (vif.pready !== 1'b1) begin
      scoreboard.error($sformatf("APB access to %h got no pready in %0d cycles", addr, wait_limit));
    end
    read_data = vif.prdata;
    slverr = vif.pslverr;
    idle();
  endtask

  task write(logic [11:0] addr, logic [31:0] data, bit expect_error = 0);
    logic [31:0] unused;
    bit slverr;
    access (1, addr, data, 4'hf, unused, slverr);
    if (slverr !== expect_error) begin
      scoreboard.error($sformatf("APB write %h to %h answered pslverr %0b", data, addr, slverr));
    end
  endtask

  task write_strobe(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit expect_error);
    logic [31:0] unused;
    bit slverr;
    access (1, addr, data, strb, unused, slverr);
    if (slverr !== expect_error) begin
      scoreboard.error(
          $sformatf(
          "APB write %h to %h with strobes %b answered pslverr %0b", data, addr, strb, slverr));
    end
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit slverr;
    access (0, addr, 32'd0, 4'h0, data, slverr);
    if (slverr !== expect_error) begin
      scoreboard.error($sformatf("APB read of %h answered pslverr %0b", addr, slverr));
    end
  endtask

  task check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      scoreboard.error(
          $sformatf("register %h reads %h, expected %h under mask %h", addr, data, expected, mask));
    end
  endtask

endclass
