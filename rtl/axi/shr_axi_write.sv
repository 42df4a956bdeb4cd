// Write path: round-robin choice between whole client bursts, AW and W queues, B routing.
module shr_axi_write
  import shr_pkg::*;
#(
    parameter int unsigned AW_DEPTH = 2,
    parameter int unsigned W_DEPTH = 3,
    parameter int unsigned ROUTE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // CLIENTS
    input  logic     [WCLIENTS-1:0] client_write_valid,
    output logic     [WCLIENTS-1:0] write_client_ready,
    input  wr_beat_t [WCLIENTS-1:0] client_write_beat,
    output logic     [WCLIENTS-1:0] write_client_b_valid,
    output resp_t                   write_client_b_resp,

    // AXI WRITE CHANNELS
    output logic  [  ID_W-1:0] m_axi_awid,
    output addr_t              m_axi_awaddr,
    output logic  [       7:0] m_axi_awlen,
    output logic  [       2:0] m_axi_awsize,
    output logic  [       1:0] m_axi_awburst,
    output logic  [       3:0] m_axi_awcache,
    output logic  [       2:0] m_axi_awprot,
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output data_t              m_axi_wdata,
    output logic  [STRB_W-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    input  resp_t              m_axi_bresp,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,

    // ERROR AND BUSY
    output logic     write_error_valid,
    output resp_t    write_error_resp,
    output wclient_e write_error_client,
    output job_t     write_error_job,
    output addr_t    write_error_addr,
    output logic     write_busy_next
);

  localparam int unsigned CLIENT_W = $clog2(WCLIENTS);
  localparam int unsigned AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned ROUTE_COUNT_W = $clog2(ROUTE_DEPTH + 1);

  typedef struct packed {
    addr_t addr;
    len_t  len;
  } aw_entry_t;

  typedef struct packed {
    logic  last;
    data_t data;
  } w_entry_t;

  typedef struct packed {
    wclient_e client;
    job_t job;
    addr_t addr;
  } route_entry_t;

  // BEATS TAKEN
  logic burst_active;
  wclient_e burst_client;
  logic beat_accept;
  logic beat_last;
  data_t beat_data;
  logic burst_end;

  assign beat_accept = |(client_write_valid & write_client_ready);
  assign beat_last   = client_write_beat[burst_client].last;
  assign beat_data   = client_write_beat[burst_client].data;
  assign burst_end   = beat_accept && beat_last;

  // CHOICE OF THE NEXT BURST
  // A client is chosen while its first beat waits, and its AW and route entry are queued then.
  logic [AW_COUNT_W-1:0] aw_count;
  logic [W_COUNT_W-1:0] w_count;
  logic [ROUTE_COUNT_W-1:0] route_count;
  logic route_pop;
  logic [WCLIENTS-1:0] candidate;
  logic choose;
  wclient_e chosen;
  wclient_e last_chosen;
  logic chosen_found;

  always_comb begin
    candidate = client_write_valid;
    if (beat_accept) candidate[burst_client] = 1'b0;
  end

  always_comb begin
    chosen = last_chosen;
    chosen_found = 1'b0;
    for (int step = 1; step <= WCLIENTS; step++) begin
      if (!chosen_found && candidate[CLIENT_W'(last_chosen)+CLIENT_W'(step)]) begin
        chosen = wclient_e'(CLIENT_W'(last_chosen) + CLIENT_W'(step));
        chosen_found = 1'b1;
      end
    end
  end

  assign choose = (!burst_active || burst_end) && chosen_found &&
      aw_count < AW_COUNT_W'(AW_DEPTH) && route_count < ROUTE_COUNT_W'(ROUTE_DEPTH);

  logic burst_active_next;
  wclient_e burst_client_next;
  logic w_room;

  assign burst_active_next = choose || (burst_active && !burst_end);
  assign burst_client_next = choose ? chosen : burst_client;

  // The readies are flops: room is kept for the beat taken now and the one the next ready takes.
  assign w_room = (w_count + W_COUNT_W'(beat_accept)) < W_COUNT_W'(W_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_active <= 1'b0;
      burst_client <= WCLIENT_OUTPUT;
      last_chosen <= WCLIENT_COMPLETION;
      write_client_ready <= '0;
    end else begin
      burst_active <= burst_active_next;
      burst_client <= burst_client_next;
      if (choose) last_chosen <= chosen;
      write_client_ready <= '0;
      if (burst_active_next && w_room) write_client_ready[burst_client_next] <= 1'b1;
    end
  end

  // AW QUEUE
  aw_entry_t aw_head;

  shr_axi_queue #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH),
      .LANES(1)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(choose),
      .push_lane(1'b1),
      .push_data(aw_entry_t
'{addr: client_write_beat[chosen].addr, len: client_write_beat[chosen].len}
      ),
      .pop_valid(m_axi_awvalid),
      .pop_ready(m_axi_awready),
      .pop_data(aw_head),
      .count(aw_count)
  );

  assign m_axi_awid = '0;
  assign m_axi_awaddr = aw_head.addr;
  assign m_axi_awlen = 8'(aw_head.len);
  assign m_axi_awsize = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  // W QUEUE
  w_entry_t w_head;

  shr_axi_queue #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH),
      .LANES(1)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_accept),
      .push_lane (1'b1),
      .push_data (w_entry_t'{last: beat_last, data: beat_data}),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_head),
      .count     (w_count)
  );

  assign m_axi_wdata = w_head.data;
  assign m_axi_wlast = w_head.last;
  assign m_axi_wstrb = '1;

  // B ROUTING
  // One write ID, so responses come back in AW order and a queue of clients routes them.
  route_entry_t route_push;
  route_entry_t route_head;
  logic route_valid;

  assign route_push = '{
          client: chosen,
          job: client_write_beat[chosen].job,
          addr: client_write_beat[chosen].addr
      };

  shr_axi_queue #(
      .WIDTH($bits(route_entry_t)),
      .DEPTH(ROUTE_DEPTH),
      .LANES(1)
  ) u_route_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(choose),
      .push_lane (1'b1),
      .push_data (route_push),
      .pop_valid (route_valid),
      .pop_ready (route_pop),
      .pop_data  (route_head),
      .count     (route_count)
  );

  assign route_pop = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      write_client_b_valid <= '0;
      write_error_valid <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      write_client_b_valid <= '0;
      if (route_pop && route_valid) write_client_b_valid[route_head.client] <= 1'b1;
      write_error_valid <= route_pop && route_valid && m_axi_bresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (route_pop) begin
      write_client_b_resp <= m_axi_bresp;
      write_error_resp <= m_axi_bresp;
      write_error_client <= route_head.client;
      write_error_job <= route_head.job;
      write_error_addr <= route_head.addr;
    end
  end

  // A burst holds its route entry from its choice to its B, so the route queue covers it all.
  assign write_busy_next =
      (route_count + ROUTE_COUNT_W'(choose) - ROUTE_COUNT_W'(route_pop && route_valid)) != '0;

endmodule
