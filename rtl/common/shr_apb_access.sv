// APB4 access phases and registered responses for a zero-wait register map.
module shr_apb_access #(
    parameter int unsigned DATA_W = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              apb_psel,
    input  logic              apb_penable,
    input  logic              apb_pwrite,
    output logic [DATA_W-1:0] apb_prdata,
    output logic              apb_pready,
    output logic              apb_pslverr,
    input  logic [DATA_W-1:0] read_data,
    input  logic              access_error,
    input  logic              write_allowed,
    output logic              register_capture,
    output logic              register_write
);

  logic apb_capture;
  logic apb_write_ok;

  // APB PHASES
  // A response is captured in the cycle before pready, which is the setup phase
  // normally and the first cycle out of reset for an access held over reset.
  assign apb_capture = apb_psel && !(apb_penable && apb_pready);

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready   <= 1'b0;
      apb_pslverr  <= 1'b0;
      apb_write_ok <= 1'b0;
    end else begin
      apb_pready <= apb_capture;
      if (apb_capture) begin
        apb_pslverr  <= access_error;
        apb_write_ok <= write_allowed && apb_pwrite && !access_error;
      end else begin
        apb_pslverr  <= 1'b0;
        apb_write_ok <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_capture) apb_prdata <= apb_pwrite ? '0 : read_data;
  end

  // WRITE STROBE
  // apb_write_ok is high only in the cycle after a capture, which APB4 makes an
  // access phase with pready high. The strobe is taken from the flop alone, so
  // no chip port reaches the written registers, and an access abandoned after
  // its setup phase, which APB4 forbids, would still write.
  assign register_capture = apb_capture;
  assign register_write   = apb_write_ok;

endmodule
