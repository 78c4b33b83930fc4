// APB slave, request side of the register bridge

module gep_host_apb
  import gep_pkg::*;
  import gep_host_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT
) (
    input  logic        pclk,
    input  logic        presetn,
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Levels from the core domain
    input logic core_rst_n,
    input logic core_ready,
    input logic busy,
    input logic done,

    // Bridge request, held while req is high
    output logic        req,
    output logic [15:0] req_addr,
    output logic        req_write,
    output logic [31:0] req_wdata,
    output logic [ 3:0] req_strb,

    // Response, stable while done is high
    input logic [31:0] rsp_rdata,
    input logic        rsp_err
);

  typedef enum logic {
    APB_IDLE,
    APB_WAIT
  } apb_state_e;

  localparam int unsigned SETTLE_W = 3;

  // The only synchronous use of the reset is the disable condition of the
  // assertions below
  // verilator lint_off SYNCASYNCNET
  logic                      preset_sync_n;
  // verilator lint_on SYNCASYNCNET
  logic                      core_rst_caught_n;
  logic                      core_running_sync;
  logic                      core_ready_sync;
  logic                      core_up;
  logic                      busy_sync;
  logic                      done_sync;
  apb_state_e                state;
  logic       [SETTLE_W-1:0] settle_count;
  logic                      settled;
  logic                      local_hit;
  logic       [        31:0] local_rdata;
  logic                      bridge_idle;
  logic                      launch;

  // Synchronize reset release and core levels
  gep_rst_sync u_preset_sync (
      .clk      (pclk),
      .rst_in_n (presetn),
      .rst_out_n(preset_sync_n)
  );

  // Hold every core reset, however short, until a pclk edge has seen it
  gep_rst_sync u_core_rst_catch (
      .clk      (pclk),
      .rst_in_n (core_rst_n),
      .rst_out_n(core_rst_caught_n)
  );

  gep_sync #(
      .WIDTH(4)
  ) u_level_sync (
      .clk  (pclk),
      .rst_n(preset_sync_n),
      .d    ({core_rst_caught_n, core_ready, busy, done}),
      .q    ({core_running_sync, core_ready_sync, busy_sync, done_sync})
  );

  assign core_up = core_running_sync && core_ready_sync;

  // Setup and access phases are told apart by pready alone
  logic unused_penable;
  assign unused_penable = penable;

  // Decode registers kept on this side
  assign local_hit = (paddr[15:12] == 4'(GEP_U_HOST)) && (paddr[11:2] < PCLK_REGS);

  always_comb begin
    case (paddr[11:2])
      REG_HOST_ID: local_rdata = HOST_ID_VALUE;
      REG_HOST_BUILD: local_rdata = {16'(CFG.llids), 15'd0, CFG.variant == GEP_ONU};
      REG_HOST_READY: local_rdata = {31'd0, core_ready_sync};
      default: local_rdata = '0;
    endcase
  end

  // Hold off new requests until a request cut short by an APB reset has drained
  // and the synchronized core levels are valid
  assign settled     = (settle_count == '1);
  assign bridge_idle = settled && !busy_sync && !done_sync;

  always_ff @(posedge pclk or negedge preset_sync_n) begin
    if (!preset_sync_n) settle_count <= '0;
    else if (!settled) settle_count <= settle_count + 1'b1;
  end

  // Keep the request fields through an APB reset, so that a request cut short
  // by the reset still carries its own fields if the core side caught it
  assign launch = (state == APB_IDLE) && psel && !pready && !local_hit && settled
                  && core_up && bridge_idle;

  always_ff @(posedge pclk) begin
    if (launch) begin
      req_addr  <= paddr;
      req_write <= pwrite;
      req_wdata <= pwdata;
      req_strb  <= pstrb;
    end
  end

  // Run the access
  always_ff @(posedge pclk or negedge preset_sync_n) begin
    if (!preset_sync_n) begin
      state   <= APB_IDLE;
      req     <= 1'b0;
      prdata  <= '0;
      pready  <= 1'b0;
      pslverr <= 1'b0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      case (state)
        APB_IDLE: begin
          if (psel && !pready) begin
            if (local_hit) begin
              pready <= 1'b1;
              prdata <= pwrite ? 32'd0 : local_rdata;
            end else if (settled && !core_up) begin
              pready  <= 1'b1;
              pslverr <= 1'b1;
              prdata  <= '0;
            end else if (launch) begin
              req   <= 1'b1;
              state <= APB_WAIT;
            end
          end
        end
        APB_WAIT: begin
          if (!core_up) begin
            req     <= 1'b0;
            pready  <= 1'b1;
            pslverr <= 1'b1;
            prdata  <= '0;
            state   <= APB_IDLE;
          end else if (done_sync) begin
            req     <= 1'b0;
            pready  <= 1'b1;
            pslverr <= rsp_err;
            prdata  <= (req_write || rsp_err) ? 32'd0 : rsp_rdata;
            state   <= APB_IDLE;
          end
        end
        /* verilator coverage_off */  // both encodings of apb_state_e have their own arm
        default: state <= APB_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

`ifndef SYNTHESIS
  // Check from the first reset on, because flops may start from random values
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (pclk),
      .rst_n(presetn),
      .on   (checks_on)
  );

  // Request is raised only towards an idle core side and held until done
  a_req_rise_idle :
  assert property (@(posedge pclk) disable iff (!preset_sync_n || !checks_on) $rose(
      req
  ) |-> $past(
      bridge_idle
  ));
  a_req_stable :
  assert property (@(posedge pclk) disable iff (!preset_sync_n || !checks_on) req && $past(
      req
  ) |-> $stable(
      req_addr
  ) && $stable(
      req_wdata
  ) && $stable(
      req_write
  ) && $stable(
      req_strb
  ));
  a_pready_in_access :
  assert property (@(posedge pclk) disable iff (!preset_sync_n || !checks_on) pready |-> psel && penable);
  a_pready_pulse :
  assert property (@(posedge pclk) disable iff (!preset_sync_n || !checks_on) pready |=> !pready);
  a_error_no_data :
  assert property (@(posedge pclk) disable iff (!preset_sync_n || !checks_on) pslverr |-> prdata == '0);

  // An access waiting when a core reset is seen ends with an error
  a_core_reset_fails :
  assert property (@(posedge pclk) disable iff (!preset_sync_n || !checks_on)
      state == APB_WAIT && !core_running_sync |=> pready && pslverr);
`endif

endmodule
