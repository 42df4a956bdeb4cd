// Control enable, fatal halt states and fatal information of a ring front end.
module shr_halt_control
  import shr_ring_regs_pkg::*;
#(
    parameter int unsigned INDEX_W = RING_W
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      write_ctrl,
    input  logic                      write_enable,      // ENABLE bit of a CTRL write
    input  logic                      desc_error,        // descriptor beat answered with an error
    input  logic                      comp_error,        // record write answered with an error
    input  logic                      drained,           // everything the halt waits for is done
    input  logic        [INDEX_W-1:0] desc_index,
    input  logic        [INDEX_W-1:0] comp_index,
    output logic                      ctrl_enable,
    output halt_state_e               halt_state,
    output logic                      fatal_event,
    output logic                      halt_done,
    output logic                      fatal_completion,
    output logic        [INDEX_W-1:0] fatal_index
);

  // A completion error takes precedence when both fatal causes meet. Later
  // failures of the same halt leave FATAL_INFO alone.
  assign fatal_event = (desc_error || comp_error) && halt_state == HALT_RUN;
  assign halt_done   = halt_state == HALT_DRAIN && drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      halt_state <= HALT_RUN;
      fatal_completion <= 1'b0;
      fatal_index <= '0;
    end else begin
      if (halt_done) ctrl_enable <= 1'b0;
      else if (write_ctrl) ctrl_enable <= write_enable;

      unique case (halt_state)
        HALT_RUN: if (fatal_event) halt_state <= HALT_DRAIN;
        HALT_DRAIN: if (halt_done) halt_state <= HALT_STOPPED;
        HALT_STOPPED: if (write_ctrl && write_enable) halt_state <= HALT_RUN;
        default: halt_state <= HALT_RUN;
      endcase

      if (fatal_event) begin
        fatal_completion <= comp_error;
        fatal_index <= comp_error ? comp_index : desc_index;
      end
    end
  end

endmodule
