// Completion record beat: cookie, status, opcode, descriptor index and the result words.
module shr_comp_record #(
    parameter int unsigned DATA_W   = 512,
    parameter int unsigned INDEX_W  = 16,
    parameter int unsigned RESULT_W = 32    // result words from word 2 on
) (
    input  logic [        31:0] cookie,
    input  logic [         7:0] status,
    input  logic [         3:0] opcode,
    input  logic [ INDEX_W-1:0] desc_index,
    input  logic [RESULT_W-1:0] result,
    output logic [  DATA_W-1:0] record
);

  localparam int unsigned STATUS_LSB = 32;
  localparam int unsigned OPCODE_LSB = 40;
  localparam int unsigned INDEX_LSB = 48;
  localparam int unsigned RESULT_LSB = 64;

  always_comb begin
    record = '0;
    record[31:0] = cookie;
    record[STATUS_LSB+:8] = status;
    record[OPCODE_LSB+:4] = opcode;
    record[INDEX_LSB+:INDEX_W] = desc_index;
    record[RESULT_LSB+:RESULT_W] = result;
  end

endmodule
