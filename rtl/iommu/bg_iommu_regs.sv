// APB4 register file: device settings, commands, fault queue access and interrupt.
module bg_iommu_regs
  import bg_pkg::*;
  import bg_iommu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic [APB_DATA_WIDTH-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic                      pready,
    output logic [APB_DATA_WIDTH-1:0] prdata,
    output logic                      pslverr,
    input  logic                      closed,

    // DEVICES
    output dev_config_t [NUM_DEVICES-1:0] dev_config,
    output satp_t       [NUM_DEVICES-1:0] dev_satp,
    input  logic        [NUM_DEVICES-1:0] dev_busy,

    // FAULT QUEUE
    input  logic                               fq_head_valid,
    input  fault_record_t                      fq_head,
    input  logic          [FQ_COUNT_WIDTH-1:0] fq_count,
    input  logic                               fq_overflow,
    output logic                               fq_pop,
    output logic                               fq_overflow_clear,

    // COMMANDS
    output logic                   cmd_start,
    output logic                   cmd_use_vaddr,
    output logic [VADDR_WIDTH-1:0] cmd_vaddr,
    output logic                   cmd_use_pscid,
    output logic [ ASID_WIDTH-1:0] cmd_pscid,
    input  logic                   cmd_busy,
    input  logic                   cmd_done,

    output logic irq
);

  localparam int unsigned VADDR_HI_WIDTH = VADDR_WIDTH - APB_DATA_WIDTH;
  localparam int unsigned DEV_MODE_WIDTH = $bits(dev_mode_e);

  localparam logic [APB_ADDR_WIDTH-1:0] DISPLAY_BASE = REG_DEV_BASE;
  localparam logic [APB_ADDR_WIDTH-1:0] CAMERA_BASE = REG_DEV_BASE + REG_DEV_STRIDE;

  logic setup;
  logic write_done;
  logic [APB_ADDR_WIDTH-1:0] offset;
  logic [APB_DATA_WIDTH-1:0] read_data;
  logic [IRQ_WIDTH-1:0] irq_status;

  logic cmd_error_q;
  logic cmd_done_q;
  logic [IRQ_WIDTH-1:0] irq_enable_q;
  logic irq_q;
  logic [APB_DATA_WIDTH-1:0] prdata_q;
  logic [APB_DATA_WIDTH-1:0] cmd_vaddr_lo_q;
  logic [VADDR_HI_WIDTH-1:0] cmd_vaddr_hi_q;
  logic [ASID_WIDTH-1:0] cmd_pscid_q;
  dev_mode_e [NUM_DEVICES-1:0] dev_mode_q;  // as written, reserved included
  logic [NUM_DEVICES-1:0] dev_priv_s_q;
  logic [NUM_DEVICES-1:0] dev_sum_q;
  logic [NUM_DEVICES-1:0][SATP_WIDTH-1:0] dev_ctx_q;
  logic [NUM_DEVICES-1:0][APB_DATA_WIDTH-1:0] dev_ctx_shadow_q;  // low word until the high write

  // DECODE
  // The two low address bits select nothing, so every register answers its whole word.
  assign setup      = psel && !penable;
  assign write_done = psel && penable && pwrite && pready;
  assign offset     = {paddr[APB_ADDR_WIDTH-1:2], 2'b00};

  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] unused_byte_offset;
  logic [3:0] unused_strobe;
  logic [2:0] unused_prot;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_byte_offset = paddr[1:0];
  assign unused_strobe = pstrb;
  assign unused_prot = pprot;

  // APB RESPONSE
  assign pready = !closed;
  assign pslverr = 1'b0;
  assign prdata = prdata_q;

  // WRITE STROBES
  assign cmd_start = write_done && (offset == REG_CMD) && !cmd_busy;
  assign fq_pop = write_done && (offset == REG_FQ_POP);
  assign fq_overflow_clear  = write_done &&
      (((offset == REG_IRQ_STATUS) && pwdata[IRQ_FQ_OVERFLOW]) ||
       ((offset == REG_FQ_STATUS) && pwdata[FQ_OVERFLOW_BIT]));

  // COMMAND OPERANDS
  assign cmd_use_vaddr = pwdata[CMD_USE_VADDR];
  assign cmd_use_pscid = pwdata[CMD_USE_PSCID];
  assign cmd_vaddr = {cmd_vaddr_hi_q, cmd_vaddr_lo_q};
  assign cmd_pscid = cmd_pscid_q;

  // INTERRUPT STATUS
  always_comb begin
    irq_status                   = '0;
    irq_status[IRQ_FQ_NOT_EMPTY] = fq_count != '0;
    irq_status[IRQ_FQ_OVERFLOW]  = fq_overflow;
    irq_status[IRQ_CMD_DONE]     = cmd_done_q;
  end

  // READ MUX
  always_comb begin
    read_data = '0;
    unique case (offset)
      REG_STATUS: begin
        read_data[STATUS_CMD_BUSY] = cmd_busy;
        read_data[STATUS_CMD_ERROR] = cmd_error_q;
        read_data[STATUS_DEV_BUSY_LSB+:NUM_DEVICES] = dev_busy;
      end
      REG_IRQ_ENABLE: read_data[IRQ_WIDTH-1:0] = irq_enable_q;
      REG_IRQ_STATUS: read_data[IRQ_WIDTH-1:0] = irq_status;
      REG_CMD_VADDR_LO: read_data = cmd_vaddr_lo_q;
      REG_CMD_VADDR_HI: read_data[VADDR_HI_WIDTH-1:0] = cmd_vaddr_hi_q;
      REG_CMD_PSCID: read_data[ASID_WIDTH-1:0] = cmd_pscid_q;
      REG_FQ_STATUS: begin
        read_data[FQ_COUNT_LSB+:FQ_COUNT_WIDTH] = fq_count;
        read_data[FQ_OVERFLOW_BIT] = fq_overflow;
      end
      REG_FQ_HEAD_INFO: begin
        if (fq_head_valid) begin
          read_data[FQ_CAUSE_LSB+:CAUSE_WIDTH] = fq_head.cause;
          read_data[FQ_DEVICE_BIT] = fq_head.device;
          read_data[FQ_WRITE_BIT] = fq_head.write;
          read_data[FQ_ID_LSB+:FQ_ID_FIELD_WIDTH] = fq_head.id;
        end
      end
      REG_FQ_HEAD_ADDR_LO: begin
        if (fq_head_valid) begin
          read_data = fq_head.addr[APB_DATA_WIDTH-1:0];
        end
      end
      REG_FQ_HEAD_ADDR_HI: begin
        if (fq_head_valid) begin
          read_data[VADDR_HI_WIDTH-1:0] = fq_head.addr[DMA_ADDR_WIDTH-1:APB_DATA_WIDTH];
        end
      end
      DISPLAY_BASE + REG_DEV_MODE: begin
        read_data[DEV_MODE_LSB+:DEV_MODE_WIDTH] = dev_mode_q[0];
        read_data[DEV_PRIV_S_BIT] = dev_priv_s_q[0];
        read_data[DEV_SUM_BIT] = dev_sum_q[0];
      end
      DISPLAY_BASE + REG_DEV_CTX_LO: read_data = dev_ctx_q[0][APB_DATA_WIDTH-1:0];
      DISPLAY_BASE + REG_DEV_CTX_HI: read_data = dev_ctx_q[0][SATP_WIDTH-1:APB_DATA_WIDTH];
      CAMERA_BASE + REG_DEV_MODE: begin
        read_data[DEV_MODE_LSB+:DEV_MODE_WIDTH] = dev_mode_q[1];
        read_data[DEV_PRIV_S_BIT] = dev_priv_s_q[1];
        read_data[DEV_SUM_BIT] = dev_sum_q[1];
      end
      CAMERA_BASE + REG_DEV_CTX_LO: read_data = dev_ctx_q[1][APB_DATA_WIDTH-1:0];
      CAMERA_BASE + REG_DEV_CTX_HI: read_data = dev_ctx_q[1][SATP_WIDTH-1:APB_DATA_WIDTH];
      default: read_data = '0;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_error_q      <= 1'b0;
      cmd_done_q       <= 1'b0;
      irq_enable_q     <= '0;
      irq_q            <= 1'b0;
      prdata_q         <= '0;
      cmd_vaddr_lo_q   <= '0;
      cmd_vaddr_hi_q   <= '0;
      cmd_pscid_q      <= '0;
      dev_mode_q       <= {NUM_DEVICES{DEV_OFF}};
      dev_priv_s_q     <= '0;
      dev_sum_q        <= '0;
      dev_ctx_q        <= '0;
      dev_ctx_shadow_q <= '0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);

      // Read data is taken in the setup phase and held through any wait states.
      if (setup) begin
        prdata_q <= pwrite ? '0 : read_data;
      end

      // A completion and a clear of CMD_DONE in one cycle leave it set, so no completion is lost.
      if (write_done && (offset == REG_IRQ_STATUS) && pwdata[IRQ_CMD_DONE]) begin
        cmd_done_q <= 1'b0;
      end
      if (cmd_done) begin
        cmd_done_q <= 1'b1;
      end

      if (write_done) begin
        unique case (offset)
          REG_STATUS: begin
            if (pwdata[STATUS_CMD_ERROR]) begin
              cmd_error_q <= 1'b0;
            end
          end
          REG_IRQ_ENABLE: irq_enable_q <= pwdata[IRQ_WIDTH-1:0];
          REG_CMD_VADDR_LO: cmd_vaddr_lo_q <= pwdata;
          REG_CMD_VADDR_HI: cmd_vaddr_hi_q <= pwdata[VADDR_HI_WIDTH-1:0];
          REG_CMD_PSCID: cmd_pscid_q <= pwdata[ASID_WIDTH-1:0];
          REG_CMD: begin
            if (cmd_busy) begin
              cmd_error_q <= 1'b1;
            end
          end
          DISPLAY_BASE + REG_DEV_MODE: begin
            dev_mode_q[0]   <= dev_mode_e'(pwdata[DEV_MODE_LSB+:DEV_MODE_WIDTH]);
            dev_priv_s_q[0] <= pwdata[DEV_PRIV_S_BIT];
            dev_sum_q[0]    <= pwdata[DEV_SUM_BIT];
          end
          DISPLAY_BASE + REG_DEV_CTX_LO: dev_ctx_shadow_q[0] <= pwdata;
          DISPLAY_BASE + REG_DEV_CTX_HI: dev_ctx_q[0] <= {pwdata, dev_ctx_shadow_q[0]};
          CAMERA_BASE + REG_DEV_MODE: begin
            dev_mode_q[1]   <= dev_mode_e'(pwdata[DEV_MODE_LSB+:DEV_MODE_WIDTH]);
            dev_priv_s_q[1] <= pwdata[DEV_PRIV_S_BIT];
            dev_sum_q[1]    <= pwdata[DEV_SUM_BIT];
          end
          CAMERA_BASE + REG_DEV_CTX_LO: dev_ctx_shadow_q[1] <= pwdata;
          CAMERA_BASE + REG_DEV_CTX_HI: dev_ctx_q[1] <= {pwdata, dev_ctx_shadow_q[1]};
          default: ;
        endcase
      end
    end
  end

  assign irq = irq_q;

  // DEVICE OUTPUTS
  // The reserved mode is handed on as Off, and the core sees Sv39 only in the Sv39 mode.
  for (genvar device = 0; device < NUM_DEVICES; device++) begin : g_device
    assign dev_config[device].mode = (dev_mode_q[device] == DEV_RESERVED) ? DEV_OFF :
        dev_mode_q[device];
    assign dev_config[device].priv_s = dev_priv_s_q[device];
    assign dev_config[device].sum = dev_sum_q[device];
    assign dev_satp[device].mode = (dev_mode_q[device] == DEV_SV39) ? SATP_MODE_SV39 : '0;
    assign dev_satp[device].asid = dev_ctx_q[device][PPN_WIDTH+:ASID_WIDTH];
    assign dev_satp[device].ppn = dev_ctx_q[device][PPN_WIDTH-1:0];
  end

endmodule
