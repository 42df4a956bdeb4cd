// Read request arbitration, slot allocation in ring order and the AR channel.
module shr_axi_rd_issue
  import shr_pkg::*;
#(
    parameter int unsigned AR_DEPTH = 3,
    parameter int unsigned SLOTS = ROB_SLOTS,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned PTR_W = SLOT_BITS + 1
) (
    input logic clk,
    input logic rst_n,

    // REQUEST PORTS
    input  logic    fe_axi_rd_valid,
    output logic    axi_fe_rd_ready,
    input  rd_req_t fe_axi_rd_req,
    input  logic    walker_axi_rd_valid,
    output logic    axi_walker_rd_ready,
    input  rd_req_t walker_axi_rd_req,

    // AR CHANNEL
    output logic  [ID_W-1:0] m_axi_arid,
    output addr_t            m_axi_araddr,
    output logic  [     7:0] m_axi_arlen,
    output logic  [     2:0] m_axi_arsize,
    output logic  [     1:0] m_axi_arburst,
    output logic  [     3:0] m_axi_arcache,
    output logic  [     2:0] m_axi_arprot,
    output logic             m_axi_arvalid,
    input  logic             m_axi_arready,

    // SLOT TABLES
    output logic                    issue_rob_alloc_valid,
    output logic    [SLOT_BITS-1:0] issue_rob_alloc_slot,
    output logic    [    PTR_W-1:0] issue_rob_alloc_pointer,
    output logic    [      LEN_W:0] issue_rob_alloc_beats,
    output tag_t    [    SLOTS-1:0] issue_rob_tag,
    output status_t [    SLOTS-1:0] issue_rob_status,
    output len_t    [    SLOTS-1:0] issue_rob_len,
    output logic    [    SLOTS-1:0] issue_rob_marker,
    output logic    [    SLOTS-1:0] issue_rob_first_bank,
    output addr_t   [    SLOTS-1:0] issue_rob_addr,
    input  logic                    rob_issue_free,
    output logic                    issue_busy_next
);

  localparam int unsigned AR_COUNT_W = $clog2(AR_DEPTH + 1);
  localparam int unsigned USED_W = SLOT_BITS + 1;

  typedef enum logic {
    PRIORITY_FE     = 1'b0,
    PRIORITY_WALKER = 1'b1
  } priority_e;

  typedef struct packed {
    logic [SLOT_BITS-1:0] slot;
    addr_t addr;
    len_t len;
  } ar_entry_t;

  // ACCEPT
  logic fe_accept;
  logic walker_accept;
  logic accept;
  rd_req_t request;
  logic request_marker;

  assign fe_accept = fe_axi_rd_valid && axi_fe_rd_ready;
  assign walker_accept = walker_axi_rd_valid && axi_walker_rd_ready;
  assign accept = fe_accept || walker_accept;
  assign request = axi_fe_rd_ready ? fe_axi_rd_req : walker_axi_rd_req;
  assign request_marker = request.tag.cls == CLASS_END_ATTEND ||
      request.tag.cls == CLASS_END_APPEND;

  // SLOT RING
  logic [PTR_W-1:0] alloc_pointer;
  logic [USED_W-1:0] used;
  logic [USED_W-1:0] used_next;
  logic next_first_bank;

  assign used_next = used + USED_W'(accept) - USED_W'(rob_issue_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_pointer <= '0;
      used <= '0;
      next_first_bank <= 1'b0;
    end else begin
      used <= used_next;
      if (accept) alloc_pointer <= alloc_pointer + PTR_W'(1);
      // A slot of odd length moves the next slot's first beat to the other bank.
      if (accept && !request_marker && !request.len[0]) next_first_bank <= !next_first_bank;
    end
  end

  // TABLES
  always_ff @(posedge clk) begin
    if (accept) begin
      issue_rob_tag[alloc_pointer[SLOT_BITS-1:0]] <= request.tag;
      issue_rob_status[alloc_pointer[SLOT_BITS-1:0]] <= request.status;
      issue_rob_len[alloc_pointer[SLOT_BITS-1:0]] <= request.len;
      issue_rob_marker[alloc_pointer[SLOT_BITS-1:0]] <= request_marker;
      issue_rob_first_bank[alloc_pointer[SLOT_BITS-1:0]] <= next_first_bank;
      issue_rob_addr[alloc_pointer[SLOT_BITS-1:0]] <= request.addr;
    end
  end

  assign issue_rob_alloc_valid = accept;
  assign issue_rob_alloc_slot = alloc_pointer[SLOT_BITS-1:0];
  assign issue_rob_alloc_pointer = alloc_pointer;
  assign issue_rob_alloc_beats = request_marker ? '0 : (LEN_W + 1)'(request.len) + 1'b1;
  assign issue_busy_next = used_next != '0;

  // AR QUEUE
  logic ar_push;
  logic [AR_COUNT_W-1:0] ar_count;
  ar_entry_t ar_head;

  assign ar_push = accept && !request_marker;

  shr_axi_queue #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(AR_DEPTH),
      .LANES(1)
  ) u_ar_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ar_push),
      .push_lane(1'b1),
      .push_data(ar_entry_t
'{slot: alloc_pointer[SLOT_BITS-1:0], addr: request.addr, len: request.len}
      ),
      .pop_valid(m_axi_arvalid),
      .pop_ready(m_axi_arready),
      .pop_data(ar_head),
      .count(ar_count)
  );

  assign m_axi_arid = ID_W'(ar_head.slot);
  assign m_axi_araddr = ar_head.addr;
  assign m_axi_arlen = 8'(ar_head.len);
  assign m_axi_arsize = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

  // GRANT FOR THE NEXT CYCLE
  // The readies are flops, so the grant is decided a cycle early from the valids seen now.
  // Freed slots and AR pops of this cycle are not counted, which costs at most a cycle.
  priority_e rd_priority;
  priority_e rd_priority_next;
  logic slot_room;
  logic ar_room;
  logic grant_fe;
  logic grant_walker;

  always_comb begin
    rd_priority_next = rd_priority;
    if (fe_accept) rd_priority_next = PRIORITY_WALKER;
    else if (walker_accept) rd_priority_next = PRIORITY_FE;
  end

  assign slot_room = (used + USED_W'(accept)) < USED_W'(SLOTS);
  assign ar_room = (ar_count + AR_COUNT_W'(ar_push)) < AR_COUNT_W'(AR_DEPTH);
  assign grant_fe = fe_axi_rd_valid && (!walker_axi_rd_valid || rd_priority_next == PRIORITY_FE);
  assign grant_walker = walker_axi_rd_valid && !grant_fe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_priority <= PRIORITY_FE;
      axi_fe_rd_ready <= 1'b0;
      axi_walker_rd_ready <= 1'b0;
    end else begin
      rd_priority <= rd_priority_next;
      axi_fe_rd_ready <= grant_fe && slot_room && ar_room;
      axi_walker_rd_ready <= grant_walker && slot_room && ar_room;
    end
  end

endmodule
