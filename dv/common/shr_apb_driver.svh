// APB4 requester with a wait limit.

// REGISTER OFFSETS
localparam logic [11:0] SHR_REG_ID = 12'h000;
localparam logic [11:0] SHR_REG_VERSION = 12'h004;
localparam logic [11:0] SHR_REG_CTRL = 12'h008;
localparam logic [11:0] SHR_REG_STATUS = 12'h00c;
localparam logic [11:0] SHR_REG_DESC_BASE_LO = 12'h010;
localparam logic [11:0] SHR_REG_DESC_BASE_HI = 12'h014;
localparam logic [11:0] SHR_REG_DESC_SIZE = 12'h018;
localparam logic [11:0] SHR_REG_DESC_HEAD = 12'h01c;
localparam logic [11:0] SHR_REG_DESC_TAIL = 12'h020;
localparam logic [11:0] SHR_REG_COMP_BASE_LO = 12'h024;
localparam logic [11:0] SHR_REG_COMP_BASE_HI = 12'h028;
localparam logic [11:0] SHR_REG_COMP_SIZE = 12'h02c;
localparam logic [11:0] SHR_REG_COMP_HEAD = 12'h030;
localparam logic [11:0] SHR_REG_COMP_TAIL = 12'h034;
localparam logic [11:0] SHR_REG_IRQ_STATUS = 12'h040;
localparam logic [11:0] SHR_REG_IRQ_ENABLE = 12'h044;
localparam logic [11:0] SHR_REG_ERR_ADDR_LO = 12'h050;
localparam logic [11:0] SHR_REG_ERR_ADDR_HI = 12'h054;
localparam logic [11:0] SHR_REG_ERR_INFO = 12'h058;
localparam logic [11:0] SHR_REG_FATAL_INFO = 12'h05c;
localparam logic [11:0] SHR_REG_PERF_PASS1 = 12'h060;
localparam logic [11:0] SHR_REG_PERF_PASS2 = 12'h064;
localparam logic [11:0] SHR_REG_PERF_READ_BEATS = 12'h068;
localparam logic [11:0] SHR_REG_PERF_JOBS = 12'h06c;

class shr_apb_driver;

  virtual shr_apb_if vif;
  shr_scoreboard scoreboard;
  int wait_limit;
  longint unsigned last_completion;  // cycle count at the end of the last access

  function new(virtual shr_apb_if vif, shr_scoreboard scoreboard);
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
