// Core side of the register bridge

module gep_host_bridge
  import gep_pkg::*;
  import gep_host_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // Request from the APB side, bundled with req
    input logic        req,
    input logic [15:0] req_addr,
    input logic        req_write,
    input logic [31:0] req_wdata,
    input logic [ 3:0] req_strb,

    // Handshake levels and response towards the APB side
    output logic        busy,
    output logic        done,
    output logic [31:0] rsp_rdata,
    output logic        rsp_err,

    // Host register access
    output logic        host_start,
    output logic        host_write,
    output logic [ 9:0] host_index,
    output logic [31:0] host_wdata,
    output logic [ 3:0] host_strb,
    input  logic        host_ack,
    input  logic [31:0] host_rdata,
    input  logic        host_err,

    // Unit register access on the configuration bus
    output logic        unit_start,
    output logic [ 3:0] unit_id,
    output logic [ 9:0] unit_index,
    output logic        unit_write,
    output logic [31:0] unit_wdata,
    input  logic        unit_ack,
    input  logic [31:0] unit_rdata,
    input  logic        unit_err
);

  typedef enum logic [2:0] {
    BR_ARM,
    BR_IDLE,
    BR_DISPATCH,
    BR_HOST,
    BR_UNIT,
    BR_DONE
  } bridge_state_e;

  localparam int unsigned ARM_W = 2;

  bridge_state_e             state;
  logic                      req_sync;
  logic          [ARM_W-1:0] arm_count;
  logic          [      3:0] access_unit;
  logic          [      9:0] access_index;
  logic                      access_write;
  logic          [     31:0] access_wdata;
  logic          [      3:0] access_strb;
  logic                      unused_byte_offset;

  assign unused_byte_offset = ^req_addr[1:0];

  gep_sync #(
      .WIDTH(1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req),
      .q    (req_sync)
  );

  assign host_write = access_write;
  assign host_index = access_index;
  assign host_wdata = access_wdata;
  assign host_strb  = access_strb;
  assign unit_id    = access_unit;
  assign unit_index = access_index;
  assign unit_write = access_write;
  assign unit_wdata = access_wdata;

  // Keep busy in a flop, because it crosses to pclk and a decode of the
  // state could glitch through the idle code between two other states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= BR_ARM;
      busy         <= 1'b1;
      arm_count    <= '0;
      done         <= 1'b0;
      rsp_rdata    <= '0;
      rsp_err      <= 1'b0;
      host_start   <= 1'b0;
      unit_start   <= 1'b0;
      access_unit  <= '0;
      access_index <= '0;
      access_write <= 1'b0;
      access_wdata <= '0;
      access_strb  <= '0;
    end else begin
      host_start <= 1'b0;
      unit_start <= 1'b0;
      case (state)
        // Fail a request that was left high across a core reset, once the
        // synchronizer output is valid. The APB side may not have seen a
        // reset shorter than its own clock period.
        BR_ARM: begin
          arm_count <= arm_count + 1'b1;
          if (arm_count == '1) begin
            if (req_sync) begin
              rsp_rdata <= '0;
              rsp_err   <= 1'b1;
              done      <= 1'b1;
              state     <= BR_DONE;
            end else begin
              state <= BR_IDLE;
              busy  <= 1'b0;
            end
          end
        end

        // Capture the bundled request, stable since req rose
        BR_IDLE: begin
          if (req_sync && core_ready) begin
            access_unit  <= req_addr[15:12];
            access_index <= req_addr[11:2];
            access_write <= req_write;
            access_wdata <= req_wdata;
            access_strb  <= req_strb;
            state        <= BR_DISPATCH;
            busy         <= 1'b1;
          end
        end

        // Route to the host registers or a unit
        BR_DISPATCH: begin
          if (access_unit == 4'(GEP_U_HOST)) begin
            host_start <= 1'b1;
            state      <= BR_HOST;
          end else if (!unit_present(
                  CFG.variant, access_unit
              ) || (access_write && access_strb != 4'hf)) begin
            rsp_rdata <= '0;
            rsp_err   <= 1'b1;
            done      <= 1'b1;
            state     <= BR_DONE;
          end else begin
            unit_start <= 1'b1;
            state      <= BR_UNIT;
          end
        end

        BR_HOST: begin
          if (host_ack) begin
            rsp_rdata <= host_rdata;
            rsp_err   <= host_err;
            done      <= 1'b1;
            state     <= BR_DONE;
          end
        end

        BR_UNIT: begin
          if (unit_ack) begin
            rsp_rdata <= unit_rdata;
            rsp_err   <= unit_err;
            done      <= 1'b1;
            state     <= BR_DONE;
          end
        end

        // Return to zero
        BR_DONE: begin
          if (!req_sync) begin
            done  <= 1'b0;
            state <= BR_IDLE;
            busy  <= 1'b0;
          end
        end

        /* verilator coverage_off */  // only the six states of the bridge are ever stored
        default: begin
          state <= BR_ARM;
          busy  <= 1'b1;
        end
        /* verilator coverage_on */
      endcase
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

  a_busy_follows_state :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) busy == (state != BR_IDLE));
  a_done_only_when_done :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) done |-> state == BR_DONE);
  a_host_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) host_ack |-> state == BR_HOST);
  a_unit_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) unit_ack |-> state == BR_UNIT);
  a_no_access_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) host_start || unit_start |-> core_ready);
  a_response_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) done && $past(
      done
  ) |-> $stable(
      rsp_rdata
  ) && $stable(
      rsp_err
  ));
`endif

endmodule
