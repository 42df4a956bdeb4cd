// Register decode, read data and write strobes of the ring register map.
module shr_ring_regs
  import shr_ring_regs_pkg::*;
#(
    parameter logic [APB_DATA_W-1:0] ID_VALUE,
    parameter logic [APB_DATA_W-1:0] VERSION  = VERSION_VALUE
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          apb_psel,
    input  logic                          apb_penable,
    input  logic                          apb_pwrite,
    input  logic       [  APB_ADDR_W-1:0] apb_paddr,
    input  logic       [  APB_DATA_W-1:0] apb_pwdata,
    input  logic       [APB_DATA_W/8-1:0] apb_pstrb,
    output logic       [  APB_DATA_W-1:0] apb_prdata,
    output logic                          apb_pready,
    output logic                          apb_pslverr,
    input  reg_view_t                     view,
    output reg_write_t                    write,
    output logic       [  APB_DATA_W-1:0] write_data
);

  // READ DATA AND ACCESS CLASS
  logic [APB_DATA_W-1:0] read_data;
  logic offset_mapped;
  logic offset_writable;
  logic offset_ring_config;
  logic offset_ring_size;

  always_comb begin
    read_data = '0;
    offset_mapped = 1'b1;
    offset_writable = 1'b0;
    offset_ring_config = 1'b0;
    offset_ring_size = 1'b0;
    unique case (apb_paddr)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION;
      REG_CTRL: begin
        read_data[CTRL_ENABLE] = view.ctrl_enable;
        offset_writable = 1'b1;
      end
      REG_STATUS: begin
        read_data[0]   = view.busy;
        read_data[1]   = view.halted;
        read_data[2]   = view.asleep;
        read_data[7:4] = view.in_flight;
      end
      REG_DESC_BASE_LO: begin
        read_data[31:RING_BASE_LSB] = view.desc_base[31:RING_BASE_LSB];
        offset_writable = 1'b1;
        offset_ring_config = 1'b1;
      end
      REG_DESC_BASE_HI: begin
        read_data[ADDR_W-33:0] = view.desc_base[ADDR_W-1:32];
        offset_writable = 1'b1;
        offset_ring_config = 1'b1;
      end
      REG_DESC_SIZE: begin
        read_data[RING_W-1:0] = view.desc_size;
        offset_writable = 1'b1;
        offset_ring_config = 1'b1;
        offset_ring_size = 1'b1;
      end
      REG_DESC_HEAD: read_data[RING_W-1:0] = view.desc_head;
      REG_DESC_TAIL: begin
        read_data[RING_W-1:0] = view.desc_tail;
        offset_writable = 1'b1;
      end
      REG_COMP_BASE_LO: begin
        read_data[31:RING_BASE_LSB] = view.comp_base[31:RING_BASE_LSB];
        offset_writable = 1'b1;
        offset_ring_config = 1'b1;
      end
      REG_COMP_BASE_HI: begin
        read_data[ADDR_W-33:0] = view.comp_base[ADDR_W-1:32];
        offset_writable = 1'b1;
        offset_ring_config = 1'b1;
      end
      REG_COMP_SIZE: begin
        read_data[RING_W-1:0] = view.comp_size;
        offset_writable = 1'b1;
        offset_ring_config = 1'b1;
        offset_ring_size = 1'b1;
      end
      REG_COMP_HEAD: begin
        read_data[RING_W-1:0] = view.comp_head;
        offset_writable = 1'b1;
      end
      REG_COMP_TAIL: read_data[RING_W-1:0] = view.comp_tail;
      REG_IRQ_STATUS: begin
        read_data[IRQ_CAUSES-1:0] = view.irq_status;
        offset_writable = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        read_data[IRQ_CAUSES-1:0] = view.irq_enable;
        offset_writable = 1'b1;
      end
      REG_ERR_ADDR_LO: read_data = view.err.addr[31:0];
      REG_ERR_ADDR_HI: read_data[ADDR_W-33:0] = view.err.addr[ADDR_W-1:32];
      REG_ERR_INFO: begin
        read_data[0] = view.err.valid;
        read_data[1] = view.err.write;
        read_data[3:2] = view.err.resp;
        read_data[6:4] = view.err.job;
        read_data[11:8] = view.err.source;
        offset_writable = 1'b1;
      end
      REG_FATAL_INFO: begin
        read_data[RING_W-1:0] = view.fatal_index;
        read_data[RING_W] = view.fatal_completion;
      end
      REG_COUNTER_0: read_data = view.counter[0];
      REG_COUNTER_1: read_data = view.counter[1];
      REG_COUNTER_2: read_data = view.counter[2];
      REG_COUNTER_3: read_data = view.counter[3];
      default: offset_mapped = 1'b0;
    endcase
  end

  // ACCESS ERRORS
  // Ring bases and sizes change only while the block is disabled and idle.
  logic access_error;
  logic strobe_full;
  ring_index_t write_index;

  assign strobe_full = apb_pstrb == '1;
  assign write_index = apb_pwdata[RING_W-1:0];

  always_comb begin
    access_error = !offset_mapped;
    if (apb_pwrite && offset_mapped) begin
      if (!strobe_full) access_error = 1'b1;
      else if (offset_ring_config && (view.ctrl_enable || view.busy)) access_error = 1'b1;
      else if (offset_ring_size && write_index < RING_W'(RING_MIN_ENTRIES)) access_error = 1'b1;
    end
  end

  // APB PHASES
  logic register_capture;
  logic register_write;

  shr_apb_access #(
      .DATA_W(APB_DATA_W)
  ) u_access (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .read_data       (read_data),
      .access_error    (access_error),
      .write_allowed   (offset_writable),
      .register_capture(register_capture),
      .register_write  (register_write)
  );

  // WRITE TARGET
  // PADDR and PWDATA hold still from the setup phase to the transfer, so the
  // target and data of a write are registered at the capture. The strobes and
  // the written values then start at flops, not at the chip ports.
  reg_write_t write_target;
  reg_write_t write_target_q;
  logic target_capture;

  always_comb begin
    write_target = '0;
    unique case (apb_paddr)
      REG_CTRL: write_target.ctrl = 1'b1;
      REG_DESC_BASE_LO: write_target.desc_base_lo = 1'b1;
      REG_DESC_BASE_HI: write_target.desc_base_hi = 1'b1;
      REG_DESC_SIZE: write_target.desc_size = 1'b1;
      REG_DESC_TAIL: write_target.desc_tail = 1'b1;
      REG_COMP_BASE_LO: write_target.comp_base_lo = 1'b1;
      REG_COMP_BASE_HI: write_target.comp_base_hi = 1'b1;
      REG_COMP_SIZE: write_target.comp_size = 1'b1;
      REG_COMP_HEAD: write_target.comp_head = 1'b1;
      REG_IRQ_STATUS: write_target.irq_status = 1'b1;
      REG_IRQ_ENABLE: write_target.irq_enable = 1'b1;
      REG_ERR_INFO: write_target.err_info = 1'b1;
      default: ;
    endcase
  end

  assign target_capture = register_capture && apb_pwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_target_q <= '0;
    else if (target_capture) write_target_q <= write_target;
  end

  always_ff @(posedge clk) begin
    if (target_capture) write_data <= apb_pwdata;
  end

  // WRITE STROBES
  assign write = register_write ? write_target_q : '0;

endmodule
