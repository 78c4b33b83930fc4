// Configuration decode of the OLT tables

module gep_crypt_olt_decode
  import gep_pkg::*;
  import gep_crypt_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter gep_time_t LIFETIME_MAX = 32'h8000_0000,
    localparam int unsigned QUEUES = CFG.llids + 1,
    localparam int unsigned QW = $clog2(QUEUES)
) (
    input cfg_req_t                  cfg_req,
    input logic                      init_done,
    input gep_crypt_count_t          count_enabled,
    input gep_time_t                 lifetime,
    input logic                      expfifo_empty,
    input logic             [QW-1:0] expfifo_queue,
    input gep_crypt_lost_t           exp_lost,

    output gep_crypt_op_e          cfg_op,
    output logic          [QW-1:0] cfg_queue,
    output logic                   cfg_slot,
    output logic                   cfg_now,
    output logic                   cfg_now_err,
    output logic          [  31:0] cfg_now_rdata,
    output logic                   exp_pop,
    output logic                   lost_clear,
    output logic                   lifetime_write
);

  typedef enum logic [15:0] {
    REG_STATUS   = 16'd0,
    REG_LIFETIME = 16'd1,
    REG_CMD      = 16'd2,
    REG_EXPIRED  = 16'd3,
    REG_EXP_LOST = 16'd4
  } reg_e;

  // Split the request
  logic             cfg_is_reg;
  logic             cfg_queue_bad;
  logic      [15:0] key_queue_index;
  gep_time_t        lifetime_wdata;

  assign cfg_is_reg = !cfg_req.is_table;
  assign key_queue_index = cfg_req.index >> 1;
  assign lifetime_wdata = cfg_req.wdata[31:0];
  assign lifetime_write = cfg_is_reg && cfg_req.write && !cfg_now_err &&
      (cfg_req.index == REG_LIFETIME);

  // Answer at once, or pass the access to the table pipeline
  always_comb begin
    cfg_op        = OP_READ;
    cfg_queue     = QW'(cfg_req.index);
    cfg_slot      = cfg_req.index[0];
    cfg_queue_bad = 32'(cfg_req.index) >= QUEUES;
    cfg_now       = 1'b1;
    cfg_now_err   = 1'b0;
    cfg_now_rdata = '0;
    exp_pop       = 1'b0;
    lost_clear    = 1'b0;
    if (!init_done) begin
      cfg_now_err = 1'b1;
    end else if (cfg_is_reg) begin
      case (cfg_req.index)
        REG_STATUS: begin
          cfg_now_rdata = {6'd0, count_enabled, 15'd0, init_done};
          cfg_now_err   = cfg_req.write;
        end
        REG_LIFETIME: begin
          cfg_now_rdata = lifetime;
          cfg_now_err = cfg_req.write &&
              ((lifetime_wdata == '0) || (lifetime_wdata > LIFETIME_MAX));
        end
        REG_CMD: begin
          if (cfg_req.write) begin
            cfg_op = OP_CMD;
            cfg_queue = QW'(cfg_req.wdata[9:0]);
            cfg_slot = cfg_req.wdata[20];
            cfg_queue_bad = 32'(cfg_req.wdata[9:0]) >= QUEUES;
            cfg_now = cfg_queue_bad || (gep_crypt_cmd_e'(cfg_req.wdata[17:16]) == CMD_REFUSED);
            cfg_now_err = cfg_now;
          end
        end
        REG_EXPIRED: begin
          cfg_now_rdata = expfifo_empty ? '0 : {1'b1, 21'd0, 10'(expfifo_queue)};
          cfg_now_err   = cfg_req.write;
          exp_pop       = !cfg_req.write && !expfifo_empty;
        end
        REG_EXP_LOST: begin
          cfg_now_rdata = 32'(exp_lost);
          cfg_now_err   = cfg_req.write;
          lost_clear    = !cfg_req.write;
        end
        default: cfg_now_err = 1'b1;
      endcase
    end else if (cfg_req.table_id == 4'd0) begin
      // Key table, write only
      cfg_queue     = QW'(key_queue_index);
      cfg_queue_bad = 32'(key_queue_index) >= QUEUES;
      if (cfg_req.write) begin
        cfg_op      = OP_KEY;
        cfg_now     = cfg_queue_bad;
        cfg_now_err = cfg_queue_bad;
      end else begin
        cfg_now_err = cfg_queue_bad;
      end
    end else if (cfg_req.table_id == 4'd1) begin
      cfg_now     = cfg_req.write || cfg_queue_bad;
      cfg_now_err = cfg_now;
    end else begin
      cfg_now_err = 1'b1;
    end
  end

  // Mark unused signals
  logic unused_decode;

  assign unused_decode = ^{cfg_req.valid, cfg_req.unit};

endmodule
