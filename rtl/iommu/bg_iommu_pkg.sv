// Widths, register map, fault causes and record format of the IOMMU.
package bg_iommu_pkg;

  import bg_pkg::*;

  // SIZES
  localparam int unsigned NUM_DEVICES = 2;
  localparam int unsigned NUM_CHANNELS = 4;  // display AR, display AW, camera AR, camera AW

  localparam int unsigned DMA_ADDR_WIDTH = VADDR_WIDTH;  // upstream, virtual
  localparam int unsigned MEM_ADDR_WIDTH = PADDR_WIDTH;  // downstream, physical
  localparam int unsigned DMA_DATA_WIDTH = 64;
  localparam int unsigned DMA_STRB_WIDTH = DMA_DATA_WIDTH / 8;
  localparam int unsigned AXI_LEN_WIDTH = 8;
  localparam int unsigned PAGE_4K_WIDTH = PAGE_OFFSET_WIDTH;

  // Upstream transactions a channel holds from its address handshake to its response
  localparam int unsigned MAX_OPEN = 16;
  localparam int unsigned OPEN_COUNT_WIDTH = $clog2(MAX_OPEN + 1);

  // APB REGISTER PORT
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATUS = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_ENABLE = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CMD_VADDR_LO = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CMD_VADDR_HI = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CMD_PSCID = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CMD = 12'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_FQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_FQ_HEAD_INFO = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_FQ_HEAD_ADDR_LO = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_FQ_HEAD_ADDR_HI = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_FQ_POP = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DEV_BASE = 12'h040;  // device d at base + d * stride
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DEV_STRIDE = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DEV_MODE = 12'h000;  // offsets inside a device block
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DEV_CTX_LO = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DEV_CTX_HI = 12'h008;

  // STATUS fields
  localparam int unsigned STATUS_CMD_BUSY = 0;
  localparam int unsigned STATUS_CMD_ERROR = 1;  // write 1 to clear
  localparam int unsigned STATUS_DEV_BUSY_LSB = 2;  // one bit per device

  // IRQ_ENABLE and IRQ_STATUS fields
  localparam int unsigned IRQ_FQ_NOT_EMPTY = 0;  // status follows the queue, read only
  localparam int unsigned IRQ_FQ_OVERFLOW = 1;  // write 1 to clear
  localparam int unsigned IRQ_CMD_DONE = 2;  // write 1 to clear
  localparam int unsigned IRQ_WIDTH = 3;

  // CMD fields
  localparam int unsigned CMD_USE_VADDR = 0;
  localparam int unsigned CMD_USE_PSCID = 1;

  // FQ_STATUS fields
  localparam int unsigned FQ_COUNT_LSB = 0;
  localparam int unsigned FQ_COUNT_WIDTH = 4;
  localparam int unsigned FQ_OVERFLOW_BIT = 8;  // write 1 to clear

  // FQ_HEAD_INFO fields
  localparam int unsigned FQ_CAUSE_LSB = 0;
  localparam int unsigned FQ_DEVICE_BIT = 16;
  localparam int unsigned FQ_WRITE_BIT = 17;
  localparam int unsigned FQ_ID_LSB = 24;
  localparam int unsigned FQ_ID_FIELD_WIDTH = 8;

  // DEV_MODE fields
  localparam int unsigned DEV_MODE_LSB = 0;
  localparam int unsigned DEV_PRIV_S_BIT = 4;
  localparam int unsigned DEV_SUM_BIT = 5;

  // DEVICE MODES
  typedef enum logic [1:0] {
    DEV_OFF = 2'd0,
    DEV_BARE = 2'd1,
    DEV_SV39 = 2'd2,
    DEV_RESERVED = 2'd3  // acts as Off
  } dev_mode_e;

  typedef struct packed {
    dev_mode_e mode;
    logic      priv_s;
    logic      sum;
  } dev_config_t;

  // FAULT CAUSES
  // The RISC-V IOMMU codes, so a driver can share its decoding.
  localparam int unsigned CAUSE_WIDTH = 12;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_EXEC_ACCESS = 12'd1;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_READ_ACCESS = 12'd5;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_WRITE_ACCESS = 12'd7;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_EXEC_PAGE = 12'd12;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_READ_PAGE = 12'd13;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_WRITE_PAGE = 12'd15;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_DISALLOWED = 12'd256;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_TYPE_DISALLOWED = 12'd260;

  // Acceptance check result kept beside the core request
  typedef enum logic [1:0] {
    CHECK_PASS     = 2'd0,
    CHECK_OFF      = 2'd1,
    CHECK_CROSSING = 2'd2
  } check_e;

  localparam int unsigned FAULT_QUEUE_DEPTH = 8;

  // FAULT RECORD
  // The AXI ID is held zero-extended to the register field, so ID_WIDTH is at most 8.
  typedef struct packed {
    logic [CAUSE_WIDTH-1:0]       cause;
    logic                         device;
    logic                         write;
    logic [FQ_ID_FIELD_WIDTH-1:0] id;
    logic [DMA_ADDR_WIDTH-1:0]    addr;
  } fault_record_t;

  // AXI ENCODINGS
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam int unsigned AXI_PROT_INSTRUCTION = 2;

endpackage
