// Allocator registers and configuration answers

module gep_dba_regs
  import gep_pkg::*;
  import gep_dba_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic [CFG.llid_aw:0] count,

    input  cfg_req_t cfg_req,
    output cfg_rsp_t cfg_rsp,
    input  logic     cfg_port_free,
    output logic     cfg_tbl_go,

    // Table words read for software
    input svc_t svc_rdata,
    input alw_t alw_rdata,
    input rpt_t rpt_rdata,

    // Registers, the per-rate ones indexed by gep_rate_e
    output logic                  poll_en,
    output logic                  disc_en,
    output logic      [RATES-1:0] disc_rates,
    output gep_time_t             disc_period,
    output gep_len_t  [RATES-1:0] disc_lens,
    output gep_len_t  [RATES-1:0] report_lens,
    output gep_len_t  [RATES-1:0] max_frames,
    output gep_time_t             ahead_limit,
    output gep_time_t             cycle_len,
    output gep_time_t             excess_len
);

  gep_len_t disc_len;
  gep_len_t report_len;
  gep_len_t max_frame;
  gep_len_t disc_len_1g;
  gep_len_t report_len_1g;
  gep_len_t max_frame_1g;

  assign disc_lens   = {disc_len_1g, disc_len};
  assign report_lens = {report_len_1g, report_len};
  assign max_frames  = {max_frame_1g, max_frame};

  // Name the registers
  typedef enum logic [15:0] {
    REG_CTRL         = 16'd0,
    REG_DISC_PERIOD  = 16'd1,
    REG_DISC_LEN     = 16'd2,
    REG_REPORT       = 16'd3,
    REG_MAX_FRAME    = 16'd4,
    REG_AHEAD_LIMIT  = 16'd5,
    REG_CYCLE        = 16'd6,
    REG_EXCESS       = 16'd7,
    REG_STATUS       = 16'd8,
    REG_DISC_RATES   = 16'd9,
    REG_DISC_LEN_1G  = 16'd10,
    REG_REPORT_1G    = 16'd11,
    REG_MAX_FRAME_1G = 16'd12
  } reg_e;

  // Decode configuration access
  localparam int unsigned CFG_TBL_W = (SVC_W > RPT_W) ? ((SVC_W > ALW_W) ? SVC_W : ALW_W) :
      ((RPT_W > ALW_W) ? RPT_W : ALW_W);

  logic cfg_hit;
  logic cfg_done;
  logic cfg_reg_hit;
  logic cfg_tbl_hit;
  logic cfg_tbl_bad;
  logic cfg_rd_wait;
  tbl_e cfg_rd_table;
  logic [CFG_TBL_W-1:0] cfg_tbl_rdata;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_DBA) && !cfg_done && init_done;
  assign cfg_reg_hit = cfg_hit && !cfg_req.is_table;
  assign cfg_tbl_hit = cfg_hit && cfg_req.is_table && !cfg_rd_wait;
  assign cfg_tbl_bad = (cfg_req.table_id > TBL_REPORT) || (32'(cfg_req.index) >= CFG.llids) ||
                       (cfg_req.write && (cfg_req.table_id != TBL_ALLOWANCE));

  assign cfg_tbl_go = cfg_tbl_hit && !cfg_tbl_bad && cfg_port_free;

  // Answer registers and tables
  logic [31:0] reg_rdata;
  logic        reg_known;
  logic        reg_writable;

  always_comb begin
    reg_rdata    = '0;
    reg_known    = 1'b1;
    reg_writable = 1'b1;
    case (cfg_req.index)
      REG_CTRL:         reg_rdata = {30'd0, disc_en, poll_en};
      REG_DISC_PERIOD:  reg_rdata = disc_period;
      REG_DISC_LEN:     reg_rdata = 32'(disc_len);
      REG_REPORT:       reg_rdata = 32'(report_len);
      REG_MAX_FRAME:    reg_rdata = 32'(max_frame);
      REG_AHEAD_LIMIT:  reg_rdata = ahead_limit;
      REG_CYCLE:        reg_rdata = cycle_len;
      REG_EXCESS:       reg_rdata = excess_len;
      REG_STATUS: begin
        reg_rdata    = {init_done, 21'd0, 10'(count)};
        reg_writable = 1'b0;
      end
      REG_DISC_RATES:   reg_rdata = 32'(disc_rates);
      REG_DISC_LEN_1G:  reg_rdata = 32'(disc_len_1g);
      REG_REPORT_1G:    reg_rdata = 32'(report_len_1g);
      REG_MAX_FRAME_1G: reg_rdata = 32'(max_frame_1g);
      default:          reg_known = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poll_en     <= 1'b1;
      disc_en     <= 1'b0;
      disc_period <= 32'd62500;
      disc_len    <= 16'd1024;
      report_len  <= 16'd10;
      max_frame   <= 16'd88;
      ahead_limit <= 32'd13335;
      cycle_len   <= 32'd15625;
      excess_len  <= 32'd15625;
    end else if (cfg_reg_hit && cfg_req.write) begin
      case (cfg_req.index)
        REG_CTRL: begin
          poll_en <= cfg_req.wdata[0];
          disc_en <= cfg_req.wdata[1];
        end
        REG_DISC_PERIOD: disc_period <= cfg_req.wdata[31:0];
        REG_DISC_LEN:    disc_len <= cfg_req.wdata[15:0];
        REG_REPORT:      report_len <= cfg_req.wdata[15:0];
        REG_MAX_FRAME:   max_frame <= cfg_req.wdata[15:0];
        REG_AHEAD_LIMIT: ahead_limit <= cfg_req.wdata[31:0];
        REG_CYCLE:       cycle_len <= cfg_req.wdata[31:0];
        REG_EXCESS:      excess_len <= cfg_req.wdata[31:0];
        default:         ;
      endcase
    end
  end

  // Hold the dual-rate registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_rates    <= RATES'(1 << RATE_10G);
      disc_len_1g   <= 16'd1024;
      report_len_1g <= 16'd52;
      max_frame_1g  <= 16'd825;
    end else if (cfg_reg_hit && cfg_req.write) begin
      case (cfg_req.index)
        REG_DISC_RATES:   disc_rates <= cfg_req.wdata[RATES-1:0];
        REG_DISC_LEN_1G:  disc_len_1g <= cfg_req.wdata[15:0];
        REG_REPORT_1G:    report_len_1g <= cfg_req.wdata[15:0];
        REG_MAX_FRAME_1G: max_frame_1g <= cfg_req.wdata[15:0];
        default:          ;
      endcase
    end
  end

  // Remember which table a read returns from
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_rd_table <= TBL_ALLOWANCE;
    else if (cfg_tbl_go) cfg_rd_table <= tbl_e'(cfg_req.table_id);
  end

  always_comb begin
    case (cfg_rd_table)
      TBL_ALLOWANCE: cfg_tbl_rdata = CFG_TBL_W'(alw_rdata);
      TBL_SERVICE:   cfg_tbl_rdata = CFG_TBL_W'(svc_rdata);
      default:       cfg_tbl_rdata = CFG_TBL_W'(rpt_rdata);
    endcase
  end

  gep_cfg_answer #(
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t),
      .TABLE_W  (CFG_TBL_W)
  ) u_cfg_answer (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_req     (cfg_req),
      .reg_hit     (cfg_reg_hit),
      .reg_rdata   (reg_rdata),
      .reg_known   (reg_known),
      .reg_writable(reg_writable),
      .tbl_hit     (cfg_tbl_hit),
      .tbl_bad     (cfg_tbl_bad),
      .tbl_go      (cfg_tbl_go),
      .tbl_rdata   (cfg_tbl_rdata),
      .cfg_rsp     (cfg_rsp),
      .cfg_done    (cfg_done),
      .read_wait   (cfg_rd_wait)
  );

endmodule
