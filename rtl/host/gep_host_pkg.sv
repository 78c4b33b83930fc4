// Host register map and constants

package gep_host_pkg;

  import gep_pkg::*;

  localparam logic [31:0] HOST_ID_VALUE = 32'h4745_0100;

  // Register word indices in the host window
  localparam logic [9:0] REG_HOST_ID = 10'd0;
  localparam logic [9:0] REG_HOST_BUILD = 10'd1;
  localparam logic [9:0] REG_HOST_READY = 10'd2;
  localparam logic [9:0] REG_IRQ_STATUS = 10'd4;
  localparam logic [9:0] REG_IRQ_ENABLE = 10'd5;
  localparam logic [9:0] REG_TBL_CTRL = 10'd8;
  localparam logic [9:0] REG_TBL_INDEX = 10'd9;
  localparam logic [9:0] REG_TBL_STATUS = 10'd10;
  localparam logic [9:0] REG_TBL_DATA0 = 10'd12;
  localparam logic [9:0] REG_TBL_DATA3 = 10'd15;
  localparam logic [9:0] REG_CNT_OVF = 10'd16;
  localparam logic [9:0] REG_CNT_OVF_LEVEL = 10'd17;
  localparam logic [9:0] REG_CNT_LOST = 10'd19;
  localparam logic [9:0] REG_RXQ_INFO = 10'd20;
  localparam logic [9:0] REG_RXQ_DATA = 10'd21;
  localparam logic [9:0] REG_RXQ_CTRL = 10'd22;
  localparam logic [9:0] REG_RXQ_LEVEL = 10'd23;
  localparam logic [9:0] REG_TXQ_DATA = 10'd24;
  localparam logic [9:0] REG_TXQ_SEND = 10'd25;
  localparam logic [9:0] REG_TXQ_STATUS = 10'd26;
  localparam logic [9:0] REG_MDIO_CTRL = 10'd28;
  localparam logic [9:0] REG_MDIO_DATA = 10'd29;
  localparam logic [9:0] REG_MDIO_RDATA = 10'd30;
  localparam logic [9:0] REG_MDIO_STATUS = 10'd31;
  localparam logic [9:0] REG_MDIO_DIV = 10'd32;

  // Registers answered on the APB side
  localparam logic [9:0] PCLK_REGS = 10'd3;

  // Interrupt bits raised inside the host, above the gep_irq_e events
  localparam int unsigned IRQ_CNT_OVF_LOST = 12;
  localparam int unsigned IRQ_RXQ_DROP = 13;
  localparam int unsigned IRQ_TBL_DONE = 14;
  localparam int unsigned IRQ_CNT_EVT_LOST = 15;
  localparam int unsigned IRQ_CRYPT = 16;
  localparam int unsigned HOST_IRQ_W = 17;

  // Counter word
  localparam int unsigned CNT_EVENTS_W = 24;
  localparam int unsigned CNT_BYTES_W = 40;
  localparam int unsigned CNT_WORD_W = CNT_EVENTS_W + CNT_BYTES_W;
  localparam int unsigned CNT_ID_W = $clog2(CNT_IDS);
  localparam int unsigned CNT_GLOBAL_ID_W = $clog2(CNT_GLOBAL_IDS);
  localparam int unsigned CNT_FIFO_DEPTH = 4;
  localparam int unsigned CNT_OVF_DEPTH = 16;
  localparam int unsigned CNT_LOST_W = 16;

  // Frame queues
  localparam int unsigned FRAME_LEN_W = 12;
  localparam int unsigned HOSTQ_FRAMES = 16;
  localparam int unsigned TXQ_MIN_BYTES = 14;

  // MDIO
  localparam int unsigned MDC_PERIOD_W = 12;
  localparam logic [MDC_PERIOD_W-1:0] MDC_MIN_PERIOD = 12'd125;

  // Configuration bus
  localparam int unsigned CFG_TIMEOUT_W = 12;
  localparam int unsigned TABLE_DATA_W = 128;

  typedef enum logic [1:0] {
    MDIO_OP_ADDRESS  = 2'b00,
    MDIO_OP_WRITE    = 2'b01,
    MDIO_OP_READ_INC = 2'b10,
    MDIO_OP_READ     = 2'b11
  } gep_mdio_op_e;

  // Units that exist in each build
  function automatic logic unit_present(gep_variant_e variant, logic [3:0] unit);
    if (variant == GEP_OLT) return (unit <= GEP_U_USQ) || (unit == GEP_U_CRYPT);
    case (unit)
      GEP_U_HOST, GEP_U_RS, GEP_U_MAC, GEP_U_MPCP, GEP_U_USQ, GEP_U_OGATE, GEP_U_ORPT, GEP_U_CRYPT:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Byte count of a beat whose keep is a contiguous run from lane 0
  function automatic logic [2:0] keep_bytes(logic [3:0] keep);
    case (keep)
      4'b1111: return 3'd4;
      4'b0111: return 3'd3;
      4'b0011: return 3'd2;
      4'b0001: return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  // Keep of the last beat of a frame of the given length
  function automatic logic [3:0] last_keep(logic [1:0] length_low);
    case (length_low)
      2'd1: return 4'b0001;
      2'd2: return 4'b0011;
      2'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

endpackage
