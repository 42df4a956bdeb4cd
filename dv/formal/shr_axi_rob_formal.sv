// Formal harness of read issue and the reorder buffer, against a free-running memory model.
module shr_axi_rob_formal
  import shr_pkg::*;
#(
    parameter int unsigned SLOTS = 2,
    parameter int unsigned DRAIN_BOUND = 8,
    parameter int unsigned LEN_LIMIT = 1,  // longest burst tried, in beats minus one
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned DATA_BITS = SLOT_BITS + LEN_W,
    localparam int unsigned INDEX_BITS = SLOT_BITS + 2,
    localparam int unsigned WAIT_BITS = $clog2(DRAIN_BOUND + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fe_valid,
    input len_t                  fe_len,
    input logic                  walker_valid,
    input logic  [          1:0] walker_kind,
    input len_t                  walker_len,
    input logic                  arready,
    input logic                  rvalid,
    input logic  [SLOT_BITS-1:0] rid,
    input resp_t                 rresp,
    input logic                  fe_ready,
    input logic                  walker_ready,
    input logic                  mul_ready
);

  localparam int unsigned LANE_FE = 0;
  localparam int unsigned LANE_WALKER = 1;
  localparam int unsigned LANE_MUL = 2;
  localparam int unsigned LANES = 3;
  localparam int unsigned PTR_W = SLOT_BITS + 1;

  // REQUESTS
  // A request is tagged with its issue index in the page field and its length in the part field.
  logic [INDEX_BITS-1:0] accept_index;
  class_e walker_class;
  rd_req_t fe_req;
  rd_req_t walker_req;
  logic fe_rd_ready;
  logic walker_rd_ready;

  always_comb begin
    unique case (walker_kind)
      2'd0: walker_class = CLASS_BT_PASS1;
      2'd1: walker_class = CLASS_KEY;
      2'd2: walker_class = CLASS_VALUE;
      default: walker_class = CLASS_END_ATTEND;
    endcase
  end

  always_comb begin
    fe_req = '0;
    fe_req.len = fe_len;
    fe_req.tag.cls = CLASS_DESC;
    fe_req.tag.page = PAGE_W'(accept_index);
    fe_req.tag.part = fe_len;
    walker_req = '0;
    walker_req.len = walker_len;
    walker_req.tag.cls = walker_class;
    walker_req.tag.page = PAGE_W'(accept_index);
    walker_req.tag.part = walker_len;
  end

  // DESIGN
  logic    [     ID_W-1:0] arid;
  addr_t                   araddr;
  logic    [          7:0] arlen;
  logic                    arvalid;
  logic                    rready;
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
  logic                    slot_free;
  logic                    busy_next;
  logic    [    LANES-1:0] out_valid;
  stream_t [    LANES-1:0] out_beat;
  data_t                   rdata;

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

  shr_axi_rob #(
      .SLOTS    (SLOTS),
      .DATA_BITS(DATA_BITS)
  ) u_rob (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .m_axi_rid                (ID_W'(rid)),
      .m_axi_rdata              (rdata),
      .m_axi_rresp              (rresp),
      .m_axi_rvalid             (rvalid),
      .m_axi_rready             (rready),
      .issue_rob_alloc_valid    (alloc_valid),
      .issue_rob_alloc_slot     (alloc_slot),
      .issue_rob_alloc_pointer  (alloc_pointer),
      .issue_rob_alloc_beats    (alloc_beats),
      .issue_rob_tag            (slot_tag),
      .issue_rob_status         (slot_status),
      .issue_rob_len            (slot_len),
      .issue_rob_marker         (slot_marker),
      .issue_rob_first_bank     (slot_first_bank),
      .issue_rob_addr           (slot_addr),
      .rob_issue_free           (slot_free),
      .axi_fe_beat_valid        (out_valid[LANE_FE]),
      .fe_axi_beat_ready        (fe_ready),
      .axi_fe_beat              (out_beat[LANE_FE]),
      .axi_walker_beat_valid    (out_valid[LANE_WALKER]),
      .walker_axi_beat_ready    (walker_ready),
      .axi_walker_beat          (out_beat[LANE_WALKER]),
      .axi_mul_beat_valid       (out_valid[LANE_MUL]),
      .mul_axi_beat_ready       (mul_ready),
      .axi_mul_beat             (out_beat[LANE_MUL]),
      .axi_walker_rd_error_valid(),
      .axi_walker_rd_error_job  (),
      .rob_error_valid          (),
      .rob_error_resp           (),
      .rob_error_job            (),
      .rob_error_class          (),
      .rob_error_addr           (),
      .axi_fe_read_beat         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // SHADOW STATE
  logic    [INDEX_BITS-1:0]          deliver_index;
  logic    [     LEN_W-1:0]          deliver_beat;
  logic    [     SLOTS-1:0]          shadow_busy;
  logic    [     SLOTS-1:0]          shadow_marker;
  logic    [     SLOTS-1:0]          shadow_ar_seen;
  len_t    [     SLOTS-1:0]          shadow_len;
  logic    [     SLOTS-1:0][    1:0] shadow_lane;
  logic    [     SLOTS-1:0][LEN_W:0] shadow_returned;
  logic    [ WAIT_BITS-1:0]          drain_wait;

  logic                              fe_take;
  logic                              walker_take;
  logic                              accept;
  rd_req_t                           accept_req;
  logic    [           1:0]          accept_lane;
  logic                              ar_take;
  logic    [ SLOT_BITS-1:0]          ar_slot;
  logic                              r_take;
  logic                              beat_take;
  stream_t                           beat;
  logic    [ SLOT_BITS-1:0]          head_slot;
  logic                              head_last;
  logic                              head_complete;

  assign fe_take = fe_valid && fe_rd_ready;
  assign walker_take = walker_valid && walker_rd_ready;
  assign accept = fe_take || walker_take;
  assign accept_req = fe_take ? fe_req : walker_req;
  assign accept_lane = fe_take ? 2'(LANE_FE) : walker_class == CLASS_BT_PASS1 ? 2'(LANE_WALKER) :
      2'(LANE_MUL);
  assign ar_take = arvalid && arready;
  assign ar_slot = arid[SLOT_BITS-1:0];
  assign r_take = rvalid && rready;
  assign beat_take = |(out_valid &{mul_ready, walker_ready, fe_ready});
  assign beat = out_valid[LANE_MUL] ? out_beat[LANE_MUL] :
      out_valid[LANE_WALKER] ? out_beat[LANE_WALKER] : out_beat[LANE_FE];
  assign head_slot = deliver_index[SLOT_BITS-1:0];
  assign head_last = shadow_marker[head_slot] || deliver_beat == shadow_len[head_slot];
  assign head_complete = deliver_index != accept_index && (shadow_marker[head_slot] ||
      shadow_returned[head_slot] == (LEN_W + 1)'(shadow_len[head_slot]) + 1'b1);

  // ENVIRONMENT
  // Requesters hold a request until it is taken, and an end marker has no beats.
  logic fe_held;
  logic walker_held;
  len_t fe_len_q;
  len_t walker_len_q;
  logic [1:0] walker_kind_q;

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
    walker_kind_q <= walker_kind;
  end

  always_comb begin
    if (fe_held) assume (fe_valid && fe_len == fe_len_q);
    if (walker_held)
      assume (walker_valid && walker_len == walker_len_q && walker_kind == walker_kind_q);
    if (walker_class == CLASS_END_ATTEND) assume (walker_len == '0);
    assume (fe_len <= LEN_W'(LEN_LIMIT) && walker_len <= LEN_W'(LEN_LIMIT));
  end

  // The memory returns beats only for bursts it has seen, one beat at a time per burst,
  // in any order across bursts.
  always_comb begin
    if (rvalid) begin
      assume (shadow_ar_seen[rid]);
      assume (shadow_returned[rid] != (LEN_W + 1)'(shadow_len[rid]) + 1'b1);
    end
    rdata = '0;
    rdata[DATA_BITS-1:0] = {rid, shadow_returned[rid][LEN_W-1:0]};
  end

  // MODEL UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_index <= '0;
      deliver_index <= '0;
      deliver_beat <= '0;
      shadow_busy <= '0;
      shadow_ar_seen <= '0;
      drain_wait <= '0;
    end else begin
      if (accept) begin
        accept_index <= accept_index + 1'b1;
        shadow_busy[alloc_slot] <= 1'b1;
        shadow_ar_seen[alloc_slot] <= 1'b0;
        shadow_returned[alloc_slot] <= '0;
      end
      if (ar_take) shadow_ar_seen[ar_slot] <= 1'b1;
      if (r_take) shadow_returned[rid] <= shadow_returned[rid] + 1'b1;
      if (beat_take) begin
        if (head_last) begin
          deliver_index <= deliver_index + 1'b1;
          deliver_beat <= '0;
          shadow_busy[head_slot] <= 1'b0;
        end else begin
          deliver_beat <= deliver_beat + 1'b1;
        end
      end
      if (head_complete && fe_ready && walker_ready && mul_ready && !beat_take) begin
        drain_wait <= drain_wait + 1'b1;
      end else begin
        drain_wait <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      shadow_marker[alloc_slot] <= accept_req.tag.cls == CLASS_END_ATTEND;
      shadow_len[alloc_slot] <= accept_req.len;
      shadow_lane[alloc_slot] <= accept_lane;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // one requester at a time, slots in ring order, and never a slot still in use
      assert (!(fe_take && walker_take));
      if (accept) begin
        assert (alloc_slot == accept_index[SLOT_BITS-1:0]);
        assert (!shadow_busy[alloc_slot]);
      end

      // one burst per slot, of the requested length
      if (ar_take) begin
        assert (shadow_busy[ar_slot] && !shadow_marker[ar_slot] && !shadow_ar_seen[ar_slot]);
        assert (arlen == 8'(shadow_len[ar_slot]));
      end

      // beats leave in issue order, each exactly once, with the data that arrived for it
      assert ((out_valid & (out_valid - 1'b1)) == '0);
      if (out_valid != '0) begin
        assert (deliver_index != accept_index);
        assert (beat.tag.page[INDEX_BITS-1:0] == deliver_index);
        assert (out_valid[shadow_lane[head_slot]]);
        if (!shadow_marker[head_slot]) begin
          assert (beat.beat == deliver_beat);
          assert (deliver_beat < shadow_returned[head_slot]);
          assert (beat.data[DATA_BITS-1:0] == {head_slot, deliver_beat});
        end
      end
      assert (slot_free == (beat_take && head_last));

      // both slots reused within the bound of the check
      cover (deliver_index == INDEX_BITS'(2 * SLOTS));

      // a complete slot at the head drains within the bound
      assert (drain_wait < WAIT_BITS'(DRAIN_BOUND));
    end
  end
`endif

endmodule
