// Configuration bus answer

module gep_cfg_answer
  import gep_pkg::*;
#(
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter int unsigned TABLE_W = CFG_DATA_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  cfg_req_t               cfg_req,
    input  logic                   reg_hit,
    input  logic     [       31:0] reg_rdata,
    input  logic                   reg_known,
    input  logic                   reg_writable,
    input  logic                   tbl_hit,
    input  logic                   tbl_bad,
    input  logic                   tbl_go,
    input  logic     [TABLE_W-1:0] tbl_rdata,
    output cfg_rsp_t               cfg_rsp,
    output logic                   cfg_done,
    output logic                   read_wait
);

  // Mark unused request fields
  logic unused_req;

  assign unused_req = ^{cfg_req.unit, cfg_req.is_table, cfg_req.table_id, cfg_req.index,
                        cfg_req.wdata};

  // Answer hits, refusals and table returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp   <= '0;
      cfg_done  <= 1'b0;
      read_wait <= 1'b0;
    end else begin
      cfg_rsp <= '0;
      if (!cfg_req.valid) cfg_done <= 1'b0;
      read_wait <= tbl_go && !cfg_req.write;

      if (reg_hit) begin
        cfg_rsp.ack   <= 1'b1;
        cfg_rsp.err   <= !reg_known || (cfg_req.write && !reg_writable);
        cfg_rsp.rdata <= CFG_DATA_W'(reg_rdata);
        cfg_done      <= 1'b1;
      end else if (tbl_hit && tbl_bad) begin
        cfg_rsp.ack <= 1'b1;
        cfg_rsp.err <= 1'b1;
        cfg_done    <= 1'b1;
      end else if (tbl_go && cfg_req.write) begin
        cfg_rsp.ack <= 1'b1;
        cfg_done    <= 1'b1;
      end

      // Return the table word read a cycle earlier
      if (read_wait) begin
        cfg_rsp.ack   <= 1'b1;
        cfg_rsp.rdata <= CFG_DATA_W'(tbl_rdata);
        cfg_done      <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_rsp.ack |=> !cfg_rsp.ack);

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) tbl_go |-> tbl_hit && !tbl_bad && !reg_hit);
`endif

endmodule
