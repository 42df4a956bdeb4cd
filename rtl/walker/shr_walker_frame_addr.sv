// Frame address POOL + 8704 x frame and its fault check, as a three-stage shift-add pipeline.
module shr_walker_frame_addr
  import shr_pkg::*;
#(
    parameter int unsigned TAG_BITS = 8,
    localparam int unsigned FRAME_HI_BITS = ADDR_W - 9  // addresses in 512-byte units
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic [FRAME_HI_BITS-1:0] pool_hi,
    input  logic [  FRAME_HI_BITS:0] pool_end_hi,   // pool_hi + 17
    input  logic                     in_valid,
    output logic                     in_ready,
    input  logic [             31:0] in_frame,
    input  logic [     TAG_BITS-1:0] in_tag,
    output logic                     out_valid,
    input  logic                     out_ready,
    output logic [FRAME_HI_BITS-1:0] out_frame_hi,
    output logic                     out_fault,
    output logic [     TAG_BITS-1:0] out_tag
);

  localparam int unsigned SCALED_BITS = 37;  // 17 x (2^32 - 1) < 2^37
  localparam int unsigned SUM_BITS = SCALED_BITS + 1;

  logic advance;
  logic valid_s0;
  logic [31:0] frame_s0;
  logic [TAG_BITS-1:0] tag_s0;
  logic valid_s1;
  logic [SCALED_BITS-1:0] scaled_s1;
  logic [TAG_BITS-1:0] tag_s1;
  logic [FRAME_HI_BITS-1:0] base_s1;
  logic [SUM_BITS-1:0] end_s1;
  logic fault_s1;

  assign advance  = !out_valid || out_ready;
  assign in_ready = advance;

  // STAGE VALIDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0  <= 1'b0;
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else if (flush) begin
      valid_s0  <= 1'b0;
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else if (advance) begin
      valid_s0  <= in_valid;
      valid_s1  <= valid_s0;
      out_valid <= valid_s1;
    end
  end

  // FRAME x 17 IN 512-BYTE UNITS
  // The frame is taken in a flop of its own because it comes from a wide block-table select.
  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      frame_s0 <= in_frame;
      tag_s0   <= in_tag;
    end
    if (advance && valid_s0) begin
      scaled_s1 <= {1'b0, frame_s0, 4'b0000} + {5'b00000, frame_s0};
      tag_s1 <= tag_s0;
    end
  end

  // POOL ADD AND FAULT
  // The frame faults when its end, pool + 17 x (frame + 1) units, passes 2^31 units.
  assign base_s1 = pool_hi + scaled_s1[FRAME_HI_BITS-1:0];
  assign end_s1 = {{(SUM_BITS - FRAME_HI_BITS - 1) {1'b0}}, pool_end_hi} + {1'b0, scaled_s1};
  assign fault_s1 = (|end_s1[SUM_BITS-1:FRAME_HI_BITS+1]) ||
      (end_s1[FRAME_HI_BITS] && |end_s1[FRAME_HI_BITS-1:0]);

  always_ff @(posedge clk) begin
    if (advance && valid_s1) begin
      out_frame_hi <= base_s1;
      out_fault <= fault_s1;
      out_tag <= tag_s1;
    end
  end

endmodule
