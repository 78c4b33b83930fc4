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
  logic                      refused;
  logic                      answer;
  logic          [     31:0] answer_rdata;
  logic                      answer_err;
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
  assign host_strb = access_strb;
  assign unit_id = access_unit;
  assign unit_index = access_index;
  assign unit_write = access_write;
  assign unit_wdata = access_wdata;

  // Refuse absent units and partial strobes
  assign refused = !unit_present(CFG.variant, access_unit) || (access_write && access_strb != 4'hf);

  // Select the answer of the access
  always_comb begin
    answer       = 1'b0;
    answer_rdata = '0;
    answer_err   = 1'b0;
    case (state)
      BR_DISPATCH: begin
        answer     = (access_unit != 4'(GEP_U_HOST)) && refused;
        answer_err = 1'b1;
      end
      BR_HOST: begin
        answer       = host_ack;
        answer_rdata = host_rdata;
        answer_err   = host_err;
      end
      BR_UNIT: begin
        answer       = unit_ack;
        answer_rdata = unit_rdata;
        answer_err   = unit_err;
      end
      default: ;
    endcase
  end

  // Keep the response out of the core reset, because the APB side can still
  // take it for two pclk edges after done falls
  always_ff @(posedge clk) begin
    if (answer) begin
      rsp_rdata <= answer_rdata;
      rsp_err   <= answer_err;
    end
  end

  // Keep busy in a flop, because it crosses to pclk and a decode of the
  // state could glitch through the idle code between two other states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= BR_ARM;
      busy         <= 1'b1;
      arm_count    <= '0;
      done         <= 1'b0;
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
        // Let a request that was left high across a core reset fall, once
        // the synchronizer output is valid. The APB side sees every core reset
        // and ends that access itself, so it is never answered here.
        BR_ARM: begin
          if (arm_count != '1) begin
            arm_count <= arm_count + 1'b1;
          end else if (!req_sync) begin
            state <= BR_IDLE;
            busy  <= 1'b0;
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
          end else if (refused) begin
            done  <= 1'b1;
            state <= BR_DONE;
          end else begin
            unit_start <= 1'b1;
            state      <= BR_UNIT;
          end
        end

        BR_HOST: begin
          if (host_ack) begin
            done  <= 1'b1;
            state <= BR_DONE;
          end
        end

        BR_UNIT: begin
          if (unit_ack) begin
            done  <= 1'b1;
            state <= BR_DONE;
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

  // The response changes only with an answer, a core reset included
  a_response_kept :
  assert property (@(posedge clk) disable iff (!checks_on) $changed(
      {rsp_rdata, rsp_err}
  ) |-> $past(
      answer
  ));
`endif

endmodule
