// Formal harness of read issue: slot ring, slot reuse and one AR per burst.
module shr_axi_rd_issue_formal
  import shr_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned INDEX_BITS = SLOT_BITS + 2
) (
    input logic clk,
    input logic rst_n,
    input logic fe_valid,
    input len_t fe_len,
    input logic walker_valid,
    input logic walker_marker,
    input len_t walker_len,
    input logic arready,
    input logic slot_free
);

  localparam int unsigned PTR_W = SLOT_BITS + 1;

  // REQUESTS
  rd_req_t fe_req;
  rd_req_t walker_req;
  logic    fe_rd_ready;
  logic    walker_rd_ready;

  always_comb begin
    fe_req = '0;
    fe_req.len = fe_len;
    fe_req.tag.cls = CLASS_DESC;
    walker_req = '0;
    walker_req.len = walker_len;
    walker_req.tag.cls = walker_marker ? CLASS_END_ATTEND : CLASS_KEY;
  end

  // DESIGN
  logic    [     ID_W-1:0] arid;
  addr_t                   araddr;
  logic    [          7:0] arlen;
  logic                    arvalid;
  logic                    alloc_valid;
  logic    [SLOT_BITS-1:0] alloc_slot;
  logic    [    PTR_W-1:0] alloc_pointer;
  logic    [      LEN_W:0] alloc_beats;
  tag_t    [    SLOTS-1:0] slot_tag;
  status_t [    SLOTS-1:0] slot_status;
  len_t    [    SLOTS-1:0] slot_len;
  logic    [    SLOTS-1:0] slot_marker;
  logic    [    SLOTS-1:0] slot_first_bank;
  addr_t   [    SLOTS-1:0] slot_addr;
  logic                    busy_next;

  /* verilator lint_off PINCONNECTEMPTY */
  shr_axi_rd_issue #(
      .SLOTS(SLOTS)
  ) u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fe_axi_rd_valid        (fe_valid),
      .axi_fe_rd_ready        (fe_rd_ready),
      .fe_axi_rd_req          (fe_req),
      .walker_axi_rd_valid    (walker_valid),
      .axi_walker_rd_ready    (walker_rd_ready),
      .walker_axi_rd_req      (walker_req),
      .m_axi_arid             (arid),
      .m_axi_araddr           (araddr),
      .m_axi_arlen            (arlen),
      .m_axi_arsize           (),
      .m_axi_arburst          (),
      .m_axi_arcache          (),
      .m_axi_arprot           (),
      .m_axi_arvalid          (arvalid),
      .m_axi_arready          (arready),
      .issue_rob_alloc_valid  (alloc_valid),
      .issue_rob_alloc_slot   (alloc_slot),
      .issue_rob_alloc_pointer(alloc_pointer),
      .issue_rob_alloc_beats  (alloc_beats),
      .issue_rob_tag          (slot_tag),
      .issue_rob_status       (slot_status),
      .issue_rob_len          (slot_len),
      .issue_rob_marker       (slot_marker),
      .issue_rob_first_bank   (slot_first_bank),
      .issue_rob_addr         (slot_addr),
      .rob_issue_free         (slot_free),
      .issue_busy_next        (busy_next)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // SHADOW STATE
  logic [INDEX_BITS-1:0] accept_index;
  logic [INDEX_BITS-1:0] free_index;
  logic [     SLOTS-1:0] shadow_busy;
  logic [     SLOTS-1:0] shadow_ar_pending;
  len_t [     SLOTS-1:0] shadow_len;
  logic                  fe_take;
  logic                  walker_take;
  logic                  accept;
  logic                  accept_marker;
  len_t                  accept_len;
  logic [       LEN_W:0] accept_beats;
  logic                  ar_take;
  logic [ SLOT_BITS-1:0] ar_slot;

  assign fe_take = fe_valid && fe_rd_ready;
  assign walker_take = walker_valid && walker_rd_ready;
  assign accept = fe_take || walker_take;
  assign accept_marker = !fe_take && walker_marker;
  assign accept_len = fe_take ? fe_len : walker_len;
  assign accept_beats = accept_marker ? '0 : {1'b0, accept_len} + 1'b1;
  assign ar_take = arvalid && arready;
  assign ar_slot = arid[SLOT_BITS-1:0];

  // ENVIRONMENT
  // Requests are held until taken. The reorder buffer frees slots oldest first, and only once
  // their burst has gone out, because a slot drains only after its data has returned.
  logic fe_held;
  logic walker_held;
  len_t fe_len_q;
  len_t walker_len_q;
  logic walker_marker_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_held <= 1'b0;
      walker_held <= 1'b0;
    end else begin
      fe_held <= fe_valid && !fe_rd_ready;
      walker_held <= walker_valid && !walker_rd_ready;
    end
  end

  always_ff @(posedge clk) begin
    fe_len_q <= fe_len;
    walker_len_q <= walker_len;
    walker_marker_q <= walker_marker;
  end

  always_comb begin
    if (fe_held) assume (fe_valid && fe_len == fe_len_q);
    if (walker_held) begin
      assume (walker_valid && walker_len == walker_len_q && walker_marker == walker_marker_q);
    end
    if (walker_marker) assume (walker_len == '0);
    if (slot_free) begin
      assume (accept_index != free_index);
      assume (!shadow_ar_pending[free_index[SLOT_BITS-1:0]]);
    end
  end

  // MODEL UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_index <= '0;
      free_index <= '0;
      shadow_busy <= '0;
      shadow_ar_pending <= '0;
    end else begin
      if (accept) begin
        accept_index <= accept_index + 1'b1;
        shadow_busy[alloc_slot] <= 1'b1;
        shadow_ar_pending[alloc_slot] <= !accept_marker;
      end
      if (slot_free) begin
        free_index <= free_index + 1'b1;
        shadow_busy[free_index[SLOT_BITS-1:0]] <= 1'b0;
      end
      if (ar_take) shadow_ar_pending[ar_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) shadow_len[alloc_slot] <= accept_len;
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // one requester at a time, slots in ring order, and never a slot still in use
      assert (!(fe_take && walker_take));
      assert (INDEX_BITS'(accept_index - free_index) <= INDEX_BITS'(SLOTS));
      if (accept) begin
        assert (alloc_slot == accept_index[SLOT_BITS-1:0]);
        assert (!shadow_busy[alloc_slot]);
        assert (alloc_beats == accept_beats);
      end

      // one AR per burst, none for an end marker, with the length asked for
      if (arvalid) begin
        assert (shadow_busy[ar_slot] && shadow_ar_pending[ar_slot]);
        assert (arlen == 8'(shadow_len[ar_slot]));
      end
    end
  end
`endif

endmodule
