// Start from unknown state

`timescale 1ns / 1ps

module tb_xstart;

  localparam real ClockNs = 3.2;
  localparam real PclkNs = 10.0;
  localparam real GmiiNs = 8.0;
  localparam int ResetCycles = 20;
  localparam int CheckCycle = 64;
  localparam int HoldCycles = 20000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        pclk = 1'b0;
  logic        presetn = 1'b0;

  logic [31:0] xgmii_txd;
  logic [ 3:0] xgmii_txc;
  logic [31:0] xgmii_rxd = 32'h0707_0707;
  logic [ 3:0] xgmii_rxc = 4'hf;

  logic [31:0] s_axis_tdata = '0;
  logic [ 3:0] s_axis_tkeep = '0;
  logic        s_axis_tlast = 1'b0;
  logic        s_axis_tvalid = 1'b0;
  logic        s_axis_tready;

  logic [31:0] m_axis_tdata;
  logic [ 3:0] m_axis_tkeep;
  logic        m_axis_tlast;
  logic [15:0] m_axis_tuser;
  logic        m_axis_tvalid;
  logic        m_axis_tready = 1'b1;

  logic [15:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic        mdc;
  logic        mdio_i = 1'b1;
  logic        mdio_o;
  logic        mdio_oe;
  logic        irq;

  int          cycle = -1;
  int          failures = 0;

  // Clocks
  always #(ClockNs / 2) clk = ~clk;
  always #(PclkNs / 2) pclk = ~pclk;

`ifdef GEP_XSTART_OLT
  logic [14:0] s_axis_tuser = '0;
  logic        xoff_valid;
  logic [14:0] xoff_llid;
  logic        xoff_state;
  logic        burst_start;
  logic        burst_rate;

  logic        gmii_rx_clk = 1'b0;
  logic        gmii_rx_rst_n = 1'b0;
  logic [ 7:0] gmii_rxd = '0;
  logic        gmii_rx_dv = 1'b0;
  logic        gmii_rx_er = 1'b0;

  // GMII clock
  always #(GmiiNs / 2) gmii_rx_clk = ~gmii_rx_clk;

  // Release the GMII reset on its own clock, after the core reset
  initial begin
    wait (rst_n);
    @(negedge gmii_rx_clk);
    gmii_rx_rst_n = 1'b1;
  end

  gep_olt u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .xgmii_txd    (xgmii_txd),
      .xgmii_txc    (xgmii_txc),
      .xgmii_rxd    (xgmii_rxd),
      .xgmii_rxc    (xgmii_rxc),
      .gmii_rx_clk  (gmii_rx_clk),
      .gmii_rx_rst_n(gmii_rx_rst_n),
      .gmii_rxd     (gmii_rxd),
      .gmii_rx_dv   (gmii_rx_dv),
      .gmii_rx_er   (gmii_rx_er),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .xoff_valid   (xoff_valid),
      .xoff_llid    (xoff_llid),
      .xoff_state   (xoff_state),
      .burst_start  (burst_start),
      .burst_rate   (burst_rate),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .mdc          (mdc),
      .mdio_i       (mdio_i),
      .mdio_o       (mdio_o),
      .mdio_oe      (mdio_oe),
      .irq          (irq)
  );
`else
  logic [2:0] s_axis_tuser = '0;
  logic       laser_en;

  gep_onu u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .xgmii_txd    (xgmii_txd),
      .xgmii_txc    (xgmii_txc),
      .xgmii_rxd    (xgmii_rxd),
      .xgmii_rxc    (xgmii_rxc),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .laser_en     (laser_en),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .mdc          (mdc),
      .mdio_i       (mdio_i),
      .mdio_o       (mdio_o),
      .mdio_oe      (mdio_oe),
      .irq          (irq)
  );
`endif

  // Report one output, and count it as a failure if it is a control output
  task automatic check_output(input string name, input logic [63:0] value, input bit control);
    if (!$isunknown(value)) return;
    if (control) begin
      failures++;
      $display("[xstart] FAIL %s has X or Z (%b) at cycle %0d after reset release", name, value,
               cycle);
    end else if (cycle == CheckCycle) begin
      $display("[xstart] note: data bus %s is %b at cycle %0d", name, value, cycle);
    end
  endtask

  // Check the control outputs, and note the payload that a valid qualifies
  task automatic check_outputs();
    check_output("xgmii_txc", 64'(xgmii_txc), 1'b1);
    check_output("s_axis_tready", 64'(s_axis_tready), 1'b1);
    check_output("m_axis_tvalid", 64'(m_axis_tvalid), 1'b1);
    check_output("pready", 64'(pready), 1'b1);
    check_output("pslverr", 64'(pslverr), 1'b1);
    check_output("mdc", 64'(mdc), 1'b1);
    check_output("mdio_o", 64'(mdio_o), 1'b1);
    check_output("mdio_oe", 64'(mdio_oe), 1'b1);
    check_output("irq", 64'(irq), 1'b1);
`ifdef GEP_XSTART_OLT
    check_output("xoff_valid", 64'(xoff_valid), 1'b1);
    check_output("burst_start", 64'(burst_start), 1'b1);
    check_output("burst_rate", 64'(burst_rate), 1'b1);
`else
    check_output("laser_en", 64'(laser_en), 1'b1);
`endif
    check_output("xgmii_txd", 64'(xgmii_txd), 1'b0);
    check_output("m_axis_tdata", 64'(m_axis_tdata), 1'b0);
    check_output("m_axis_tkeep", 64'(m_axis_tkeep), 1'b0);
    check_output("m_axis_tlast", 64'(m_axis_tlast), 1'b0);
    check_output("m_axis_tuser", 64'(m_axis_tuser), 1'b0);
    check_output("prdata", 64'(prdata), 1'b0);
`ifdef GEP_XSTART_OLT
    check_output("xoff_llid", 64'(xoff_llid), 1'b0);
    check_output("xoff_state", 64'(xoff_state), 1'b0);
`endif
  endtask

  // Hold the resets, release them together, then watch the outputs
  initial begin
    $display("[xstart] resets low for %0d clocks from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;
    cycle   = 0;
    $display("[xstart] resets released, first check at cycle %0d", CheckCycle);
    repeat (CheckCycle) begin
      @(posedge clk);
      cycle++;
    end

    // Sample a quarter period after each edge, once the outputs have settled
    repeat (HoldCycles) begin
      #(ClockNs / 4);
      check_outputs();
      if (failures > 40) break;
      @(posedge clk);
      cycle++;
      if (cycle % 4096 == 0) $display("[xstart] cycle %0d, %0d failures", cycle, failures);
    end

    if (failures == 0) begin
      $display("[xstart] PASS every control output known from cycle %0d to %0d", CheckCycle, cycle);
    end else begin
      $error("[xstart] %0d unknown control output samples", failures);
    end
    $finish;
  end

endmodule
