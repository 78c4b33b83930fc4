// Configuration bus master

module gep_host_cfgbus
  import gep_pkg::*;
  import gep_host_pkg::*;
#(
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Unit register access from the bridge, fields held until unit_ack
    input  logic        unit_start,
    input  logic [ 3:0] unit_id,
    input  logic [ 9:0] unit_index,
    input  logic        unit_write,
    input  logic [31:0] unit_wdata,
    output logic        unit_ack,
    output logic [31:0] unit_rdata,
    output logic        unit_err,

    // Table access from the indirect registers, fields held until table_ack
    input  logic                    table_start,
    input  logic [             3:0] table_unit,
    input  logic [             3:0] table_id,
    input  logic [            15:0] table_index,
    input  logic                    table_write,
    input  logic [TABLE_DATA_W-1:0] table_wdata,
    output logic                    table_ack,
    output logic [TABLE_DATA_W-1:0] table_rdata,
    output logic                    table_err,

    output cfg_req_t                 cfg_req,
    input  cfg_rsp_t [CFG_UNITS-1:0] cfg_rsp
);

  logic                         unit_pending;
  logic                         table_pending;
  logic                         active;
  logic                         owner_table;
  logic                         gap;
  logic     [CFG_TIMEOUT_W-1:0] wait_count;
  cfg_rsp_t                     rsp;
  logic                         timed_out;

  // Listen to the addressed unit only
  always_comb begin
    rsp = '0;
    for (int unit = 0; unit < CFG_UNITS; unit++) begin
      if (4'(unit) == cfg_req.unit) rsp = cfg_rsp[unit];
    end
  end

  assign timed_out = (wait_count == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_req       <= '0;
      unit_pending  <= 1'b0;
      table_pending <= 1'b0;
      active        <= 1'b0;
      owner_table   <= 1'b0;
      gap           <= 1'b0;
      wait_count    <= '0;
      unit_ack      <= 1'b0;
      unit_rdata    <= '0;
      unit_err      <= 1'b0;
      table_ack     <= 1'b0;
      table_rdata   <= '0;
      table_err     <= 1'b0;
    end else begin
      unit_ack  <= 1'b0;
      table_ack <= 1'b0;
      gap       <= 1'b0;
      if (unit_start) unit_pending <= 1'b1;
      if (table_start) table_pending <= 1'b1;

      // Issue the next request after a one-cycle gap, tables first
      if (!active && !gap) begin
        if (table_pending) begin
          cfg_req.valid    <= 1'b1;
          cfg_req.unit     <= gep_unit_e'(table_unit);
          cfg_req.is_table <= 1'b1;
          cfg_req.table_id <= table_id;
          cfg_req.index    <= table_index;
          cfg_req.write    <= table_write;
          cfg_req.wdata    <= table_wdata;
          table_pending    <= 1'b0;
          owner_table      <= 1'b1;
          active           <= 1'b1;
          wait_count       <= '0;
        end else if (unit_pending) begin
          cfg_req.valid    <= 1'b1;
          cfg_req.unit     <= gep_unit_e'(unit_id);
          cfg_req.is_table <= 1'b0;
          cfg_req.table_id <= '0;
          cfg_req.index    <= 16'(unit_index);
          cfg_req.write    <= unit_write;
          cfg_req.wdata    <= CFG_DATA_W'(unit_wdata);
          unit_pending     <= 1'b0;
          owner_table      <= 1'b0;
          active           <= 1'b1;
          wait_count       <= '0;
        end
      end

      // Complete on the ack, or with an error when the unit never answers
      if (active) begin
        wait_count <= wait_count + 1'b1;
        if (rsp.ack || timed_out) begin
          cfg_req.valid <= 1'b0;
          active        <= 1'b0;
          gap           <= 1'b1;
          if (owner_table) begin
            table_ack   <= 1'b1;
            table_rdata <= rsp.ack ? TABLE_DATA_W'(rsp.rdata) : '0;
            table_err   <= rsp.ack ? rsp.err : 1'b1;
          end else begin
            unit_ack   <= 1'b1;
            unit_rdata <= rsp.ack ? rsp.rdata[31:0] : '0;
            unit_err   <= rsp.ack ? rsp.err : 1'b1;
          end
        end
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

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_req.valid && !$past(
      rsp.ack
  ) && $past(
      cfg_req.valid
  ) |-> $stable(
      cfg_req
  ));
  a_gap_between_requests :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $fell(
      cfg_req.valid
  ) |=> !cfg_req.valid);
  a_one_start_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      !(unit_start && (unit_pending || (active && !owner_table))));
  a_one_table_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      !(table_start && (table_pending || (active && owner_table))));
  a_ack_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rsp.ack |-> cfg_req.valid);
`endif

endmodule
